// ----------------------------------------------------------------------------
// hfs_bank_checker.sv : bank array arbitration and row checks
// ----------------------------------------------------------------------------

module hfs_bank_checker
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // Decode core port
    input logic                              core_re,
    input logic [LLR_ROW_W-1:0]              core_raddr,
    input logic [    L_MAX-1:0][1:0]         core_we,
    input logic [LLR_ROW_W-1:0]              core_waddr,

    // Store port
    input logic                              locked,
    input logic                              store_we,
    input logic [STORE_ROW_W-1:0]            store_waddr,
    input logic                              store_re,
    input logic [STORE_ROW_W-1:0]            store_raddr,
    input logic                              store_grant,

    // Macro pins
    input logic [TRIOS-1:0]                  macro_re,
    input logic [TRIOS-1:0][MACRO_ROW_W-1:0] macro_raddr,
    input logic [TRIOS-1:0]                  macro_we,
    input logic [TRIOS-1:0][MACRO_ROW_W-1:0] macro_waddr
);

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  a_grant_without_core_read :
  assert property (@(posedge clk) disable iff (!rst_n) store_grant |-> store_re && !core_re);

  a_grant_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) store_re && !core_re |-> store_grant);

  a_core_writes_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (|core_we) |-> locked);

  a_store_writes_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) store_we |-> !locked);

  // ==========================================================================
  // Row ranges
  // ==========================================================================

  a_core_read_rows :
  assert property (@(posedge clk) disable iff (!rst_n) core_re |-> core_raddr < LLR_ROW_W'(LLR_ROWS));

  a_core_write_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|core_we) |-> core_waddr < LLR_ROW_W'(LLR_ROWS));

  a_store_write_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_we |-> store_waddr < STORE_ROW_W'(STORE_ROWS));

  a_store_read_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_grant |-> store_raddr < STORE_ROW_W'(STORE_ROWS));

  // LLR rows stay below the store and store rows above the LLRs, at the pins
  for (genvar trio = 0; trio < TRIOS; trio++) begin : g_trio
    a_macro_write_rows :
    assert property (@(posedge clk) disable iff (!rst_n)
        macro_we[trio] |-> (locked ? macro_waddr[trio] < MACRO_ROW_W'(STORE_BASE_ROW)
                                   : macro_waddr[trio] >= MACRO_ROW_W'(STORE_BASE_ROW)));

    a_macro_read_rows :
    assert property (@(posedge clk) disable iff (!rst_n)
        macro_re[trio] |-> (core_re ? macro_raddr[trio] < MACRO_ROW_W'(STORE_BASE_ROW)
                                    : macro_raddr[trio] >= MACRO_ROW_W'(STORE_BASE_ROW)));
  end

endmodule

bind hfs_bank_array hfs_bank_checker #(
    .L_MAX(L_MAX)
) u_bank_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .core_re    (bank.re),
    .core_raddr (bank.raddr),
    .core_we    (bank.we),
    .core_waddr (bank.waddr),
    .locked     (store.locked),
    .store_we   (store.we),
    .store_waddr(store.waddr),
    .store_re   (store.re),
    .store_raddr(store.raddr),
    .store_grant(store.grant),
    .macro_re   (macro_re),
    .macro_raddr(macro_raddr),
    .macro_we   (macro_we),
    .macro_waddr(macro_waddr)
);
