// ----------------------------------------------------------------------------
// hfs_cce_rd_if.sv : CCE buffer read port, sixteen LLRs a cycle
// ----------------------------------------------------------------------------

interface hfs_cce_rd_if;
  import hfs_pkg::*;

  // A request holds until granted. Data appears in the cycle after the grant,
  // starting at LLR 4*quad, and lasts that one cycle.
  logic                                re;
  logic [CCE_QUAD_W-1:0]               quad;
  logic                                grant;
  logic [  ROW_LLRS-1:0][LLR_IN_W-1:0] data;

  modport reader(output re, output quad, input grant, input data);

  modport buffer(input re, input quad, output grant, output data);

endinterface
