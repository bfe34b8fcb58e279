// ----------------------------------------------------------------------------
// hfs_walk_order_formal.sv : tree walk reaches a parity leaf
// ----------------------------------------------------------------------------

module hfs_walk_order_formal
  import hfs_pkg::*;
#(
    parameter  int L_MAX       = 8,
    localparam int ROW_INDEX_W = $clog2(N_MAX / (2 * ROW_LLRS)),
    localparam int SPAN_W      = 2 * N_LOG2_MAX + 2
) (
    input logic clk,
    input logic rst_n,

    // Code tables offered by the constructor
    input logic                      offer,
    input hyp_t                      hyp_in,
    input logic       [N_LOG2_W-1:0] n_log2_in,
    input logic       [   CRC_W-1:0] crc_init_in,
    input logic       [   POS_W-1:0] parity_in,
    input node_type_e                node_type_a,
    input node_type_e                node_type_b,
    input logic       [    PI_W-1:0] pi_in,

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
  // A set of any code size is latched when offered and held until the walk
  // releases it, as the code checker asserts. One parity leaf is chosen at
  // will, and every node above it looks up as mixed, as the code checker also
  // asserts. Every other lookup is free.

  logic                valid_q;
  hyp_t                hyp_q;
  logic [N_LOG2_W-1:0] n_log2_q;
  logic [   CRC_W-1:0] crc_init_q;
  logic [   POS_W-1:0] parity_q;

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
      n_log2_q   <= n_log2_in;
      crc_init_q <= crc_init_in;
      parity_q   <= parity_in;
    end
  end

  always_comb begin
    code.valid       = valid_q;
    code.hyp         = hyp_q;
    code.n_log2      = n_log2_q;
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
      assume ((n_log2_in >= N_LOG2_W'(N_LOG2_MIN)) && (n_log2_in <= N_LOG2_W'(N_LOG2_MAX)));
      assume (10'(parity_in) < (10'(1) << n_log2_in));
    end
    if (valid_q && (code.node_stage_a < STAGE_W'(n_log2_q))
        && ((parity_q >> code.node_stage_a) == POS_W'(code.node_index_a))) begin
      assume (node_type_a == NODE_MIXED);
    end
    if (valid_q && (code.node_stage_b < STAGE_W'(n_log2_q))
        && ((parity_q >> code.node_stage_b) == POS_W'(code.node_index_b))) begin
      assume (node_type_b == NODE_MIXED);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A decode ends only after the answer to a leaf has reached the walk, since
  // the walk cannot pass the parity leaf without stopping there. The
  // invariants below close the induction: until a leaf is answered, the walk
  // has not passed the parity leaf, and the node held, its right child and
  // every right sibling still to come look up as mixed when they hold it.

  localparam logic [3:0] WALK_PREP = 4'd1;
  localparam logic [3:0] WALK_START = 4'd2;
  localparam logic [3:0] WALK_ISSUE = 4'd3;
  localparam logic [3:0] WALK_ARRIVE = 4'd4;
  localparam logic [3:0] WALK_LEAF = 4'd5;
  localparam logic [3:0] WALK_RATE1_SETTLE = 4'd6;
  localparam logic [3:0] WALK_BITS = 4'd9;
  localparam logic [3:0] WALK_COMPLETE = 4'd10;
  localparam logic [3:0] WALK_END = 4'd12;

  logic answered_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      answered_q <= 1'b0;
    end else if ((u_sequencer.state == WALK_LEAF) && resp_valid) begin
      answered_q <= 1'b1;
    end
  end

  // Leaf positions of the node held and of its right child
  logic [        3:0] walk_state;
  logic [STAGE_W-1:0] stage;
  logic [ NODE_W-1:0] index;
  logic [ SPAN_W-1:0] parity;
  logic [ SPAN_W-1:0] node_low;
  logic [ SPAN_W-1:0] node_high;
  logic [ SPAN_W-1:0] right_low;
  logic [ SPAN_W-1:0] right_index;

  assign walk_state  = u_sequencer.state;
  assign stage       = u_sequencer.node_stage;
  assign index       = u_sequencer.node_index;
  assign parity      = SPAN_W'(parity_q);
  assign node_low    = SPAN_W'(index) << stage;
  assign node_high   = (SPAN_W'(index) + SPAN_W'(1)) << stage;
  assign right_index = (SPAN_W'(index) << 1) | SPAN_W'(1);
  assign right_low   = right_index << (stage - STAGE_W'(1));

  function automatic logic holds_parity(logic [STAGE_W-1:0] node_stage,
                                        logic [SPAN_W-1:0] node_index);
    return (parity >> node_stage) == node_index;
  endfunction

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      if (walk_state == WALK_END) begin
        assert (answered_q);
      end

      // Table set and walk state
      if (valid_q) begin
        assert ((n_log2_q >= N_LOG2_W'(N_LOG2_MIN)) && (n_log2_q <= N_LOG2_W'(N_LOG2_MAX)));
        assert (parity < (SPAN_W'(1) << n_log2_q));
      end
      if (walk_state != '0) begin
        assert (valid_q);
      end
      if (walk_state >= WALK_START) begin
        assert (u_sequencer.n_reg == n_log2_q);
      end
      if ((walk_state == WALK_PREP) || (walk_state == WALK_START)) begin
        assert ((stage == STAGE_W'(n_log2_q)) && (index == '0));
        assert (!u_sequencer.op_g && (u_sequencer.op_row == '0));
      end
      if ((walk_state == WALK_START) && holds_parity(stage - STAGE_W'(1), SPAN_W'(1))) begin
        assert (u_sequencer.right_type[stage-STAGE_W'(1)] == NODE_MIXED);
      end
      if ((walk_state >= WALK_ISSUE) && (walk_state <= WALK_COMPLETE)) begin
        assert (stage <= STAGE_W'(u_sequencer.n_reg));
        assert (node_low < (SPAN_W'(1) << u_sequencer.n_reg));
      end
      if ((walk_state >= WALK_ARRIVE) && (walk_state <= WALK_COMPLETE)) begin
        assert (stage < STAGE_W'(u_sequencer.n_reg));
      end
      if (walk_state == WALK_ISSUE) begin
        assert (stage != '0);
      end
      if (walk_state == WALK_LEAF) begin
        assert ((stage == '0) && (u_sequencer.node_type != NODE_RATE0));
      end
      if ((walk_state >= WALK_RATE1_SETTLE) && (walk_state <= WALK_BITS)) begin
        assert ((u_sequencer.node_type == NODE_RATE1) && (stage != '0));
        assert (stage <= STAGE_W'($clog2(PE_COUNT)));
      end

      // Walk position against the parity leaf
      if (!answered_q && (walk_state >= WALK_ISSUE)) begin
        assert (walk_state <= WALK_COMPLETE);
        if ((walk_state == WALK_ISSUE) && u_sequencer.op_g) begin
          assert (parity >= right_low);
        end else if (walk_state == WALK_COMPLETE) begin
          assert (parity >= node_high);
        end else begin
          assert (parity >= node_low);
        end
        if ((walk_state >= WALK_ARRIVE) && (walk_state <= WALK_BITS) && holds_parity(
                stage, SPAN_W'(index)
            )) begin
          assert (u_sequencer.node_type == NODE_MIXED);
        end
        if ((walk_state == WALK_ISSUE) && holds_parity(stage - STAGE_W'(1), right_index)) begin
          assert (u_sequencer.right_type[stage-STAGE_W'(1)] == NODE_MIXED);
        end
        for (int level = 0; level < N_LOG2_MAX; level++) begin
          if ((STAGE_W'(level) >= stage) && (level < int'(u_sequencer.n_reg))
              && !index[level-int'(stage)]
              && holds_parity(
                  STAGE_W'(level), (SPAN_W'(index) >> (level - int'(stage))) | 1
              )) begin
            assert (u_sequencer.right_type[level] == NODE_MIXED);
          end
        end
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
