// ----------------------------------------------------------------------------
// hfs_demod_intake_checker.sv : intake stream, pilot and ring checks
// ----------------------------------------------------------------------------

module hfs_demod_intake_checker
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Input stream
    input logic                 s_axis_tvalid,
    input logic                 s_axis_tready,
    input logic                 s_axis_tlast,
    input logic [IN_BEAT_W-1:0] s_axis_tdata,

    // Load commands and shadow sizes
    input logic                    start,
    input logic                    abort,
    input logic                    cancel,
    input logic [BEAT_COUNT_W-1:0] beats,
    input logic [        RB_W-1:0] n_rb,
    input logic [             1:0] duration,
    input logic [             2:0] antennas,

    // Load state
    input logic input_busy,
    input logic draining,
    input logic length_error,

    // Position counters
    input logic [          2:0] beat,
    input logic [ANTENNA_W-1:0] antenna,
    input logic [ SYMBOL_W-1:0] symbol,
    input logic [     RB_W-1:0] rb,

    // Pilots
    input logic                 pilot_valid,
    input logic                 pilot_ready,
    input re_t                  pilot_re,
    input logic [     RB_W-1:0] pilot_rb,
    input logic [ SYMBOL_W-1:0] pilot_symbol,
    input logic [ANTENNA_W-1:0] pilot_antenna,
    input logic [          1:0] pilot_index,

    // Ring
    input logic                        ring_write,
    input logic [RING_BEAT_ADDR_W-1:0] ring_write_addr,
    input logic [       IN_BEAT_W-1:0] ring_write_data,
    input logic [      RING_PTR_W-1:0] ring_written,
    input logic [      RING_PTR_W-1:0] ring_released
);

  logic accept;
  logic loading;
  logic keep;

  assign accept  = s_axis_tvalid & s_axis_tready;
  assign loading = input_busy & ~draining;
  assign keep    = accept & loading & ~abort;

  // ==========================================================================
  // Reference counts
  // ==========================================================================

  logic [BEAT_COUNT_W-1:0] kept;
  logic [  RING_PTR_W-1:0] writes;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      kept   <= '0;
      writes <= '0;
    end else begin
      kept   <= kept + BEAT_COUNT_W'(keep);
      writes <= writes + RING_PTR_W'(ring_write);
    end
  end

  // ==========================================================================
  // Input stream
  // ==========================================================================

  // Checked in reset too, so no beat is taken while rst_n is low
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_ready_only_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> input_busy);

  a_ready_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> s_axis_tready);

  a_draining_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> input_busy);

  a_tlast_ends_input :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && s_axis_tlast && !start |=> !input_busy && !s_axis_tready);

  a_no_beat_past_length :
  assert property (@(posedge clk) disable iff (!rst_n) keep |-> kept < beats);

  a_length_error_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && !start
  ) |-> length_error == $past(
      keep && (s_axis_tlast != (kept == beats - 1'b1))
  ));

  a_missing_tlast_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      keep && !s_axis_tlast && kept == beats - 1'b1 && !start |=> draining);

  // ==========================================================================
  // ABORT
  // ==========================================================================

  a_abort_before_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort && loading && kept == '0 |-> !s_axis_tready);

  a_abort_ends_empty_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort && loading && kept == '0 && !start |=> !input_busy);

  a_abort_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort && loading && kept != '0 && !(accept && s_axis_tlast) && !start |=> draining);

  a_cancel_keeps_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      draining && cancel && !(accept && s_axis_tlast) && !start |=> draining);

  // ==========================================================================
  // Counters
  // ==========================================================================

  a_counters_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading && !start |-> beat < 3'(BEATS_PER_GROUP) && {1'b0, antenna} < antennas
      && symbol < duration && rb < n_rb);

  a_counters_track_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      loading && !start |-> BEAT_COUNT_W'(beat)
      + BEAT_COUNT_W'(BEATS_PER_GROUP) * (BEAT_COUNT_W'(antenna)
      + BEAT_COUNT_W'(antennas) * (BEAT_COUNT_W'(symbol) + BEAT_COUNT_W'(duration) * BEAT_COUNT_W'(rb)))
      == kept);

  // ==========================================================================
  // Pilots
  // ==========================================================================

  a_pilot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pilot_valid && !pilot_ready && !start && !cancel |=> pilot_valid && $stable(
      pilot_re
  ) && $stable(
      pilot_rb
  ) && $stable(
      pilot_symbol
  ) && $stable(
      pilot_antenna
  ) && $stable(
      pilot_index
  ));

  a_pilot_from_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      keep && !beat[0] |=> pilot_valid && pilot_re == $past(
      s_axis_tdata[IN_BEAT_W-1:2*RE_W]
  ) && pilot_index == $past(
      beat[2:1]
  ) && pilot_rb == $past(
      rb
  ) && pilot_symbol == $past(
      symbol
  ) && pilot_antenna == $past(
      antenna
  ));

  a_pilot_tags_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pilot_valid |-> pilot_index < 2'(RB_PILOTS) && pilot_symbol < duration
      && {1'b0, pilot_antenna} < antennas && pilot_rb < n_rb);

  // ==========================================================================
  // Ring
  // ==========================================================================

  a_write_follows_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && !start
  ) |-> ring_write == $past(
      keep
  ));

  a_write_data :
  assert property (@(posedge clk) disable iff (!rst_n) ring_write |-> ring_write_data == $past(
      s_axis_tdata
  ));

  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_write |-> ring_write_addr == writes[RING_BEAT_ADDR_W-1:0]);

  a_write_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_write |-> RING_PTR_W'(writes - ring_released) < RING_PTR_W'(RING_BEATS));

  a_written_counts_writes :
  assert property (@(posedge clk) disable iff (!rst_n) ring_written == writes);

  a_ring_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
      RING_PTR_W'(ring_written - ring_released) <= RING_PTR_W'(RING_BEATS));

endmodule

bind hfs_demod_intake hfs_demod_intake_checker u_intake_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tlast   (s_axis_tlast),
    .s_axis_tdata   (s_axis_tdata),
    .start          (cfg.start),
    .abort          (cfg.abort),
    .cancel         (cfg.cancel),
    .beats          (cfg.size.beats),
    .n_rb           (cfg.size.n_rb),
    .duration       (cfg.cfg.duration),
    .antennas       (cfg.cfg.antennas),
    .input_busy     (load.input_busy),
    .draining       (load.draining),
    .length_error   (load.length_error),
    .beat           (beat_q),
    .antenna        (antenna_q),
    .symbol         (symbol_q),
    .rb             (rb_q),
    .pilot_valid    (pilot.valid),
    .pilot_ready    (pilot.ready),
    .pilot_re       (pilot.re),
    .pilot_rb       (pilot.rb),
    .pilot_symbol   (pilot.symbol),
    .pilot_antenna  (pilot.antenna),
    .pilot_index    (pilot.pilot),
    .ring_write     (ring.write),
    .ring_write_addr(ring.write_addr),
    .ring_write_data(ring.write_data),
    .ring_written   (ring.written),
    .ring_released  (ring.released)
);
