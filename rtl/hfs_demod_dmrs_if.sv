// ----------------------------------------------------------------------------
// hfs_demod_dmrs_if.sv : pilot signs of one RB and symbol
// ----------------------------------------------------------------------------

interface hfs_demod_dmrs_if;
  import hfs_demod_pkg::*;

  // Bits 2k'+1:2k' are c(2m+1), c(2m) of pilot k', in input order
  logic                valid;
  logic                ready;
  logic [         5:0] bits;
  logic [    RB_W-1:0] rb;
  logic [SYMBOL_W-1:0] symbol;

  modport dmrs(output valid, input ready, output bits, output rb, output symbol);

  modport estimator(input valid, output ready, input bits, input rb, input symbol);

endinterface
