// ----------------------------------------------------------------------------
// hfs_cce_buffer.sv : CORESET stream intake and store access
// ----------------------------------------------------------------------------

module hfs_cce_buffer
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CORESET soft bits
    input  logic [IN_BEAT_W-1:0] s_axis_tdata,
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic                 s_axis_tlast,

    hfs_stream_if.buffer stream,
    hfs_cce_rd_if.buffer rd,
    hfs_store_if.buffer  store
);

  localparam int BEAT_COUNT_W = $clog2(MAX_BEATS + 2);
  localparam int CCE_FILL_W = $clog2(LLRS_PER_CCE);
  localparam int ROW_QUADS = ROW_LLRS / QUAD_LLRS;

  // ==========================================================================
  // Stream intake
  // ==========================================================================

  logic                    accept;
  logic                    stored_beat;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic [ CCE_COUNT_W-1:0] cce_run;
  logic [  CCE_FILL_W-1:0] cce_fill;
  logic [ CCE_COUNT_W-1:0] cce_run_next;
  logic [  CCE_FILL_W-1:0] cce_fill_next;
  logic [  CCE_FILL_W-1:0] fill_sum;

  assign s_axis_tready = rst_n & ~stream.loaded & ~stream.hold;
  assign accept        = s_axis_tvalid & s_axis_tready;
  assign stored_beat   = accept & (beat_count < BEAT_COUNT_W'(MAX_BEATS));

  // Whole CCEs so far, counting this beat
  always_comb begin
    fill_sum      = cce_fill + CCE_FILL_W'(LLRS_PER_BEAT);
    cce_run_next  = cce_run;
    cce_fill_next = cce_fill;
    if (stored_beat) begin
      if (fill_sum >= CCE_FILL_W'(LLRS_PER_CCE)) begin
        cce_run_next  = cce_run + 1'b1;
        cce_fill_next = fill_sum - CCE_FILL_W'(LLRS_PER_CCE);
      end else begin
        cce_fill_next = fill_sum;
      end
    end
  end

  // Beats past the last stored one keep the count at its cap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
      cce_run    <= '0;
      cce_fill   <= '0;
    end else if (accept && s_axis_tlast) begin
      beat_count <= '0;
      cce_run    <= '0;
      cce_fill   <= '0;
    end else if (accept) begin
      if (beat_count <= BEAT_COUNT_W'(MAX_BEATS)) begin
        beat_count <= beat_count + 1'b1;
      end
      cce_run  <= cce_run_next;
      cce_fill <= cce_fill_next;
    end
  end

  // ==========================================================================
  // Load state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream.receiving <= 1'b0;
      stream.loaded    <= 1'b0;
      stream.cce_count <= '0;
    end else if (accept) begin
      stream.receiving <= ~s_axis_tlast;
      if (s_axis_tlast) begin
        stream.loaded    <= 1'b1;
        stream.cce_count <= cce_run_next;
      end
    end else if (stream.take) begin
      stream.loaded <= 1'b0;
    end else if (stream.discard && stream.loaded) begin
      stream.loaded    <= 1'b0;
      stream.cce_count <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream.stream_error <= 1'b0;
    end else begin
      stream.stream_error <= accept & (beat_count == BEAT_COUNT_W'(MAX_BEATS));
    end
  end

  // ==========================================================================
  // Row writes
  // ==========================================================================
  // Beat 2r is the low half of store row r and waits in a register. The row
  // is written with beat 2r+1, or with beat 2r alone and a zero high half
  // when that beat ends the stream. The write lands in the cycle of the beat,
  // so a job that takes the buffer in the next cycle finds every row in place.

  logic                 odd_beat;
  logic [IN_BEAT_W-1:0] low_half;

  assign odd_beat = beat_count[0];

  always_ff @(posedge clk) begin
    if (stored_beat && !odd_beat) begin
      low_half <= s_axis_tdata;
    end
  end

  assign store.locked = stream.hold;
  assign store.we     = stored_beat & (odd_beat | s_axis_tlast);
  assign store.waddr  = STORE_ROW_W'(beat_count >> 1);
  assign store.wdata  = odd_beat ? {s_axis_tdata, low_half} : {IN_BEAT_W'(0), s_axis_tdata};

  // ==========================================================================
  // Row reads
  // ==========================================================================
  // Quad q starts in store row q/4, and its sixteen soft bits reach into row
  // q/4+1. A read that starts past the store is granted at once without a
  // macro access, and every row past the store reads as zero.

  logic [STORE_ROW_W-1:0] read_row;
  logic                   low_inside;
  logic                   high_inside;

  assign read_row    = rd.quad[CCE_QUAD_W-1:2];
  assign low_inside  = rd.quad < CCE_QUAD_W'(CCE_QUADS);
  assign high_inside = read_row < STORE_ROW_W'(STORE_ROWS - 1);

  assign store.re    = rd.re & low_inside;
  assign store.raddr = read_row;
  assign rd.grant    = store.grant | (rd.re & ~low_inside);

  // ==========================================================================
  // Read alignment
  // ==========================================================================

  logic                                                data_low_inside;
  logic                                                data_high_inside;
  logic [            1:0]                              data_rotate;
  logic [2*ROW_QUADS-1:0][QUAD_LLRS-1:0][LLR_IN_W-1:0] window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_low_inside  <= 1'b0;
      data_high_inside <= 1'b0;
      data_rotate      <= '0;
    end else if (rd.grant) begin
      data_low_inside  <= low_inside;
      data_high_inside <= high_inside;
      data_rotate      <= rd.quad[1:0];
    end
  end

  // Both rows side by side, the window starting at quad q mod 4
  always_comb begin
    window[ROW_QUADS-1:0]           = data_low_inside ? store.rdata[0] : '0;
    window[2*ROW_QUADS-1:ROW_QUADS] = data_high_inside ? store.rdata[1] : '0;
    for (int quad = 0; quad < ROW_QUADS; quad++) begin
      rd.data[quad*QUAD_LLRS+:QUAD_LLRS] = window[3'(quad)+3'(data_rotate)];
    end
  end

endmodule
