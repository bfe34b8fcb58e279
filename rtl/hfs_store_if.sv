// ----------------------------------------------------------------------------
// hfs_store_if.sv : CORESET store port of the bank array
// ----------------------------------------------------------------------------

interface hfs_store_if;
  import hfs_pkg::*;

  // Owner of the macro write ports: the decode core while a job holds the
  // buffer, the store otherwise
  logic                                               locked;

  // Write: one row of sixteen soft bits
  logic                                               we;
  logic [STORE_ROW_W-1:0]                             waddr;
  logic [   ROW_LLRS-1:0][LLR_IN_W-1:0]               wdata;

  // Read: rows raddr and raddr+1, data in the cycle after a grant
  logic                                               re;
  logic [STORE_ROW_W-1:0]                             raddr;
  logic                                               grant;
  logic [            1:0][ROW_LLRS-1:0][LLR_IN_W-1:0] rdata;

  modport buffer(
      output locked,
      output we,
      output waddr,
      output wdata,
      output re,
      output raddr,
      input grant,
      input rdata
  );

  modport array(
      input locked,
      input we,
      input waddr,
      input wdata,
      input re,
      input raddr,
      output grant,
      output rdata
  );

endinterface
