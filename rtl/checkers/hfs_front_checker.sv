// ----------------------------------------------------------------------------
// hfs_front_checker.sv : soft-bit front end handshake and ownership checks
// ----------------------------------------------------------------------------

module hfs_front_checker
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Input stream and load state
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic                   s_axis_tlast,
    input logic                   loaded,
    input logic                   receiving,
    input logic [CCE_COUNT_W-1:0] cce_count,
    input logic                   stream_error,
    input logic                   discard,
    input logic                   take,
    input logic                   hold,

    // CCE buffer reads and their capture in rate recovery
    input logic                                rd_re,
    input logic [CCE_QUAD_W-1:0]               rd_quad,
    input logic                                rd_grant,
    input logic [  ROW_LLRS-1:0][LLR_IN_W-1:0] rd_data,
    input logic                                capture,
    input logic [  ROW_LLRS-1:0][LLR_IN_W-1:0] captured,

    // Store port and decode core activity
    input logic                   store_locked,
    input logic                   store_we,
    input logic [STORE_ROW_W-1:0] store_waddr,
    input logic                   store_re,
    input logic                   core_re,
    input logic                   core_we,
    input logic                   code_valid,

    // Hypothesis issue
    input logic hyp_valid,
    input logic hyp_ready,
    input hyp_t hyp,

    // Channel buffer
    input logic [CHAN_COLUMNS-1:0]                 chan_we,
    input logic [CHAN_COLUMNS-1:0][CHAN_ROW_W-1:0] chan_wrow,
    input logic                                    chan_fill_done,
    input logic                                    chan_full,
    input logic                                    chan_re,
    input logic                                    chan_release
);

  localparam int CELLS = N_MAX / QUAD_LLRS;

  // ==========================================================================
  // Input stream
  // ==========================================================================

  // Checked in reset too, so no transfer completes while rst_n is low
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready == (!loaded && !hold));

  a_loaded_not_receiving :
  assert property (@(posedge clk) disable iff (!rst_n) !(loaded && receiving));

  a_cce_count_cap :
  assert property (@(posedge clk) disable iff (!rst_n) cce_count <= CCE_COUNT_W'(CCE_DEPTH));

  a_error_needs_beat :
  assert property (@(posedge clk) disable iff (!rst_n) stream_error |-> $past(
      s_axis_tvalid && s_axis_tready
  ));

  a_take_when_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> loaded);

  a_hold_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> hold);

  a_discard_idle :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !hold && !take);

  a_tlast_clears_receiving :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && s_axis_tlast |=> loaded && !receiving);

  // The buffer only serves a job that holds it
  a_read_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rd_re |-> hold && !loaded);

  // ==========================================================================
  // Store reads
  // ==========================================================================

  a_request_holds :
  assert property (@(posedge clk) disable iff (!rst_n) rd_re && !rd_grant |=> rd_re && $stable(
      rd_quad
  ));

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_re);

  a_grant_captured :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |=> capture);

  a_capture_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> $past(rd_grant));

  a_capture_data :
  assert property (@(posedge clk) disable iff (!rst_n) capture |=> captured == $past(rd_data));

  // ==========================================================================
  // Store writes
  // ==========================================================================
  // A row is open from its low-half beat until its write. Every row of a
  // stream must be written before a job takes the buffer or reads it.

  localparam int BEAT_W = $clog2(MAX_BEATS + 2);

  logic              accept;
  logic              stored_beat;
  logic [BEAT_W-1:0] beat_q;
  logic              row_open_q;

  assign accept      = s_axis_tvalid && s_axis_tready;
  assign stored_beat = accept && (beat_q < BEAT_W'(MAX_BEATS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q     <= '0;
      row_open_q <= 1'b0;
    end else begin
      if (accept) begin
        beat_q <= s_axis_tlast ? '0 : (beat_q > BEAT_W'(MAX_BEATS)) ? beat_q : beat_q + 1'b1;
      end
      if (store_we) begin
        row_open_q <= 1'b0;
      end else if (stored_beat && !beat_q[0]) begin
        row_open_q <= 1'b1;
      end
    end
  end

  a_store_locked_by_hold :
  assert property (@(posedge clk) disable iff (!rst_n) store_locked == hold);

  a_store_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_we |-> !loaded && !hold && !code_valid && !core_re && !core_we);

  a_store_write_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_we |-> store_waddr < STORE_ROW_W'(STORE_ROWS));

  a_last_row_with_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_beat && s_axis_tlast |-> store_we && (store_waddr == STORE_ROW_W'(beat_q >> 1)));

  a_rows_written_before_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !row_open_q);

  a_rows_written_before_read :
  assert property (@(posedge clk) disable iff (!rst_n) store_re |-> !row_open_q);

  // ==========================================================================
  // Hypothesis issue
  // ==========================================================================

  a_hyp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hyp_valid && !hyp_ready |=> hyp_valid && $stable(
      hyp
  ));

  // Rate recovery relies on a candidate inside the loaded CCEs, E a multiple
  // of four and N of at least 128, which A of 12 or more guarantees
  a_hyp_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      hyp_valid |-> 32'(hyp.e_len) == LLRS_PER_CCE * 32'(hyp.agg_level)
      && 32'(hyp.first_cce) + 32'(hyp.agg_level) <= 32'(cce_count)
      && 32'(hyp.k_len) == 32'(hyp.a_len) + CRC_W
      && hyp.a_len >= A_W'(A_MIN) && hyp.a_len <= A_W'(A_MAX)
      && 32'(hyp.k_len) <= 32'(hyp.e_len));

  // ==========================================================================
  // Channel buffer ownership
  // ==========================================================================

  a_no_write_while_full :
  assert property (@(posedge clk) disable iff (!rst_n) |chan_we |-> !chan_full);

  a_no_read_while_empty :
  assert property (@(posedge clk) disable iff (!rst_n) chan_re |-> chan_full);

  a_fill_done_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) chan_fill_done |-> !chan_full);

  a_release_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) chan_release |-> chan_full);

  a_full_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) chan_fill_done |=> chan_full);

  a_free_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) chan_release |=> !chan_full);

  // ==========================================================================
  // Fill coverage
  // ==========================================================================
  // Every quarter row of positions 0 to N-1 is written exactly once per fill,
  // and nothing above N, so at fill_done the written cells are a prefix of
  // 32, 64 or 128 cells.

  logic [CELLS-1:0] written;
  logic [CELLS-1:0] cells_now;
  logic [CELLS-1:0] written_next;

  always_comb begin
    cells_now = '0;
    for (int column = 0; column < CHAN_COLUMNS; column++) begin
      if (chan_we[column]) begin
        cells_now[{chan_wrow[column], 2'(column)}] = 1'b1;
      end
    end
    written_next = written | cells_now;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || chan_fill_done) begin
      written <= '0;
    end else begin
      written <= written_next;
    end
  end

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n) (written & cells_now) == '0);

  a_fill_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_fill_done |-> written_next == CELLS'({CELLS / 4{1'b1}})
      || written_next == CELLS'({CELLS / 2{1'b1}}) || written_next == '1);

endmodule

bind hfs_top hfs_front_checker u_front_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tlast  (s_axis_tlast),
    .loaded        (stream.loaded),
    .receiving     (stream.receiving),
    .cce_count     (stream.cce_count),
    .stream_error  (stream.stream_error),
    .discard       (stream.discard),
    .take          (stream.take),
    .hold          (stream.hold),
    .rd_re         (cce_rd.re),
    .rd_quad       (cce_rd.quad),
    .rd_grant      (cce_rd.grant),
    .rd_data       (cce_rd.data),
    .capture       (u_rate_recovery.capture),
    .captured      (u_rate_recovery.captured),
    .store_locked  (store.locked),
    .store_we      (store.we),
    .store_waddr   (store.waddr),
    .store_re      (store.re),
    .core_re       (bank.re),
    .core_we       (|bank.we),
    .code_valid    (code.valid),
    .hyp_valid     (hyp_rate.valid),
    .hyp_ready     (hyp_rate.ready),
    .hyp           (hyp_rate.hyp),
    .chan_we       (chan.we),
    .chan_wrow     (chan.wrow),
    .chan_fill_done(chan.fill_done),
    .chan_full     (chan.full),
    .chan_re       (chan.re),
    .chan_release  (chan.release_buf)
);
