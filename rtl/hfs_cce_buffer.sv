// ----------------------------------------------------------------------------
// hfs_cce_buffer.sv : CORESET soft-bit store with stream intake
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
    hfs_cce_rd_if.buffer rd
);

  // ==========================================================================
  // Storage layout
  // ==========================================================================
  // Quad q lives in bank q mod 4, so the four quads of a 16-LLR read come from
  // four different banks. Bank rows alternate between two flop arrays to keep
  // each array under 4,096 bits.

  localparam int BANKS = ROW_LLRS / QUAD_LLRS;
  localparam int HALVES = 2;
  localparam int BANK_ROWS = CCE_QUADS / BANKS;
  localparam int HALF_ROWS = BANK_ROWS / HALVES;
  localparam int HALF_ADDR_W = $clog2(HALF_ROWS);
  localparam int BANK_ROW_W = CCE_QUAD_W - 1;
  localparam int QUAD_W = QUAD_LLRS * LLR_IN_W;
  localparam int BEAT_COUNT_W = $clog2(MAX_BEATS + 2);
  localparam int CCE_FILL_W = $clog2(LLRS_PER_CCE);
  localparam int QUADS_PER_BEAT = LLRS_PER_BEAT / QUAD_LLRS;

  // ==========================================================================
  // Stream intake
  // ==========================================================================

  logic                    accept;
  logic                    store;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic [ CCE_COUNT_W-1:0] cce_run;
  logic [  CCE_FILL_W-1:0] cce_fill;
  logic [ CCE_COUNT_W-1:0] cce_run_next;
  logic [  CCE_FILL_W-1:0] cce_fill_next;
  logic [  CCE_FILL_W-1:0] fill_sum;

  assign s_axis_tready = rst_n & ~stream.loaded & ~stream.hold;
  assign accept        = s_axis_tvalid & s_axis_tready;
  assign store         = accept & (beat_count < BEAT_COUNT_W'(MAX_BEATS));

  // Whole CCEs so far, counting this beat
  always_comb begin
    fill_sum      = cce_fill + CCE_FILL_W'(LLRS_PER_BEAT);
    cce_run_next  = cce_run;
    cce_fill_next = cce_fill;
    if (store) begin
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
  // Banks
  // ==========================================================================
  // Beat b holds quads 2b and 2b+1, which sit in banks 0 and 1 (b even) or 2
  // and 3 (b odd), at bank row b/2.

  logic [      BANKS-1:0][    HALVES-1:0]             array_we;
  logic [      BANKS-1:0][    HALVES-1:0]             array_re;
  logic [      BANKS-1:0][    QUAD_W-1:0]             bank_wdata;
  logic [      BANKS-1:0][    HALVES-1:0][QUAD_W-1:0] array_rdata;
  logic [      BANKS-1:0][BANK_ROW_W-1:0]             read_row;
  logic [      BANKS-1:0]                             read_half;
  logic [      BANKS-1:0]                             read_inside;
  logic [HALF_ADDR_W-1:0]                             write_addr;
  logic                                               write_odd;
  logic                                               write_half;

  assign write_addr = beat_count[HALF_ADDR_W+1:2];
  assign write_half = beat_count[1];
  assign write_odd  = beat_count[0];

  // Bank rows of a read at quad address rd.quad
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      read_row[bank] = BANK_ROW_W'(rd.quad[CCE_QUAD_W-1:2]);
      if (2'(bank) < rd.quad[1:0]) begin
        read_row[bank] = read_row[bank] + 1'b1;
      end
      read_half[bank]   = read_row[bank][0];
      read_inside[bank] = read_row[bank] < BANK_ROW_W'(BANK_ROWS);
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_wdata[bank] = s_axis_tdata[(bank%QUADS_PER_BEAT)*QUAD_W+:QUAD_W];
      for (int half = 0; half < HALVES; half++) begin
        array_we[bank][half] = store && (write_odd == 1'(bank / QUADS_PER_BEAT))
            && (write_half == 1'(half));
        array_re[bank][half] = rd.re && read_inside[bank] && (read_half[bank] == 1'(half));
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar half = 0; half < HALVES; half++) begin : g_half
      hfs_flop_array #(
          .WIDTH          (QUAD_W),
          .DEPTH          (HALF_ROWS),
          .REGISTERED_READ(1'b1)
      ) u_array (
          .clk  (clk),
          .we   (array_we[bank][half]),
          .waddr(write_addr),
          .wdata(bank_wdata[bank]),
          .re   (array_re[bank][half]),
          .raddr(read_row[bank][HALF_ADDR_W:1]),
          .rdata(array_rdata[bank][half])
      );
    end
  end

  // ==========================================================================
  // Read alignment
  // ==========================================================================

  logic [BANKS-1:0]             data_half;
  logic [BANKS-1:0]             data_inside;
  logic [      1:0]             data_rotate;
  logic [BANKS-1:0][QUAD_W-1:0] bank_quad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_half   <= '0;
      data_inside <= '0;
      data_rotate <= '0;
    end else if (rd.re) begin
      data_half   <= read_half;
      data_inside <= read_inside;
      data_rotate <= rd.quad[1:0];
    end
  end

  // Quads past the end of the buffer read as zero
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_quad[bank] = data_inside[bank] ? array_rdata[bank][data_half[bank]] : '0;
    end
    for (int quad = 0; quad < BANKS; quad++) begin
      rd.data[quad*QUAD_LLRS+:QUAD_LLRS] = bank_quad[2'(quad)+data_rotate];
    end
  end

endmodule
