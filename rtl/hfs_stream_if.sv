// ----------------------------------------------------------------------------
// hfs_stream_if.sv : CORESET load state between buffer and control
// ----------------------------------------------------------------------------

interface hfs_stream_if;
  import hfs_pkg::*;

  // Buffer state
  logic                   loaded;
  logic                   receiving;
  logic [CCE_COUNT_W-1:0] cce_count;
  logic                   stream_error;

  // Control
  logic                   discard;
  logic                   take;
  logic                   hold;

  modport buffer(
      output loaded,
      output receiving,
      output cce_count,
      output stream_error,
      input discard,
      input take,
      input hold
  );

  modport regs(
      input loaded,
      input receiving,
      input cce_count,
      input stream_error,
      output discard
  );

  modport sched(
      input loaded,
      input cce_count,
      output take,
      output hold
  );

endinterface
