// ----------------------------------------------------------------------------
// hfs_flop_array.sv : flop storage with one write and one read port
// ----------------------------------------------------------------------------

module hfs_flop_array #(
    parameter  int unsigned WIDTH           = 8,
    parameter  int unsigned DEPTH           = 16,
    parameter  bit          REGISTERED_READ = 1'b1,
    localparam int unsigned ADDR_WIDTH      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata
);

  // Storage has no reset, so a row read before its first write is X in
  // simulation.
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (we) begin
      storage[waddr] <= wdata;
    end
  end

  // Read port
  // A registered read of the row being written returns the old data. The
  // combinational read ignores re.
  if (REGISTERED_READ) begin : g_registered_read
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= storage[raddr];
      end
    end
  end else begin : g_combinational_read
    assign rdata = storage[raddr];
  end

endmodule
