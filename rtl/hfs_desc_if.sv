// ----------------------------------------------------------------------------
// hfs_desc_if.sv : descriptor queue push and parallel read
// ----------------------------------------------------------------------------

interface hfs_desc_if;
  import hfs_pkg::*;

  logic                                 push;
  desc_t                                push_data;
  logic                                 clear;
  logic  [               DESC_IDX_W-1:0] count;
  desc_t [QUEUE_DEPTH-1:0]               entries;

  modport queue(
      input push,
      input push_data,
      input clear,
      output count,
      output entries
  );

  modport regs(
      output push,
      output push_data,
      output clear,
      input count,
      input entries
  );

  modport sched(input count, input entries);

endinterface
