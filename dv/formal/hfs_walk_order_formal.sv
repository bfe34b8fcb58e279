// ----------------------------------------------------------------------------
// hfs_walk_order_formal.sv : tree walk reaches a parity leaf
// ----------------------------------------------------------------------------

module hfs_walk_order_formal
  import hfs_pkg::*;
#(
    parameter  int L_MAX       = 2,
    parameter  int CODE_LOG2   = 5,
    localparam int ROW_INDEX_W = $clog2(N_MAX / (2 * ROW_LLRS))
) (
    input logic clk,
    input logic rst_n,

    // Code tables offered by the constructor
    input logic                   offer,
    input hyp_t                   hyp_in,
    input logic       [CRC_W-1:0] crc_init_in,
    input logic       [POS_W-1:0] parity_in,
    input node_type_e             node_type_a,
    input node_type_e             node_type_b,
    input logic       [ PI_W-1:0] pi_in,

    // Datapath, path unit and channel buffer
    input logic                           chan_full,
    input logic [      1:0]               pending,
    input logic                           rate0_push,
    input logic [L_MAX-1:0][METRIC_W-1:0] rate0_penalty,
    input logic                           info_push,
    input logic [L_MAX-1:0][   LLR_W-1:0] info_llr,
    input logic                           fork_ready,
    input logic [L_MAX-1:0][   LLR_W-1:0] fork_llr,
    input logic [L_MAX-1:0][PE_COUNT-1:0] rate1_beta,
    input logic [L_MAX-1:0][PE_COUNT-1:0] rate1_bits,
    input logic                           decide_ready,
    input logic                           resp_valid,
    input logic [L_MAX-1:0]               resp_live,
    input logic [L_MAX-1:0][  LANE_W-1:0] resp_parent,
    input logic [L_MAX-1:0]               resp_decided,
    input logic                           resp_stop
);

  // ==========================================================================
  // Code tables
  // ==========================================================================
  // A set is latched when offered and held until the walk releases it. One
  // parity leaf is chosen at will, and every node above it looks up as mixed,
  // as the code checker asserts. Every other lookup is free.

  logic             valid_q;
  hyp_t             hyp_q;
  logic [CRC_W-1:0] crc_init_q;
  logic [POS_W-1:0] parity_q;

  hfs_code_if code ();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (code.done) begin
      valid_q <= 1'b0;
    end else if (offer) begin
      valid_q <= 1'b1;
    end
    if (!valid_q) begin
      hyp_q      <= hyp_in;
      crc_init_q <= crc_init_in;
      parity_q   <= parity_in;
    end
  end

  always_comb begin
    code.valid       = valid_q;
    code.hyp         = hyp_q;
    code.n_log2      = N_LOG2_W'(CODE_LOG2);
    code.crc_init    = crc_init_q;
    code.node_type_a = node_type_a;
    code.node_type_b = node_type_b;
    code.pi          = pi_in;
  end

  // ==========================================================================
  // Path unit answers
  // ==========================================================================
  // Every input of the walk from the datapath and the path unit is free, so
  // answers may come at any time.

  hfs_decide_if #(.L_MAX(L_MAX)) decide ();

  always_comb begin
    decide.ready      = decide_ready;
    decide.resp_valid = resp_valid;
    decide.live       = resp_live;
    decide.parent     = resp_parent;
    decide.decided    = resp_decided;
    decide.stop       = resp_stop;
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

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
  logic                                 fork_take;
  logic                                 combine_valid;
  logic [    STAGE_W-1:0]               combine_stage;
  logic [    STAGE_W-1:0]               combine_top;
  logic [      L_MAX-1:0][PE_COUNT-1:0] combine_beta;
  logic                                 chan_release;

  hfs_sc_sequencer #(
      .L_MAX(L_MAX)
  ) u_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .code         (code.dst),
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

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  // The initial value marks the first step of every trace, which is held in
  // reset. Nothing else in the harness or the walk relies on initial values.

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Parity leaf
  // ==========================================================================

  always_comb begin
    if (rst_n && offer && !valid_q) begin
      assume (10'(parity_in) < (10'(1) << CODE_LOG2));
    end
    if (valid_q && (code.node_stage_a < STAGE_W'(CODE_LOG2))
        && ((parity_q >> code.node_stage_a) == POS_W'(code.node_index_a))) begin
      assume (node_type_a == NODE_MIXED);
    end
    if (valid_q && (code.node_stage_b < STAGE_W'(CODE_LOG2))
        && ((parity_q >> code.node_stage_b) == POS_W'(code.node_index_b))) begin
      assume (node_type_b == NODE_MIXED);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A decode ends only after the answer to a leaf has reached the walk, since
  // the walk cannot pass the parity leaf without stopping there.

  localparam logic [3:0] WALK_LEAF = 4'd5;
  localparam logic [3:0] WALK_END = 4'd12;

  logic answered_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      answered_q <= 1'b0;
    end else if ((u_sequencer.state == WALK_LEAF) && resp_valid) begin
      answered_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      if (u_sequencer.state == WALK_END) begin
        assert (answered_q);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover ((u_sequencer.state == WALK_END) && answered_q);
    end
  end

endmodule
