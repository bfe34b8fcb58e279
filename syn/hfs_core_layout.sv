// ----------------------------------------------------------------------------
// hfs_core_layout.sv : SCL decode core with flat ports
// ----------------------------------------------------------------------------

module hfs_core_layout
  import hfs_pkg::*;
#(
    parameter int L_MAX = 2
) (
    input logic clk,
    input logic rst_n,

    // RNTI values from the registers
    input logic [RNTI_ENTRIES-1:0][RNTI_W-1:0] rnti_value,

    // Code constructor
    input  logic                      code_valid,
    output logic                      code_done,
    input  hyp_t                      code_hyp,
    input  logic       [N_LOG2_W-1:0] code_n_log2,
    input  logic       [   CRC_W-1:0] code_crc_init,
    output logic       [ STAGE_W-1:0] code_node_stage_a,
    output logic       [  NODE_W-1:0] code_node_index_a,
    input  node_type_e                code_node_type_a,
    output logic       [ STAGE_W-1:0] code_node_stage_b,
    output logic       [  NODE_W-1:0] code_node_index_b,
    input  node_type_e                code_node_type_b,
    output logic       [     K_W-1:0] code_info_index,
    input  logic       [    PI_W-1:0] code_pi,

    // Channel buffer
    input  logic                             chan_full,
    output logic                             chan_re,
    output logic [CHAN_ROW_W-1:0]            chan_raddr_a,
    output logic [CHAN_ROW_W-1:0]            chan_raddr_b,
    input  logic [  ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_a,
    input  logic [  ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_b,
    output logic                             chan_release,

    // LLR banks
    output logic                                                        bank_re,
    output logic [LLR_ROW_W-1:0]                                        bank_raddr,
    input  logic [    L_MAX-1:0][         1:0][ROW_LLRS-1:0][LLR_W-1:0] bank_rdata,
    output logic [    L_MAX-1:0][         1:0]                          bank_we,
    output logic [LLR_ROW_W-1:0]                                        bank_waddr,
    output logic [    L_MAX-1:0][ROW_LLRS-1:0][   LLR_W-1:0]            bank_wdata,

    // Decoded lanes to the result builder
    output logic                                    outcome_valid,
    input  logic                                    outcome_ready,
    output logic [DESC_IDX_W-1:0]                   outcome_tag,
    output logic                                    outcome_pbch,
    output logic                                    outcome_stopped,
    output logic [     L_MAX-1:0]                   outcome_live,
    output logic [     L_MAX-1:0][RNTI_ENTRIES-1:0] outcome_mask,
    output logic [     L_MAX-1:0][    METRIC_W-1:0] outcome_metric,
    output logic [     L_MAX-1:0][       A_MAX-1:0] outcome_bits
);

  hfs_cfg_if cfg ();
  hfs_code_if code ();
  hfs_chan_if chan ();
  hfs_bank_if #(.L_MAX(L_MAX)) bank ();
  hfs_outcome_if #(.L_MAX(L_MAX)) outcome ();

  // ==========================================================================
  // Port binding
  // ==========================================================================

  assign cfg.rnti_value    = rnti_value;

  assign code.valid        = code_valid;
  assign code_done         = code.done;
  assign code.hyp          = code_hyp;
  assign code.n_log2       = code_n_log2;
  assign code.crc_init     = code_crc_init;
  assign code_node_stage_a = code.node_stage_a;
  assign code_node_index_a = code.node_index_a;
  assign code.node_type_a  = code_node_type_a;
  assign code_node_stage_b = code.node_stage_b;
  assign code_node_index_b = code.node_index_b;
  assign code.node_type_b  = code_node_type_b;
  assign code_info_index   = code.info_index;
  assign code.pi           = code_pi;

  assign chan.full         = chan_full;
  assign chan_re           = chan.re;
  assign chan_raddr_a      = chan.raddr_a;
  assign chan_raddr_b      = chan.raddr_b;
  assign chan.rdata_a      = chan_rdata_a;
  assign chan.rdata_b      = chan_rdata_b;
  assign chan_release      = chan.release_buf;

  assign bank_re           = bank.re;
  assign bank_raddr        = bank.raddr;
  assign bank.rdata        = bank_rdata;
  assign bank_we           = bank.we;
  assign bank_waddr        = bank.waddr;
  assign bank_wdata        = bank.wdata;

  assign outcome_valid     = outcome.valid;
  assign outcome.ready     = outcome_ready;
  assign outcome_tag       = outcome.tag;
  assign outcome_pbch      = outcome.pbch;
  assign outcome_stopped   = outcome.stopped;
  assign outcome_live      = outcome.live;
  assign outcome_mask      = outcome.mask;
  assign outcome_metric    = outcome.metric;
  assign outcome_bits      = outcome.bits;

  // ==========================================================================
  // Decode core
  // ==========================================================================

  hfs_scl_core #(
      .L_MAX(L_MAX)
  ) u_scl_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.core),
      .code   (code.dst),
      .chan   (chan.reader),
      .bank   (bank.core),
      .outcome(outcome.src)
  );

endmodule
