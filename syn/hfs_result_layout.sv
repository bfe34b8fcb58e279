// ----------------------------------------------------------------------------
// hfs_result_layout.sv : result builder and output FIFO with flat ports
// ----------------------------------------------------------------------------

module hfs_result_layout
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // RNTI enables from the registers
    input logic [RNTI_ENTRIES-1:0] rnti_enable,

    // Record order from the scheduler
    input  logic     record_cmd_valid,
    output logic     record_cmd_ready,
    input  rec_cmd_t record_cmd,
    output logic     record_cmd_drained,

    // Decoded lanes from the decode core
    input  logic                                    outcome_valid,
    output logic                                    outcome_ready,
    input  logic [DESC_IDX_W-1:0]                   outcome_tag,
    input  logic                                    outcome_pbch,
    input  logic                                    outcome_stopped,
    input  logic [     L_MAX-1:0]                   outcome_live,
    input  logic [     L_MAX-1:0][RNTI_ENTRIES-1:0] outcome_mask,
    input  logic [     L_MAX-1:0][    METRIC_W-1:0] outcome_metric,
    input  logic [     L_MAX-1:0][       A_MAX-1:0] outcome_bits,

    // Result records
    output logic [OUT_BEAT_W-1:0] m_axis_tdata,
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic                  m_axis_tlast
);

  hfs_cfg_if cfg ();
  hfs_record_cmd_if record_cmd_bus ();
  hfs_outcome_if #(.L_MAX(L_MAX)) outcome ();
  hfs_result_if result ();

  // ==========================================================================
  // Port binding
  // ==========================================================================

  assign cfg.rnti_enable      = rnti_enable;

  assign record_cmd_bus.valid = record_cmd_valid;
  assign record_cmd_ready     = record_cmd_bus.ready;
  assign record_cmd_bus.cmd   = record_cmd;
  assign record_cmd_drained   = record_cmd_bus.drained;

  assign outcome.valid        = outcome_valid;
  assign outcome_ready        = outcome.ready;
  assign outcome.tag          = outcome_tag;
  assign outcome.pbch         = outcome_pbch;
  assign outcome.stopped      = outcome_stopped;
  assign outcome.live         = outcome_live;
  assign outcome.mask         = outcome_mask;
  assign outcome.metric       = outcome_metric;
  assign outcome.bits         = outcome_bits;

  // ==========================================================================
  // Units
  // ==========================================================================

  hfs_result_builder #(
      .L_MAX(L_MAX)
  ) u_result_builder (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.builder),
      .record_cmd(record_cmd_bus.dst),
      .outcome   (outcome.dst),
      .result    (result.src)
  );

  hfs_result_fifo u_result_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .result       (result.dst),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

endmodule
