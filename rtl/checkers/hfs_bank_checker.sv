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
    input logic                                                        core_re,
    input logic [LLR_ROW_W-1:0]                                        core_raddr,
    input logic [    L_MAX-1:0][         1:0][ROW_LLRS-1:0][LLR_W-1:0] core_rdata,
    input logic [    L_MAX-1:0][         1:0]                          core_we,
    input logic [LLR_ROW_W-1:0]                                        core_waddr,
    input logic [    L_MAX-1:0][ROW_LLRS-1:0][   LLR_W-1:0]            core_wdata,

    // Store port
    input logic                                               locked,
    input logic                                               store_we,
    input logic [STORE_ROW_W-1:0]                             store_waddr,
    input logic [   ROW_LLRS-1:0][LLR_IN_W-1:0]               store_wdata,
    input logic                                               store_re,
    input logic [STORE_ROW_W-1:0]                             store_raddr,
    input logic                                               store_grant,
    input logic [            1:0][ROW_LLRS-1:0][LLR_IN_W-1:0] store_rdata,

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

    // Every macro access has a client, so no read or write is spent idle
    a_macro_read_client :
    assert property (@(posedge clk) disable iff (!rst_n)
        macro_re[trio] |-> (core_re && (trio < 2 * L_MAX))
                        || (store_grant && ((TRIO_W'(trio) == store_raddr[TRIO_W-1:0])
                                         || (TRIO_W'(trio) == TRIO_W'(store_raddr + 1'b1)))));

    if (trio < 2 * L_MAX) begin : g_llr_trio
      a_macro_write_client :
      assert property (@(posedge clk) disable iff (!rst_n)
          macro_we[trio] |-> (locked ? core_we[trio/2][trio%2]
                                     : store_we && (TRIO_W'(trio) == store_waddr[TRIO_W-1:0])));
    end else begin : g_store_trio
      a_macro_write_client :
      assert property (@(posedge clk) disable iff (!rst_n)
          macro_we[trio] |-> !locked && store_we && (TRIO_W'(trio) == store_waddr[TRIO_W-1:0]));
    end
  end

  // ==========================================================================
  // Row contents
  // ==========================================================================
  // Shadow rows check every read against the last write that landed. A reset
  // forgets them, because the macros keep their contents through it.

  typedef logic [ROW_LLRS-1:0][LLR_IN_W-1:0] store_row_t;
  typedef logic [ROW_LLRS-1:0][LLR_W-1:0] llr_row_t;

  store_row_t                                     store_shadow[STORE_ROWS];
  logic       [STORE_ROWS-1:0]                    store_known;
  llr_row_t                                       llr_shadow  [     L_MAX] [2][LLR_ROWS];
  logic       [     L_MAX-1:0][1:0][LLR_ROWS-1:0] llr_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_known <= '0;
      llr_known   <= '0;
    end else begin
      if (store_we && !locked && (32'(store_waddr) < STORE_ROWS)) begin
        store_known[store_waddr] <= 1'b1;
      end
      for (int lane = 0; lane < L_MAX; lane++) begin
        for (int half = 0; half < 2; half++) begin
          if (core_we[lane][half] && locked && (32'(core_waddr) < LLR_ROWS)) begin
            llr_known[lane][half][core_waddr] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_we && !locked && (32'(store_waddr) < STORE_ROWS)) begin
      store_shadow[store_waddr] <= store_wdata;
    end
    for (int lane = 0; lane < L_MAX; lane++) begin
      for (int half = 0; half < 2; half++) begin
        if (core_we[lane][half] && locked && (32'(core_waddr) < LLR_ROWS)) begin
          llr_shadow[lane][half][core_waddr] <= core_wdata[lane];
        end
      end
    end
  end

  // Expected data, taken in the read cycle so a write to the same row is
  // not seen
  logic                        store_read_q;
  logic       [      1:0]      store_expect_known_q;
  store_row_t [      1:0]      store_expect_q;
  logic                        core_read_q;
  logic       [L_MAX-1:0][1:0] llr_expect_known_q;
  llr_row_t   [L_MAX-1:0][1:0] llr_expect_q;
  logic                        store_match;
  logic                        core_match;

  always_ff @(posedge clk) begin
    store_read_q <= rst_n && store_grant;
    core_read_q  <= rst_n && core_re;
    for (int row = 0; row < 2; row++) begin
      store_expect_known_q[row] <= 1'b0;
      if (32'(store_raddr) + row < STORE_ROWS) begin
        store_expect_known_q[row] <= store_known[32'(store_raddr)+row];
        store_expect_q[row]       <= store_shadow[32'(store_raddr)+row];
      end
    end
    for (int lane = 0; lane < L_MAX; lane++) begin
      for (int half = 0; half < 2; half++) begin
        llr_expect_known_q[lane][half] <= 1'b0;
        if (32'(core_raddr) < LLR_ROWS) begin
          llr_expect_known_q[lane][half] <= llr_known[lane][half][core_raddr];
          llr_expect_q[lane][half]       <= llr_shadow[lane][half][core_raddr];
        end
      end
    end
  end

  always_comb begin
    store_match = 1'b1;
    for (int row = 0; row < 2; row++) begin
      if (store_expect_known_q[row] && (store_rdata[row] != store_expect_q[row])) begin
        store_match = 1'b0;
      end
    end
    core_match = 1'b1;
    for (int lane = 0; lane < L_MAX; lane++) begin
      for (int half = 0; half < 2; half++) begin
        if (llr_expect_known_q[lane][half] && (core_rdata[lane][half] != llr_expect_q[lane][half]))
        begin
          core_match = 1'b0;
        end
      end
    end
  end

  a_store_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) store_read_q |-> store_match);

  a_core_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) core_read_q |-> core_match);

endmodule

bind hfs_bank_array hfs_bank_checker #(
    .L_MAX(L_MAX)
) u_bank_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .core_re    (bank.re),
    .core_raddr (bank.raddr),
    .core_rdata (bank.rdata),
    .core_we    (bank.we),
    .core_waddr (bank.waddr),
    .core_wdata (bank.wdata),
    .locked     (store.locked),
    .store_we   (store.we),
    .store_waddr(store.waddr),
    .store_wdata(store.wdata),
    .store_re   (store.re),
    .store_raddr(store.raddr),
    .store_grant(store.grant),
    .store_rdata(store.rdata),
    .macro_re   (macro_re),
    .macro_raddr(macro_raddr),
    .macro_we   (macro_we),
    .macro_waddr(macro_waddr)
);
