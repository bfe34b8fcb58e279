// ----------------------------------------------------------------------------
// hfs_demod_cfg_if.sv : shadow configuration and load commands
// ----------------------------------------------------------------------------

interface hfs_demod_cfg_if;
  import hfs_demod_pkg::*;

  // Shadow, valid from the cycle of start until the next start
  demod_cfg_t  cfg;
  demod_size_t size;

  // Single-cycle commands
  logic        start;
  logic        abort;
  logic        cancel;

  modport regs(output cfg, output size, output start, output abort, output cancel);

  modport unit(input cfg, input size, input start, input abort, input cancel);

endinterface
