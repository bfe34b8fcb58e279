// ----------------------------------------------------------------------------
// fakeram7_128x64.sv : simulation model of the ASAP7 128x64 one-port RAM
// ----------------------------------------------------------------------------

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int ROWS = 128;

  logic [63:0] rows[ROWS];

  // Write
  // An unknown enable or address may hit any row, so the whole array is
  // poisoned. Only four-state simulators (gate-level runs) can see this.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      for (int row = 0; row < ROWS; row++) begin
        rows[row] <= 'x;
      end
    end else if (ce_in && we_in) begin
      rows[addr_in] <= wd_in;
    end
  end

  // Read
  // The output is defined only in the cycle after a read. A write cycle or a
  // cycle without ce_in leaves it undefined.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= rows[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
