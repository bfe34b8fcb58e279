// ----------------------------------------------------------------------------
// hfs_bank_array.sv : LLR banks and CORESET store in shared macros
// ----------------------------------------------------------------------------

module hfs_bank_array
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    hfs_bank_if.array  bank,
    hfs_store_if.array store
);

  localparam int LLR_TRIOS = 2 * L_MAX;
  localparam int LLR_ROW_BITS = ROW_LLRS * LLR_W;

  typedef logic [TRIO_BITS-1:0] trio_t;

  // ==========================================================================
  // Store placement
  // ==========================================================================
  // Store row r sits in trio r mod 16 at macro row 15 + r/16, so the two rows
  // of a read always fall in neighbouring trios.

  logic [  STORE_ROW_W:0] read_row_low;
  logic [  STORE_ROW_W:0] read_row_high;
  logic [     TRIO_W-1:0] read_trio_low;
  logic [     TRIO_W-1:0] read_trio_high;
  logic [MACRO_ROW_W-1:0] read_macro_low;
  logic [MACRO_ROW_W-1:0] read_macro_high;
  logic [     TRIO_W-1:0] write_trio;
  logic [MACRO_ROW_W-1:0] write_macro_row;

  assign read_row_low    = (STORE_ROW_W + 1)'(store.raddr);
  assign read_row_high   = read_row_low + 1'b1;
  assign read_trio_low   = read_row_low[TRIO_W-1:0];
  assign read_trio_high  = read_row_high[TRIO_W-1:0];
  assign read_macro_low  = MACRO_ROW_W'(STORE_BASE_ROW) + MACRO_ROW_W'(read_row_low >> TRIO_W);
  assign read_macro_high = MACRO_ROW_W'(STORE_BASE_ROW) + MACRO_ROW_W'(read_row_high >> TRIO_W);

  assign write_trio      = store.waddr[TRIO_W-1:0];
  assign write_macro_row = MACRO_ROW_W'(STORE_BASE_ROW) + MACRO_ROW_W'(store.waddr >> TRIO_W);

  // ==========================================================================
  // Read arbitration
  // ==========================================================================
  // The decode core reads every LLR trio or none, and always wins. A store
  // read takes the port in any cycle without a core read.

  assign store.grant     = store.re && !bank.re;

  // ==========================================================================
  // Macro ports
  // ==========================================================================
  // The write side follows the lock, which is a flop and changes only between
  // jobs, so the core's write path gains one mux level and no decode.

  logic  [TRIOS-1:0]                  macro_re;
  logic  [TRIOS-1:0][MACRO_ROW_W-1:0] macro_raddr;
  logic  [TRIOS-1:0]                  macro_we;
  logic  [TRIOS-1:0][MACRO_ROW_W-1:0] macro_waddr;
  trio_t [TRIOS-1:0]                  macro_wdata;
  trio_t [TRIOS-1:0]                  macro_rdata;
  trio_t                              store_wdata;

  assign store_wdata = TRIO_BITS'(store.wdata);

  always_comb begin
    for (int trio = 0; trio < TRIOS; trio++) begin
      logic store_read;
      logic store_write;

      store_read  = store.grant && ((TRIO_W'(trio) == read_trio_low)
                                 || (TRIO_W'(trio) == read_trio_high));
      store_write = store.we && (TRIO_W'(trio) == write_trio);

      macro_re[trio] = store_read;
      macro_raddr[trio] = (TRIO_W'(trio) == read_trio_low) ? read_macro_low : read_macro_high;
      macro_we[trio] = !store.locked && store_write;
      macro_waddr[trio] = write_macro_row;
      macro_wdata[trio] = store_wdata;

      if (trio < LLR_TRIOS) begin
        if (bank.re) begin
          macro_re[trio]    = 1'b1;
          macro_raddr[trio] = MACRO_ROW_W'(bank.raddr);
        end
        if (store.locked) begin
          macro_we[trio]    = bank.we[trio/2][trio%2];
          macro_waddr[trio] = MACRO_ROW_W'(bank.waddr);
          macro_wdata[trio] = TRIO_BITS'(bank.wdata[trio/2]);
        end
      end
    end
  end

  for (genvar trio = 0; trio < TRIOS; trio++) begin : g_trio
    hfs_rf_1r1w #(
        .WIDTH    (TRIO_BITS),
        .DEPTH    (MACRO_ROWS),
        .USE_MACRO(1'b1)
    ) u_trio (
        .clk  (clk),
        .we   (macro_we[trio]),
        .waddr(macro_waddr[trio]),
        .wdata(macro_wdata[trio]),
        .re   (macro_re[trio]),
        .raddr(macro_raddr[trio]),
        .rdata(macro_rdata[trio])
    );
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  for (genvar lane = 0; lane < L_MAX; lane++) begin : g_lane
    for (genvar half = 0; half < 2; half++) begin : g_half
      assign bank.rdata[lane][half] = macro_rdata[2*lane+half][LLR_ROW_BITS-1:0];
    end
  end

  // The macro output lasts one cycle, so the store rows are picked in the
  // cycle after the grant by a registered trio index.
  logic [TRIO_W-1:0] data_trio_low;
  logic [TRIO_W-1:0] data_trio_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_trio_low  <= '0;
      data_trio_high <= '0;
    end else if (store.grant) begin
      data_trio_low  <= read_trio_low;
      data_trio_high <= read_trio_high;
    end
  end

  assign store.rdata[0] = macro_rdata[data_trio_low][STORE_ROW_BITS-1:0];
  assign store.rdata[1] = macro_rdata[data_trio_high][STORE_ROW_BITS-1:0];

endmodule
