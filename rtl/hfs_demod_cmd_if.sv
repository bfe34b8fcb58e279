// ----------------------------------------------------------------------------
// hfs_demod_cmd_if.sv : image command queue head and image state
// ----------------------------------------------------------------------------

interface hfs_demod_cmd_if;
  import hfs_demod_pkg::*;

  // Head of the queue, valid only while READY is set
  logic       valid;
  image_cmd_t command;
  logic       take;

  // Image state
  logic       busy;
  logic       done;

  modport regs(output valid, output command, input take, input busy, input done);

  modport emitter(input valid, input command, output take, output busy, output done);

endinterface
