// ----------------------------------------------------------------------------
// hfs_cce_buffer_formal.sv : proof harness of the CCE buffer
// ----------------------------------------------------------------------------

module hfs_cce_buffer_formal
  import hfs_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [ IN_BEAT_W-1:0] s_axis_tdata,
    input logic                  s_axis_tvalid,
    input logic                  s_axis_tlast,
    input logic                  discard,
    input logic                  take,
    input logic                  job_end,
    input logic                  read,
    input logic [CCE_QUAD_W-1:0] read_quad,
    input logic [CCE_QUAD_W-1:0] watched_quad
);

  localparam int QUAD_W = QUAD_LLRS * LLR_IN_W;
  localparam int BANKS = ROW_LLRS / QUAD_LLRS;
  localparam int BEAT_W = 9;
  localparam int OFFSET_W = CCE_QUAD_W + 1;
  localparam logic [BEAT_W-1:0] LAST_STORED = BEAT_W'(MAX_BEATS - 1);
  localparam logic [BEAT_W-1:0] BEAT_CAP = BEAT_W'(MAX_BEATS + 1);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  hfs_stream_if stream ();
  hfs_cce_rd_if rd ();

  logic s_axis_tready;
  logic hold_q;

  assign stream.discard = discard;
  assign stream.take    = take;
  assign stream.hold    = hold_q;
  assign rd.re          = read;
  assign rd.quad        = read_quad;

  hfs_cce_buffer u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .stream       (stream.buffer),
      .rd           (rd.buffer)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  // The initial value marks the first step of every trace, which is held in
  // reset. Nothing else in the harness or the unit relies on initial values.

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Job side
  // ==========================================================================
  // A job takes a loaded buffer and holds it until it ends. DISCARD comes
  // from software while no job runs, and rate recovery reads only while the
  // buffer is held. The watched quad is chosen freely and then held.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (take) begin
      hold_q <= 1'b1;
    end else if (job_end) begin
      hold_q <= 1'b0;
    end
  end

  always_comb begin
    if (take) begin
      assume (stream.loaded && !hold_q);
    end
    if (discard) begin
      assume (!hold_q && !take);
    end
    if (job_end) begin
      assume (hold_q);
    end
    if (read) begin
      assume (hold_q);
    end
    assume (32'(watched_quad) < CCE_QUADS);
  end

  always_ff @(posedge clk) begin
    if (started_q) begin
      assume (watched_quad == $past(watched_quad));
    end
  end

  // ==========================================================================
  // Reference stream state
  // ==========================================================================
  // beats_q counts the beats of the stream in progress and stops one past the
  // last stored beat, which is all the rules below need.

  logic                   accept;
  logic [     BEAT_W-1:0] beats_q;
  logic [     BEAT_W-1:0] stored_beats;
  logic [     BEAT_W+3:0] stored_llrs;
  logic                   loaded_q;
  logic [CCE_COUNT_W-1:0] cce_count_q;
  logic [CCE_COUNT_W-1:0] whole_cces;
  logic [     BEAT_W-1:0] beats_next;

  assign accept = s_axis_tvalid && s_axis_tready;

  // Whole CCEs of the stream so far, this beat included, capped at 32
  always_comb begin
    beats_next   = (beats_q < BEAT_CAP) ? beats_q + 1'b1 : beats_q;
    stored_beats = (beats_next > BEAT_W'(MAX_BEATS)) ? BEAT_W'(MAX_BEATS) : beats_next;
    stored_llrs  = (BEAT_W + 4)'(stored_beats) * (BEAT_W + 4)'(LLRS_PER_BEAT);
    whole_cces   = CCE_COUNT_W'(stored_llrs / (BEAT_W + 4)'(LLRS_PER_CCE));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q     <= '0;
      loaded_q    <= 1'b0;
      cce_count_q <= '0;
    end else if (accept) begin
      beats_q <= s_axis_tlast ? '0 : beats_next;
      if (s_axis_tlast) begin
        loaded_q    <= 1'b1;
        cce_count_q <= whole_cces;
      end
    end else if (take) begin
      loaded_q <= 1'b0;
    end else if (discard && loaded_q) begin
      loaded_q    <= 1'b0;
      cce_count_q <= '0;
    end
  end

  // ==========================================================================
  // Reference quad
  // ==========================================================================
  // Beat b stores quads 2b and 2b+1 while b is below 432.

  logic              watched_valid_q;
  logic [QUAD_W-1:0] watched_data_q;
  logic              watched_store;

  assign watched_store = accept && (beats_q <= LAST_STORED)
      && (beats_q == BEAT_W'(watched_quad >> 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_valid_q <= 1'b0;
    end else if (watched_store) begin
      watched_valid_q <= 1'b1;
    end
    if (watched_store) begin
      watched_data_q <= s_axis_tdata[watched_quad[0]*QUAD_W+:QUAD_W];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [CCE_QUAD_W-1:0] read_quad_q;
  logic [  OFFSET_W-1:0] past_quad;
  logic [  OFFSET_W-1:0] watched_offset;

  always_ff @(posedge clk) begin
    read_quad_q <= read_quad;
  end

  assign past_quad      = OFFSET_W'(read_quad_q);
  assign watched_offset = OFFSET_W'(watched_quad) - past_quad;

  always_ff @(posedge clk) begin
    if (started_q) begin
      if (!rst_n) begin
        assert (!s_axis_tready);
      end

      if (rst_n) begin
        // Ready rule and load state
        assert (s_axis_tready == (!stream.loaded && !hold_q));
        assert (stream.loaded == loaded_q);
        assert (stream.receiving == (beats_q != '0));
        assert (stream.cce_count == cce_count_q);
        assert (!(stream.loaded && stream.receiving));
      end

      // Error exactly on the first beat past 432
      if (rst_n && $past(rst_n)) begin
        assert (stream.stream_error == $past(accept && (beats_q == BEAT_W'(MAX_BEATS))));
      end

      // Reads return the last stored data, zero past the buffer
      if (rst_n && $past(rst_n && read)) begin
        for (int quad = 0; quad < BANKS; quad++) begin
          if (past_quad + OFFSET_W'(quad) >= OFFSET_W'(CCE_QUADS)) begin
            assert (rd.data[quad*QUAD_LLRS+:QUAD_LLRS] == '0);
          end
          if ((watched_offset == OFFSET_W'(quad)) && $past(watched_valid_q)) begin
            assert (rd.data[quad*QUAD_LLRS+:QUAD_LLRS] == $past(watched_data_q));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================
  // The intake counters follow the reference beat count, and the watched
  // quad sits at bank q mod 4, bank row q/4, half (q/4) mod 2.

  logic [BEAT_W-1:0] capped_beats;
  logic [BEAT_W+3:0] capped_llrs;
  logic [       7:0] watched_row;
  logic [       6:0] watched_address;
  logic [QUAD_W-1:0] stored_quad     [BANKS][2];
  logic [QUAD_W-1:0] watched_stored;

  assign capped_beats    = (beats_q > BEAT_W'(MAX_BEATS)) ? BEAT_W'(MAX_BEATS) : beats_q;
  assign capped_llrs     = (BEAT_W + 4)'(capped_beats) * (BEAT_W + 4)'(LLRS_PER_BEAT);
  assign watched_row     = watched_quad[CCE_QUAD_W-1:2];
  assign watched_address = watched_row[7:1];
  assign watched_stored  = stored_quad[watched_quad[1:0]][watched_row[0]];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_peek_bank
    for (genvar half = 0; half < 2; half++) begin : g_peek_half
      assign stored_quad[bank][half] =
          u_dut.g_bank[bank].g_half[half].u_array.storage[watched_address];
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (beats_q <= BEAT_CAP);
      assert (32'(u_dut.beat_count) == 32'(beats_q));
      assert (32'(u_dut.cce_run) == 32'(capped_llrs / (BEAT_W + 4)'(LLRS_PER_CCE)));
      assert (32'(u_dut.cce_fill) == 32'(capped_llrs % (BEAT_W + 4)'(LLRS_PER_CCE)));
      assert (stream.cce_count <= CCE_COUNT_W'(CCE_DEPTH));
      if (stream.loaded || hold_q) begin
        assert (beats_q == '0);
      end
      if (watched_valid_q) begin
        assert (watched_stored == watched_data_q);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      cover (stream.loaded && (stream.cce_count == 6'd1));
      cover ($past(read && watched_valid_q) && (watched_offset == 11'd2) && (watched_data_q != '0));
      cover ($past(discard) && $past(stream.loaded) && !stream.loaded);
    end
  end

endmodule
