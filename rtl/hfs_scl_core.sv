// ----------------------------------------------------------------------------
// hfs_scl_core.sv : SCL decode core, tree walk and path state
// ----------------------------------------------------------------------------

module hfs_scl_core
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic              clk,
    input logic              rst_n,
          hfs_cfg_if.core    cfg,
          hfs_code_if.dst    code,
          hfs_chan_if.reader chan,
          hfs_bank_if.core   bank,
          hfs_outcome_if.src outcome
);

  // ==========================================================================
  // Tree-side connections
  // ==========================================================================

  localparam int ROW_INDEX_W = $clog2(N_MAX / (2 * ROW_LLRS));
  localparam int PENDING_W = 2;

  hfs_decide_if #(.L_MAX(L_MAX)) decide ();

  logic [   N_LOG2_W-1:0]               n_log2;
  logic                                 start;
  logic [      L_MAX-1:0]               live;
  logic                                 remap_valid;
  logic                                 remap_flip;
  logic [      L_MAX-1:0][  LANE_W-1:0] remap_parent;
  logic [      L_MAX-1:0]               remap_decided;

  logic                                 issue_valid;
  logic                                 issue_g;
  logic [    STAGE_W-1:0]               issue_stage;
  logic [ROW_INDEX_W-1:0]               issue_row;
  logic                                 issue_first;
  logic                                 issue_last;
  logic                                 target_rate0;
  logic                                 target_leaf;
  logic                                 target_rate1;
  logic                                 macro_read;
  logic [  PENDING_W-1:0]               pending;

  logic                                 rate0_push;
  logic [      L_MAX-1:0][METRIC_W-1:0] rate0_penalty;
  logic                                 info_push;
  logic [      L_MAX-1:0][   LLR_W-1:0] info_llr;
  logic                                 fork_take;
  logic                                 fork_ready;
  logic [      L_MAX-1:0][   LLR_W-1:0] fork_llr;
  logic [      L_MAX-1:0][PE_COUNT-1:0] rate1_beta;
  logic [      L_MAX-1:0][PE_COUNT-1:0] rate1_bits;

  logic [      L_MAX-1:0][PE_COUNT-1:0] g_beta;

  logic                                 combine_valid;
  logic [    STAGE_W-1:0]               combine_stage;
  logic [    STAGE_W-1:0]               combine_top;
  logic [      L_MAX-1:0][PE_COUNT-1:0] combine_beta;

  logic                                 chan_release;
  logic                                 chan_re;
  logic [ CHAN_ROW_W-1:0]               chan_raddr_a;
  logic [ CHAN_ROW_W-1:0]               chan_raddr_b;

  assign chan.re          = chan_re;
  assign chan.raddr_a     = chan_raddr_a;
  assign chan.raddr_b     = chan_raddr_b;
  assign chan.release_buf = chan_release;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  hfs_sc_sequencer #(
      .L_MAX(L_MAX)
  ) u_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .code         (code),
      .decide       (decide.tree),
      .chan_full    (chan.full),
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

  // ==========================================================================
  // Datapath
  // ==========================================================================

  hfs_sc_datapath #(
      .L_MAX(L_MAX)
  ) u_datapath (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .chan_re      (chan_re),
      .chan_raddr_a (chan_raddr_a),
      .chan_raddr_b (chan_raddr_b),
      .chan_rdata_a (chan.rdata_a),
      .chan_rdata_b (chan.rdata_b),
      .bank         (bank),
      .g_beta       (g_beta),
      .pending      (pending),
      .rate0_push   (rate0_push),
      .rate0_penalty(rate0_penalty),
      .info_push    (info_push),
      .info_llr     (info_llr),
      .fork_take    (fork_take),
      .fork_ready   (fork_ready),
      .fork_llr     (fork_llr),
      .rate1_beta   (rate1_beta),
      .rate1_bits   (rate1_bits)
  );

  // ==========================================================================
  // Partial sums
  // ==========================================================================

  hfs_psum_network #(
      .L_MAX(L_MAX)
  ) u_psum_network (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .live         (live),
      .remap_valid  (remap_valid),
      .remap_parent (remap_parent),
      .issue_valid  (issue_valid),
      .issue_stage  (issue_stage),
      .issue_row    (issue_row),
      .g_beta       (g_beta),
      .combine_valid(combine_valid),
      .combine_stage(combine_stage),
      .combine_top  (combine_top),
      .combine_beta (combine_beta)
  );

  // ==========================================================================
  // Path state
  // ==========================================================================

  hfs_path_unit #(
      .L_MAX(L_MAX)
  ) u_path_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .decide (decide.path),
      .outcome(outcome)
  );

endmodule
