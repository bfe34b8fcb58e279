// ----------------------------------------------------------------------------
// hfs_rf_1r1w.sv : 1R1W memory on register-file macros or flops
// ----------------------------------------------------------------------------

module hfs_rf_1r1w #(
    parameter  int unsigned WIDTH      = 46,
    parameter  int unsigned DEPTH      = 32,
    parameter  bit          USE_MACRO,
    localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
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
  // written returns the old data. Storage has no reset, so a row read before
  // its first write is X in simulation.

  // Macro geometry
  localparam int unsigned MACRO_ROWS = 32;
  localparam int unsigned MACRO_BITS = 46;
  localparam int unsigned MACRO_ADDR_WIDTH = 5;
  localparam int unsigned TILES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned PADDED_WIDTH = TILES * MACRO_BITS;

  // Register-file macros side by side
  if (USE_MACRO) begin : g_macro
    if (DEPTH > MACRO_ROWS) begin : g_depth_check
      $fatal(1, "hfs_rf_1r1w: DEPTH %0d exceeds the %0d macro rows", DEPTH, MACRO_ROWS);
    end

    logic [    PADDED_WIDTH-1:0] wdata_padded;
    logic [    PADDED_WIDTH-1:0] rdata_padded;
    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;

    assign wdata_padded = PADDED_WIDTH'(wdata);
    assign macro_waddr  = MACRO_ADDR_WIDTH'(waddr);
    assign macro_raddr  = MACRO_ADDR_WIDTH'(raddr);

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (re),
          .wen_in   (we),
          .raddr_in (macro_raddr),
          .waddr_in (macro_waddr),
          .wdata_in (wdata_padded[tile*MACRO_BITS+:MACRO_BITS]),
          .wmask_in ('1),
          .rdata_out(rdata_padded[tile*MACRO_BITS+:MACRO_BITS])
      );
    end

    assign rdata = rdata_padded[WIDTH-1:0];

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
