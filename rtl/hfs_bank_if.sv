// ----------------------------------------------------------------------------
// hfs_bank_if.sv : decode core port of the bank array
// ----------------------------------------------------------------------------

interface hfs_bank_if #(
    parameter int L_MAX = 8
);
  import hfs_pkg::*;

  // Read: every lane's a-half and b-half at one row, data in the next cycle
  logic                                                     re;
  logic [LLR_ROW_W-1:0]                                     raddr;
  logic [    L_MAX-1:0][        1:0][ROW_LLRS-1:0][LLR_W-1:0] rdata;

  // Write: one row per lane, to its a-half (index 0) or b-half (index 1)
  logic [    L_MAX-1:0][        1:0]                        we;
  logic [LLR_ROW_W-1:0]                                     waddr;
  logic [    L_MAX-1:0][ROW_LLRS-1:0][   LLR_W-1:0]         wdata;

  modport core(
      output re,
      output raddr,
      input rdata,
      output we,
      output waddr,
      output wdata
  );

  modport array(
      input re,
      input raddr,
      output rdata,
      input we,
      input waddr,
      input wdata
  );

endinterface
