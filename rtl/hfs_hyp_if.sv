// ----------------------------------------------------------------------------
// hfs_hyp_if.sv : hypothesis issue handshake
// ----------------------------------------------------------------------------

interface hfs_hyp_if;
  import hfs_pkg::*;

  logic valid;
  logic ready;
  hyp_t hyp;

  modport src(output valid, output hyp, input ready);

  modport dst(input valid, input hyp, output ready);

endinterface
