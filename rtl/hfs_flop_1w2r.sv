// ----------------------------------------------------------------------------
// hfs_flop_1w2r.sv : flop storage with one write and two read ports
// ----------------------------------------------------------------------------

module hfs_flop_1w2r #(
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned DEPTH      = 32,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr_a,
    input  logic [ADDR_WIDTH-1:0] raddr_b,
    output logic [     WIDTH-1:0] rdata_a,
    output logic [     WIDTH-1:0] rdata_b
);

  // Each stored bit sees one hold-or-write select. Storage has no reset, so a
  // row read before its first write is X in simulation.
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      storage[waddr] <= wdata;
    end
  end

  // Read ports
  // Both reads share the enable. A read of the row being written returns the
  // old data.
  always_ff @(posedge clk) begin
    if (re) begin
      rdata_a <= storage[raddr_a];
      rdata_b <= storage[raddr_b];
    end
  end

endmodule
