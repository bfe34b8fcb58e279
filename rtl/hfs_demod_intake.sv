// ----------------------------------------------------------------------------
// hfs_demod_intake.sv : CORESET RE stream, pilot split and ring writes
// ----------------------------------------------------------------------------

module hfs_demod_intake
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Received REs
    input  logic [IN_BEAT_W-1:0] s_axis_tdata,
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic                 s_axis_tlast,

    hfs_demod_cfg_if.unit     cfg,
    hfs_demod_load_if.intake  load,
    hfs_demod_pilot_if.intake pilot,
    hfs_demod_ring_if.intake  ring
);

  localparam int BEAT_W = 3;

  // Bit 0 is input_busy and bit 1 is draining
  typedef enum logic [1:0] {
    IDLE     = 2'b00,
    LOADING  = 2'b01,
    DRAINING = 2'b11
  } intake_state_e;

  // ==========================================================================
  // Load state
  // ==========================================================================

  intake_state_e                    state_q;
  intake_state_e                    state_next;
  logic                             started_q;
  logic                             ready_q;
  logic          [BEAT_COUNT_W-1:0] beats_left_q;
  logic                             accept;
  logic                             abort_empty;
  logic                             keep;
  logic                             last_beat;

  // ABORT before the first beat closes the port in its own cycle, so the next
  // CORESET's first beat is never taken by this load.
  assign abort_empty   = cfg.abort & (state_q == LOADING) & ~started_q;
  assign s_axis_tready = rst_n & ready_q & ~abort_empty;
  assign accept        = s_axis_tvalid & s_axis_tready;

  // A beat that arrives with ABORT is dropped like the drain after it
  assign keep          = accept & (state_q == LOADING) & ~cfg.abort;
  assign last_beat     = beats_left_q == '0;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      LOADING: begin
        if (cfg.abort) begin
          if (!started_q || (accept && s_axis_tlast)) begin
            state_next = IDLE;
          end else begin
            state_next = DRAINING;
          end
        end else if (keep) begin
          if (s_axis_tlast) begin
            state_next = IDLE;
          end else if (last_beat) begin
            state_next = DRAINING;
          end
        end
      end
      DRAINING: begin
        if (accept && s_axis_tlast) begin
          state_next = IDLE;
        end
      end
      default: ;
    endcase
    if (cfg.start) begin
      state_next = LOADING;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q           <= IDLE;
      started_q         <= 1'b0;
      beats_left_q      <= '0;
      load.length_error <= 1'b0;
    end else begin
      state_q           <= state_next;
      load.length_error <= keep & (s_axis_tlast != last_beat);
      if (cfg.start) begin
        started_q    <= 1'b0;
        beats_left_q <= cfg.size.beats - 1'b1;
      end else if (keep) begin
        started_q    <= 1'b1;
        beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

  assign load.input_busy = state_q[0] | cfg.start;
  assign load.draining   = state_q[1];

  // ==========================================================================
  // Position counters
  // ==========================================================================

  logic [   BEAT_W-1:0] beat_q;
  logic [ANTENNA_W-1:0] antenna_q;
  logic [ SYMBOL_W-1:0] symbol_q;
  logic [     RB_W-1:0] rb_q;
  logic [   BEAT_W-1:0] beat_next;
  logic                 beat_wrap;
  logic                 antenna_wrap;
  logic                 symbol_wrap;

  assign beat_wrap    = beat_q == BEAT_W'(BEATS_PER_GROUP - 1);
  assign antenna_wrap = {1'b0, antenna_q} == cfg.cfg.antennas - 1'b1;
  assign symbol_wrap  = symbol_q == cfg.cfg.duration - 1'b1;
  assign beat_next    = keep ? (beat_wrap ? '0 : beat_q + 1'b1) : beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      beat_q    <= '0;
      antenna_q <= '0;
      symbol_q  <= '0;
      rb_q      <= '0;
    end else if (keep) begin
      beat_q <= beat_next;
      if (beat_wrap) begin
        antenna_q <= antenna_wrap ? '0 : antenna_q + 1'b1;
        if (antenna_wrap) begin
          symbol_q <= symbol_wrap ? '0 : symbol_q + 1'b1;
          if (symbol_wrap) begin
            rb_q <= rb_q + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Pilots
  // ==========================================================================
  // RE 1 of beats 0, 2 and 4 is subcarrier 1, 5 or 9. Pilots are at least two
  // beats apart, so one register keeps up while the estimator is ready.

  logic pilot_push;
  logic pilot_valid_next;

  assign pilot_push       = keep & ~beat_q[0];
  assign pilot_valid_next = pilot_push | (pilot.valid & ~pilot.ready);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start || cfg.cancel) begin
      pilot.valid <= 1'b0;
    end else begin
      pilot.valid <= pilot_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (pilot_push) begin
      pilot.re      <= s_axis_tdata[IN_BEAT_W-1:RE_W*2];
      pilot.rb      <= rb_q;
      pilot.symbol  <= symbol_q;
      pilot.antenna <= antenna_q;
      pilot.pilot   <= beat_q[2:1];
    end
  end

  // ==========================================================================
  // Ring writes
  // ==========================================================================
  // Beat k goes to ring beat k mod 256 one cycle after it is taken, and
  // written counts it one cycle after that.

  logic [RING_PTR_W-1:0] taken_q;
  logic [RING_PTR_W-1:0] taken_next;
  logic [RING_PTR_W-1:0] unread_next;

  assign taken_next  = taken_q + RING_PTR_W'(keep);
  assign unread_next = taken_next - ring.released;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      taken_q      <= '0;
      ring.write   <= 1'b0;
      ring.written <= '0;
    end else begin
      taken_q      <= taken_next;
      ring.write   <= keep;
      ring.written <= ring.written + RING_PTR_W'(ring.write);
    end
  end

  always_ff @(posedge clk) begin
    if (keep) begin
      ring.write_addr <= taken_q[RING_BEAT_ADDR_W-1:0];
      ring.write_data <= s_axis_tdata;
    end
  end

  // ==========================================================================
  // Ready
  // ==========================================================================
  // TREADY is registered, so the next beat is judged against this cycle's
  // released count, which can only grow. A drain takes every beat.

  logic ring_room;
  logic pilot_room;

  assign ring_room  = ~unread_next[RING_PTR_W-1];
  assign pilot_room = beat_next[0] | ~pilot_valid_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (cfg.start) begin
      ready_q <= 1'b1;
    end else begin
      unique case (state_next)
        LOADING:  ready_q <= ring_room & pilot_room;
        DRAINING: ready_q <= 1'b1;
        default:  ready_q <= 1'b0;
      endcase
    end
  end

endmodule
