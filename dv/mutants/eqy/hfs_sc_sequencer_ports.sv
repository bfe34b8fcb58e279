// ----------------------------------------------------------------------------
// hfs_sc_sequencer_ports.sv : tree walk sequencer with flat ports for eqy
// ----------------------------------------------------------------------------

module hfs_sc_sequencer_ports
  import hfs_pkg::*;
#(
    parameter  int L_MAX       = 8,
    localparam int ROW_INDEX_W = $clog2(N_MAX / (2 * ROW_LLRS)),
    localparam int PENDING_W   = 2
) (
    input logic clk,
    input logic rst_n,

    // Code tables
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

    // Decision requests and selection results
    output logic                                 decide_valid,
    input  logic                                 decide_ready,
    output decide_op_e                           decide_op,
    output hyp_t                                 decide_hyp,
    output logic       [CRC_W-1:0]               decide_crc_init,
    output logic       [L_MAX-1:0][   LLR_W-1:0] decide_llr,
    output logic       [L_MAX-1:0][METRIC_W-1:0] decide_penalty,
    output logic       [L_MAX-1:0]               decide_bits,
    output logic       [ PI_W-1:0]               decide_pi,
    input  logic                                 decide_resp_valid,
    input  logic       [L_MAX-1:0]               decide_live,
    input  logic       [L_MAX-1:0][  LANE_W-1:0] decide_parent,
    input  logic       [L_MAX-1:0]               decide_decided,
    input  logic                                 decide_stop,

    // Channel buffer ownership
    input  logic chan_full,
    output logic chan_release,

    // Decode state
    output logic [N_LOG2_W-1:0]             n_log2,
    output logic                            start,
    output logic [   L_MAX-1:0]             live,
    output logic                            remap_valid,
    output logic                            remap_flip,
    output logic [   L_MAX-1:0][LANE_W-1:0] remap_parent,
    output logic [   L_MAX-1:0]             remap_decided,

    // Operation issue
    output logic                   issue_valid,
    output logic                   issue_g,
    output logic [    STAGE_W-1:0] issue_stage,
    output logic [ROW_INDEX_W-1:0] issue_row,
    output logic                   issue_first,
    output logic                   issue_last,
    output logic                   target_rate0,
    output logic                   target_leaf,
    output logic                   target_rate1,
    output logic                   macro_read,
    input  logic [  PENDING_W-1:0] pending,

    // Node results
    input  logic                           rate0_push,
    input  logic [L_MAX-1:0][METRIC_W-1:0] rate0_penalty,
    input  logic                           info_push,
    input  logic [L_MAX-1:0][   LLR_W-1:0] info_llr,
    output logic                           fork_take,
    input  logic                           fork_ready,
    input  logic [L_MAX-1:0][   LLR_W-1:0] fork_llr,
    input  logic [L_MAX-1:0][PE_COUNT-1:0] rate1_beta,
    input  logic [L_MAX-1:0][PE_COUNT-1:0] rate1_bits,

    // Partial-sum combine
    output logic                             combine_valid,
    output logic [STAGE_W-1:0]               combine_stage,
    output logic [STAGE_W-1:0]               combine_top,
    output logic [  L_MAX-1:0][PE_COUNT-1:0] combine_beta
);

  hfs_code_if code ();
  hfs_decide_if #(.L_MAX(L_MAX)) decide ();

  // Code interface to ports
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

  // Decide interface to ports
  assign decide_valid      = decide.valid;
  assign decide.ready      = decide_ready;
  assign decide_op         = decide.op;
  assign decide_hyp        = decide.hyp;
  assign decide_crc_init   = decide.crc_init;
  assign decide_llr        = decide.llr;
  assign decide_penalty    = decide.penalty;
  assign decide_bits       = decide.bits;
  assign decide_pi         = decide.pi;
  assign decide.resp_valid = decide_resp_valid;
  assign decide.live       = decide_live;
  assign decide.parent     = decide_parent;
  assign decide.decided    = decide_decided;
  assign decide.stop       = decide_stop;

  hfs_sc_sequencer #(
      .L_MAX(L_MAX)
  ) u_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .code         (code),
      .decide       (decide.tree),
      .chan_full    (chan_full),
      .chan_release (chan_release),
      .n_log2       (n_log2),
      .start        (start),
      .live         (live),
      .remap_valid  (remap_valid),
      .remap_flip   (remap_flip),
      .remap_parent (remap_parent),
      .remap_decided(remap_decided),
      .issue_valid  (issue_valid),
      .issue_g      (issue_g),
      .issue_stage  (issue_stage),
      .issue_row    (issue_row),
      .issue_first  (issue_first),
      .issue_last   (issue_last),
      .target_rate0 (target_rate0),
      .target_leaf  (target_leaf),
      .target_rate1 (target_rate1),
      .macro_read   (macro_read),
      .pending      (pending),
      .rate0_push   (rate0_push),
      .rate0_penalty(rate0_penalty),
      .info_push    (info_push),
      .info_llr     (info_llr),
      .fork_take    (fork_take),
      .fork_ready   (fork_ready),
      .fork_llr     (fork_llr),
      .rate1_beta   (rate1_beta),
      .rate1_bits   (rate1_bits),
      .combine_valid(combine_valid),
      .combine_stage(combine_stage),
      .combine_top  (combine_top),
      .combine_beta (combine_beta)
  );

endmodule
