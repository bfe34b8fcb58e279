// ----------------------------------------------------------------------------
// hfs_outcome_if.sv : decoded lanes from core to result builder
// ----------------------------------------------------------------------------

interface hfs_outcome_if #(
    parameter int L_MAX = 8
);
  import hfs_pkg::*;

  logic                                    valid;
  logic                                    ready;
  logic [DESC_IDX_W-1:0]                   tag;
  logic                                    pbch;
  logic                                    stopped;
  logic [L_MAX-1:0]                        live;
  logic [L_MAX-1:0][RNTI_ENTRIES-1:0]      mask;
  logic [L_MAX-1:0][METRIC_W-1:0]          metric;
  logic [L_MAX-1:0][A_MAX-1:0]             bits;

  modport src(
      output valid,
      input ready,
      output tag,
      output pbch,
      output stopped,
      output live,
      output mask,
      output metric,
      output bits
  );

  modport dst(
      input valid,
      output ready,
      input tag,
      input pbch,
      input stopped,
      input live,
      input mask,
      input metric,
      input bits
  );

endinterface
