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
  logic [QUAD_W-1:0] cell_next [CHAN_ROWS][QUARTERS];

  // Write decodes per group
  logic [CHAN_GROUPS-1:0][CHAN_ROWS-1:0] row_decode;
  logic [CHAN_GROUPS-1:0][ QUARTERS-1:0] quarter_decode;

  always_comb begin
    for (int group = 0; group < CHAN_GROUPS; group++) begin
      row_decode[group]     = chan.we[group] ? CHAN_ROWS'(1) << chan.wrow[group] : '0;
      quarter_decode[group] = QUARTERS'(1) << chan.wquarter[group];
    end
  end

  // Group select with hold
  // The selects are kept as nets so that synthesis builds each one once per
  // cell and shares it across the 32 bits, instead of folding the decode into
  // every bit.
  (* keep *)logic [CHAN_GROUPS-1:0] cell_select[CHAN_ROWS][QUARTERS];
  (* keep *)logic                   cell_hold  [CHAN_ROWS][QUARTERS];

  always_comb begin
    for (int row = 0; row < CHAN_ROWS; row++) begin
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        for (int group = 0; group < CHAN_GROUPS; group++) begin
          cell_select[row][quarter][group] = row_decode[group][row] & quarter_decode[group][quarter];
        end
        cell_hold[row][quarter] = ~|cell_select[row][quarter];
      end
    end
  end

  always_comb begin
    for (int row = 0; row < CHAN_ROWS; row++) begin
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        cell_next[row][quarter] = {QUAD_W{cell_hold[row][quarter]}} & storage[row][quarter];
        for (int group = 0; group < CHAN_GROUPS; group++) begin
          cell_next[row][quarter] |= {QUAD_W{cell_select[row][quarter][group]}} & chan.wdata[group];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    storage <= cell_next;
  end

  // ==========================================================================
  // Row reads
  // ==========================================================================

  logic [CHAN_ROWS-1:0] read_decode_a;
  logic [CHAN_ROWS-1:0] read_decode_b;
  logic [   QUAD_W-1:0] read_quad_a   [QUARTERS];
  logic [   QUAD_W-1:0] read_quad_b   [QUARTERS];

  always_comb begin
    read_decode_a = CHAN_ROWS'(1) << chan.raddr_a;
    read_decode_b = CHAN_ROWS'(1) << chan.raddr_b;
    for (int quarter = 0; quarter < QUARTERS; quarter++) begin
      read_quad_a[quarter] = '0;
      read_quad_b[quarter] = '0;
      for (int row = 0; row < CHAN_ROWS; row++) begin
        read_quad_a[quarter] |= {QUAD_W{read_decode_a[row]}} & storage[row][quarter];
        read_quad_b[quarter] |= {QUAD_W{read_decode_b[row]}} & storage[row][quarter];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chan.re) begin
      for (int quarter = 0; quarter < QUARTERS; quarter++) begin
        chan.rdata_a[quarter*QUAD_LLRS+:QUAD_LLRS] <= read_quad_a[quarter];
        chan.rdata_b[quarter*QUAD_LLRS+:QUAD_LLRS] <= read_quad_b[quarter];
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
