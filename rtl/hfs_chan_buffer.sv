// ----------------------------------------------------------------------------
// hfs_chan_buffer.sv : channel LLR rows in four quarter columns
// ----------------------------------------------------------------------------

module hfs_chan_buffer
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hfs_chan_if.buffer chan
);

  localparam int QUAD_W = QUAD_LLRS * LLR_W;

  // ==========================================================================
  // Columns
  // ==========================================================================
  // Column c holds LLRs 4c to 4c+3 of every row. Rate recovery writes at
  // most one quad per column a cycle, and both reads take the same quarter
  // of their rows from every column.

  for (genvar column = 0; column < CHAN_COLUMNS; column++) begin : g_column
    logic [QUAD_W-1:0] read_quad_a;
    logic [QUAD_W-1:0] read_quad_b;

    hfs_flop_1w2r #(
        .WIDTH(QUAD_W),
        .DEPTH(CHAN_ROWS)
    ) u_column (
        .clk    (clk),
        .we     (chan.we[column]),
        .waddr  (chan.wrow[column]),
        .wdata  (chan.wdata[column]),
        .re     (chan.re),
        .raddr_a(chan.raddr_a),
        .raddr_b(chan.raddr_b),
        .rdata_a(read_quad_a),
        .rdata_b(read_quad_b)
    );

    assign chan.rdata_a[column*QUAD_LLRS+:QUAD_LLRS] = read_quad_a;
    assign chan.rdata_b[column*QUAD_LLRS+:QUAD_LLRS] = read_quad_b;
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan.full <= 1'b0;
    end else if (chan.fill_done) begin
      chan.full <= 1'b1;
    end else if (chan.release_buf) begin
      chan.full <= 1'b0;
    end
  end

endmodule
