// ----------------------------------------------------------------------------
// fakeregfile_128x64.sv : simulation model of the ASAP7 128x64 register file
// ----------------------------------------------------------------------------

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  localparam int ROWS = 128;

  logic [63:0] rows[ROWS];

  // Write port
  // An unknown enable or address may hit any row, so the whole array is
  // poisoned. Only four-state simulators (gate-level runs) can see this.
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int row = 0; row < ROWS; row++) begin
        rows[row] <= 'x;
      end
    end else if (wen_in) begin
      rows[waddr_in] <= (rows[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read port
  // The output is undefined after a cycle without ren_in, so nothing may rely
  // on it holding the last read.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= rows[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
