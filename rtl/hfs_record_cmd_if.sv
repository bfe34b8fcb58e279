// ----------------------------------------------------------------------------
// hfs_record_cmd_if.sv : record order from scheduler to builder
// ----------------------------------------------------------------------------

interface hfs_record_cmd_if;
  import hfs_pkg::*;

  logic     valid;
  logic     ready;
  rec_cmd_t cmd;

  // No command, outcome or beat left in the builder and the output FIFO
  logic     drained;

  modport src(output valid, output cmd, input ready, input drained);

  modport dst(input valid, input cmd, output ready, output drained);

endinterface
