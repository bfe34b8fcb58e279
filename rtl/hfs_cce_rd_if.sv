// ----------------------------------------------------------------------------
// hfs_cce_rd_if.sv : CCE buffer read port, sixteen LLRs a cycle
// ----------------------------------------------------------------------------

interface hfs_cce_rd_if;
  import hfs_pkg::*;

  // Read data is registered: it appears the cycle after re, starting at LLR 4*quad.
  logic                                re;
  logic [CCE_QUAD_W-1:0]               quad;
  logic [ROW_LLRS-1:0][LLR_IN_W-1:0]   data;

  modport reader(output re, output quad, input data);

  modport buffer(input re, input quad, output data);

endinterface
