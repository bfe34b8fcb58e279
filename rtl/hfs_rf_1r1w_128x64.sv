// ----------------------------------------------------------------------------
// hfs_rf_1r1w_128x64.sv : 128x64 1R1W memory on a macro or flops
// ----------------------------------------------------------------------------

module hfs_rf_1r1w_128x64 #(
    parameter  bit          USE_MACRO,
    localparam int unsigned WIDTH      = 64,
    localparam int unsigned DEPTH      = 128,
    localparam int unsigned ADDR_WIDTH = 7
) (
    input  logic                  clk,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] waddr,
    input  logic [     WIDTH-1:0] wdata,
    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata
);

  // rdata is defined only in the cycle after re, and a read of the row being
  // written returns the old data. Storage has no reset.

  if (USE_MACRO) begin : g_macro
    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .wclk     (clk),
        .ren_in   (re),
        .wen_in   (we),
        .raddr_in (raddr),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in ('1),
        .rdata_out(rdata)
    );

  end else begin : g_flops
    // Flop array of the same timing
    hfs_flop_array #(
        .WIDTH          (WIDTH),
        .DEPTH          (DEPTH),
        .REGISTERED_READ(1'b1)
    ) u_array (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end

endmodule
