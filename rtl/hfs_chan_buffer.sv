// ----------------------------------------------------------------------------
// hfs_chan_buffer.sv : channel LLR rows with group writes
// ----------------------------------------------------------------------------

module hfs_chan_buffer
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hfs_chan_if.buffer chan
);

  localparam int QUARTERS = ROW_LLRS / QUAD_LLRS;
  localparam int QUAD_W = QUAD_LLRS * LLR_W;

  // ==========================================================================
  // Storage
  // ==========================================================================
  // Four writes land in one cycle, each on any row and quarter, which no
  // single-port wrapper offers, so the rows are plain flops decoded here.

  logic [QUAD_W-1:0] storage   [CHAN_ROWS][QUARTERS];
  logic              cell_we   [CHAN_ROWS][QUARTERS];
  logic [QUAD_W-1:0] cell_wdata[CHAN_ROWS][QUARTERS];

  // Group select per quarter
  always_comb begin
    for (int row = 0; row < CHAN_ROWS; row++) begin
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        cell_we[row][quarter]    = 1'b0;
        cell_wdata[row][quarter] = '0;
        for (int group = 0; group < CHAN_GROUPS; group++) begin
          if (chan.we[group] && (chan.wrow[group] == CHAN_ROW_W'(row))
              && (chan.wquarter[group] == 2'(quarter))) begin
            cell_we[row][quarter]    = 1'b1;
            cell_wdata[row][quarter] = cell_wdata[row][quarter] | chan.wdata[group];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < CHAN_ROWS; row++) begin
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        if (cell_we[row][quarter]) begin
          storage[row][quarter] <= cell_wdata[row][quarter];
        end
      end
    end
  end

  // ==========================================================================
  // Row reads
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (chan.re) begin
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        chan.rdata_a[quarter*QUAD_LLRS+:QUAD_LLRS] <= storage[chan.raddr_a][quarter];
        chan.rdata_b[quarter*QUAD_LLRS+:QUAD_LLRS] <= storage[chan.raddr_b][quarter];
      end
    end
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
