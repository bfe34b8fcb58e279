// ----------------------------------------------------------------------------
// hfs_ram_1p_128x64.sv : 128x64 one-port RAM on a macro
// ----------------------------------------------------------------------------

module hfs_ram_1p_128x64 #(
    localparam int unsigned WIDTH      = 64,
    localparam int unsigned ADDR_WIDTH = 7
) (
    input  logic                  clk,
    input  logic                  ce,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  // rdata is defined only in the cycle after a read (ce without we). The
  // macro has no write mask and no reset.
  fakeram7_128x64 u_macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
  );

endmodule
