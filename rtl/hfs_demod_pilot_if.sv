// ----------------------------------------------------------------------------
// hfs_demod_pilot_if.sv : received pilots from the intake
// ----------------------------------------------------------------------------

interface hfs_demod_pilot_if;
  import hfs_demod_pkg::*;

  logic                 valid;
  logic                 ready;
  re_t                  re;
  logic [     RB_W-1:0] rb;
  logic [ SYMBOL_W-1:0] symbol;
  logic [ANTENNA_W-1:0] antenna;
  logic [          1:0] pilot;

  modport intake(output valid, input ready, output re, output rb, output symbol, output antenna,
                 output pilot);

  modport estimator(input valid, output ready, input re, input rb, input symbol, input antenna,
                    input pilot);

endinterface
