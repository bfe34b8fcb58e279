// ----------------------------------------------------------------------------
// hfs_cfg_if.sv : job configuration, RNTI table and job events
// ----------------------------------------------------------------------------

interface hfs_cfg_if;
  import hfs_pkg::*;

  // Registers to the job
  logic                                 start;
  logic                                 busy;
  job_mode_e                            mode;
  logic      [        LIST_SIZE_W-1:0]  list_size;
  logic      [           BUDGET_W-1:0]  budget;
  logic      [RNTI_ENTRIES-1:0][RNTI_W-1:0] rnti_value;
  logic      [       RNTI_ENTRIES-1:0]  rnti_enable;

  // Job events to the registers
  logic                                 job_done;
  logic                                 inc_decoded;
  logic                                 inc_duplicate;
  logic                                 inc_skipped;
  logic                                 inc_invalid;

  modport regs(
      output start,
      output busy,
      output mode,
      output list_size,
      output budget,
      output rnti_value,
      output rnti_enable,
      input job_done,
      input inc_decoded,
      input inc_duplicate,
      input inc_skipped,
      input inc_invalid
  );

  modport sched(
      input start,
      input busy,
      input mode,
      input list_size,
      input budget,
      input rnti_enable,
      output job_done,
      output inc_decoded,
      output inc_duplicate,
      output inc_skipped,
      output inc_invalid
  );

  modport core(input rnti_value);

  modport builder(input rnti_enable);

endinterface
