// ----------------------------------------------------------------------------
// hfs_progress_formal.sv : decode progress bound of the decode core
// ----------------------------------------------------------------------------

module hfs_progress_formal
  import hfs_pkg::*;
#(
    parameter  int L_MAX         = 2,
    parameter  int CODE_LOG2     = 5,
    parameter  int BOUND         = 311,
    parameter  int WRITE_LATENCY = 2,
    parameter  bit HOLD          = 1'b0,
    localparam int N             = 1 << CODE_LOG2
) (
    input logic clk,
    input logic rst_n,

    // Code tables offered by the constructor
    input logic                      offer,
    input logic [       N-1:0]       frozen_in,
    input logic [       N-1:0]       parity_in,
    input logic [    PI_W-1:0]       pi_in,
    input hyp_t                      hyp_in,
    input logic [   CRC_W-1:0]       crc_init_in,

    // Channel buffer
    input logic                           fill_done,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_a,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_b,

    // RNTI table
    input logic [RNTI_ENTRIES-1:0][RNTI_W-1:0] rnti_value,

    // Bank array read data
    input logic [L_MAX-1:0][1:0][ROW_LLRS-1:0][LLR_W-1:0] bank_rdata,

    // Result builder
    input logic outcome_ready
);

  localparam int COUNT_W = $clog2(BOUND + 2);
  localparam int WINDOW = WRITE_LATENCY + 1;

  // ==========================================================================
  // Code tables
  // ==========================================================================
  // A set is latched when offered and held until the core releases it, as the
  // constructor's double buffer does. Each leaf is frozen, payload or parity
  // at will, and the node types follow from the leaves as the constructor
  // builds them. The pattern is free, because it reaches only the CRC and
  // the path bits, which are cut.

  logic                valid_q;
  logic [N-1:0]        frozen_q;
  logic [N-1:0]        parity_q;
  hyp_t                hyp_q;
  logic [CRC_W-1:0]    crc_init_q;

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
      frozen_q   <= frozen_in;
      parity_q   <= parity_in;
      hyp_q      <= hyp_in;
      crc_init_q <= crc_init_in;
    end
  end

  // Leaf classes and the information count
  node_type_e [N-1:0] leaf_type;
  logic [K_W-1:0]     k_count;

  always_comb begin
    k_count = '0;
    for (int leaf = 0; leaf < N; leaf++) begin
      if (frozen_q[leaf]) begin
        leaf_type[leaf] = NODE_RATE0;
      end else begin
        leaf_type[leaf] = parity_q[leaf] ? NODE_MIXED : NODE_RATE1;
        k_count         = k_count + K_W'(1);
      end
    end
  end

  // Node types, stage by stage
  node_type_e [CODE_LOG2:0][N-1:0] node_type;

  always_comb begin
    node_type    = '{default: NODE_MIXED};
    node_type[0] = leaf_type;
    for (int stage = 1; stage <= CODE_LOG2; stage++) begin
      for (int node = 0; node < (N >> stage); node++) begin
        node_type[stage][node] = (node_type[stage-1][2*node] == node_type[stage-1][2*node+1])
                               ? node_type[stage-1][2*node] : NODE_MIXED;
      end
    end
  end

  function automatic node_type_e lookup(input logic [STAGE_W-1:0] stage,
                                        input logic [NODE_W-1:0] index);
    if ((stage > STAGE_W'(CODE_LOG2)) || (index >= NODE_W'(N >> stage))) begin
      return NODE_MIXED;
    end
    return node_type[stage][index];
  endfunction

  always_comb begin
    code.valid       = valid_q;
    code.hyp         = hyp_q;
    code.hyp.k_len   = k_count;
    code.n_log2      = N_LOG2_W'(CODE_LOG2);
    code.crc_init    = crc_init_q;
    code.node_type_a = lookup(code.node_stage_a, code.node_index_a);
    code.node_type_b = lookup(code.node_stage_b, code.node_index_b);
    code.pi          = pi_in;
  end

  // ==========================================================================
  // Channel buffer, RNTI table and outcome
  // ==========================================================================
  // The buffer is filled at a free time and released by the core. Without
  // HOLD the outcome is taken in the cycle it is offered. With HOLD the
  // builder's ready is free, so an outcome can be held for any number of
  // cycles.

  hfs_chan_if chan ();
  hfs_cfg_if cfg ();
  hfs_outcome_if #(.L_MAX(L_MAX)) outcome ();
  hfs_bank_if #(.L_MAX(L_MAX)) bank ();

  logic full_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else if (chan.release_buf) begin
      full_q <= 1'b0;
    end else if (fill_done) begin
      full_q <= 1'b1;
    end
  end

  assign chan.full       = full_q;
  assign chan.rdata_a    = chan_rdata_a;
  assign chan.rdata_b    = chan_rdata_b;
  assign cfg.rnti_value  = rnti_value;
  assign outcome.ready   = HOLD ? outcome_ready : 1'b1;
  assign bank.rdata      = bank_rdata;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  hfs_scl_core #(
      .L_MAX(L_MAX)
  ) u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.core),
      .code   (code.dst),
      .chan   (chan.reader),
      .bank   (bank.core),
      .outcome(outcome.src)
  );

  // Issue stream and selection outcome as the ownership proof sees them
  logic                         start;
  logic [L_MAX-1:0]             live;
  logic [N_LOG2_W-1:0]          n_log2;
  logic                         issue_valid;
  logic                         issue_first;
  logic                         issue_last;
  logic [STAGE_W-1:0]           issue_stage;
  logic                         remap_valid;
  logic [L_MAX-1:0][LANE_W-1:0] remap_parent;
  logic                         combine_valid;
  logic [STAGE_W-1:0]           combine_stage;
  logic [STAGE_W-1:0]           combine_top;

  assign start         = u_core.start;
  assign live          = u_core.live;
  assign n_log2        = u_core.n_log2;
  assign issue_valid   = u_core.issue_valid;
  assign issue_first   = u_core.issue_first;
  assign issue_last    = u_core.issue_last;
  assign issue_stage   = u_core.issue_stage;
  assign remap_valid   = u_core.remap_valid;
  assign remap_parent  = u_core.remap_parent;
  assign combine_valid = u_core.combine_valid;
  assign combine_stage = u_core.combine_stage;
  assign combine_top   = u_core.combine_top;

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  // The initial value marks the first step of every trace, which is held in
  // reset. Nothing else in the harness or the core relies on initial values.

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
  // Legal inputs
  // ==========================================================================

  always_comb begin
    if (rst_n && offer && !valid_q) begin
      assume ((hyp_in.list_size != '0) && (hyp_in.list_size <= LIST_SIZE_W'(L_MAX)));
    end
  end

  // ==========================================================================
  // Outcome held
  // ==========================================================================
  // Requests queue only behind an outcome that the builder holds, and the
  // backlog lasts until the queue has drained. A decode is opened when the
  // path unit takes its DEC_START, which waits for the previous outcome.

  // Request queue of the sequencer
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SLOT_W = $clog2(QUEUE_DEPTH);

  logic               held;
  logic               backlog_q;
  logic               opened_q;
  logic               start_taken;
  logic [QUEUE_W-1:0] queue_count;
  logic [ SLOT_W-1:0] queue_head;
  logic [ SLOT_W-1:0] queue_tail;
  logic [        1:0] pending;

  assign held        = outcome.valid && !outcome.ready;
  assign start_taken = u_core.decide.valid && u_core.decide.ready
                    && (u_core.decide.op == DEC_START);
  assign queue_count = u_core.u_sequencer.queue_count;
  assign queue_head  = u_core.u_sequencer.queue_head;
  assign queue_tail  = u_core.u_sequencer.queue_tail;
  assign pending     = u_core.u_sequencer.pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog_q <= 1'b0;
      opened_q  <= 1'b0;
    end else begin
      if (held) begin
        backlog_q <= 1'b1;
      end else if ((queue_count == '0) && !outcome.valid) begin
        backlog_q <= 1'b0;
      end
      if (start_taken) begin
        opened_q <= 1'b1;
      end else if (start) begin
        opened_q <= 1'b0;
      end
    end
  end

  // Request at a queue position, counted from the head
  decide_op_e [QUEUE_DEPTH-1:0] queue_op;

  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_queue_op
    assign queue_op[slot] = u_core.u_sequencer.queue[slot].op;
  end

  function automatic decide_op_e queued_op(input int position);
    return queue_op[SLOT_W'(queue_head+SLOT_W'(position))];
  endfunction

  // ==========================================================================
  // Decode bound
  // ==========================================================================
  // The count runs from the cycle the walk starts the decode to the cycle it
  // releases the tables, both counted, and skips the cycles in which the
  // outcome is held.

  logic               decoding_q;
  logic [COUNT_W-1:0] cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding_q <= 1'b0;
      cycles_q   <= '0;
    end else if (start) begin
      decoding_q <= 1'b1;
      cycles_q   <= COUNT_W'(!held);
    end else if (decoding_q) begin
      decoding_q <= !code.done;
      if ((cycles_q != '1) && !held) begin
        cycles_q <= cycles_q + COUNT_W'(1);
      end
    end
  end

  // ==========================================================================
  // Cost of the walk
  // ==========================================================================
  // The walk arrives at nodes in preorder and stays at each for at most the
  // weight of its class. A subtree of stage s therefore costs at most
  // SUBTREE[s], and a decode at most PROVED cycles. The potential below is
  // the cost still allowed: the rest of the current node's subtree, the
  // right siblings on its path up, and the finish. It falls by at least one
  // every cycle, which the induction checks. An operation of several rows
  // adds a cycle for each row past the first, to its parent for an f and to
  // the right child for a g, which the walk takes on at the g's first row.

  localparam int W_START = 3;
  localparam int W_SPLIT = 1;
  localparam int W_RATE0 = 1;
  localparam int W_LEAF = 6;
  localparam int W_RATE1 = 8;
  localparam int W_END = 6;
  localparam int SUM_W = 10;
  localparam int DWELL_W = 6;

  // Rows past the first of the operation that gives a node of this stage
  function automatic int extra_rows(input int stage);
    return (stage > $clog2(PE_COUNT)) ? (1 << (stage - $clog2(PE_COUNT))) - 1 : 0;
  endfunction

  function automatic int subtree_cost(input int stage);
    int cost;
    if (stage == 0) begin
      return (W_LEAF > W_RATE0) ? W_LEAF : W_RATE0;
    end
    cost = W_SPLIT + 2 * extra_rows(stage - 1) + 2 * subtree_cost(stage - 1);
    if (W_RATE0 > cost) cost = W_RATE0;
    if ((stage <= $clog2(PE_COUNT)) && (W_RATE1 + (1 << stage) > cost)) begin
      cost = W_RATE1 + (1 << stage);
    end
    return cost;
  endfunction

  localparam int ROOT_ROWS = extra_rows(CODE_LOG2 - 1);
  localparam int ROOT_COST = W_START + 2 * ROOT_ROWS + 2 * subtree_cost(CODE_LOG2 - 1);
  localparam int PROVED = ROOT_COST + W_END;

  // Stall cycles a backlog can add outside a held outcome: two while the
  // previous outcome is valid, and one for each request queued or row in
  // flight.
  localparam int W_BACKLOG = HOLD ? QUEUE_DEPTH + 2 : 0;

  // Walk states, in the order of the sequencer's enumeration
  localparam logic [3:0] WALK_IDLE = 4'd0;
  localparam logic [3:0] WALK_PREP = 4'd1;
  localparam logic [3:0] WALK_START = 4'd2;
  localparam logic [3:0] WALK_ISSUE = 4'd3;
  localparam logic [3:0] WALK_ARRIVE = 4'd4;
  localparam logic [3:0] WALK_LEAF = 4'd5;
  localparam logic [3:0] WALK_RATE1_SETTLE = 4'd6;
  localparam logic [3:0] WALK_FORK = 4'd7;
  localparam logic [3:0] WALK_FORK_WAIT = 4'd8;
  localparam logic [3:0] WALK_BITS = 4'd9;
  localparam logic [3:0] WALK_COMPLETE = 4'd10;
  localparam logic [3:0] WALK_FINISH = 4'd11;
  localparam logic [3:0] WALK_END = 4'd12;

  logic       [           3:0] walk_state;
  logic       [   STAGE_W-1:0] walk_stage;
  logic       [    NODE_W-1:0] walk_index;
  node_type_e                  walk_type;
  node_type_e [N_LOG2_MAX-1:0] walk_right;

  assign walk_state = u_core.u_sequencer.state;
  assign walk_stage = u_core.u_sequencer.node_stage;
  assign walk_index = u_core.u_sequencer.node_index;
  assign walk_type  = u_core.u_sequencer.node_type;
  assign walk_right = u_core.u_sequencer.right_type;

  function automatic logic [SUM_W-1:0] weight_of(input logic [STAGE_W-1:0] stage,
                                                 input node_type_e kind);
    if (kind == NODE_RATE0) begin
      return SUM_W'(W_RATE0);
    end else if (stage == '0) begin
      return SUM_W'(W_LEAF);
    end else if ((kind == NODE_RATE1) && (stage <= STAGE_W'($clog2(PE_COUNT)))) begin
      return SUM_W'(W_RATE1) + (SUM_W'(1) << stage);
    end
    for (int level = 1; level < CODE_LOG2; level++) begin
      if (stage == STAGE_W'(level)) begin
        return SUM_W'(W_SPLIT + extra_rows(level - 1));
      end
    end
    return SUM_W'(W_SPLIT);
  endfunction

  function automatic logic [SUM_W-1:0] rows_of(input logic [STAGE_W-1:0] stage);
    logic [SUM_W-1:0] rows;
    rows = '0;
    for (int level = 0; level < CODE_LOG2; level++) begin
      if (stage == STAGE_W'(level)) begin
        rows = SUM_W'(extra_rows(level));
      end
    end
    return rows;
  endfunction

  // A right child carries the rows of its g
  function automatic logic [SUM_W-1:0] node_weight_of(input logic [STAGE_W-1:0] stage,
                                                      input logic [NODE_W-1:0] index);
    return weight_of(stage, lookup(stage, index)) + (index[0] ? rows_of(stage) : '0);
  endfunction

  function automatic logic [SUM_W-1:0] cost_of(input logic [STAGE_W-1:0] stage,
                                               input logic [NODE_W-1:0] index);
    logic [SUM_W-1:0] cost;
    cost = SUM_W'(ROOT_COST);
    for (int level = 0; level < CODE_LOG2; level++) begin
      if (stage == STAGE_W'(level)) begin
        cost = SUM_W'(subtree_cost(level)) + (index[0] ? SUM_W'(extra_rows(level)) : '0);
      end
    end
    return cost;
  endfunction

  // Right siblings still to come on the path up
  function automatic logic [SUM_W-1:0] siblings_of(input logic [STAGE_W-1:0] stage,
                                                   input logic [NODE_W-1:0] index);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int level = 0; level < CODE_LOG2; level++) begin
      if ((STAGE_W'(level) >= stage) && !index[level-int'(stage)]) begin
        sum = sum + SUM_W'(subtree_cost(level) + extra_rows(level));
      end
    end
    return sum;
  endfunction

  logic                 arrival;
  logic                 row_arrival;
  logic                 issued_last_q;
  logic                 issued_split_q;
  logic                 g_rows_q;
  logic [STAGE_W-1:0]   node_stage;
  logic [STAGE_W-1:0]   node_stage_q;
  logic [ NODE_W-1:0]   node_index;
  logic [ NODE_W-1:0]   node_index_q;
  logic [  SUM_W-1:0]   node_weight;
  logic [  SUM_W-1:0]   node_weight_q;
  logic [DWELL_W-1:0]   dwell;
  logic [DWELL_W-1:0]   dwell_q;
  logic [  SUM_W-1:0]   potential;

  assign arrival     = decoding_q && (walk_state == WALK_ARRIVE) && issued_last_q && !g_rows_q;
  assign row_arrival = decoding_q && (walk_state == WALK_ISSUE) && u_core.u_sequencer.op_g
                    && issued_split_q;
  assign node_stage  = arrival ? walk_stage : row_arrival ? walk_stage - STAGE_W'(1)
                     : node_stage_q;
  assign node_index  = arrival ? walk_index
                     : row_arrival ? {walk_index[NODE_W-2:0], 1'b1} : node_index_q;
  assign node_weight = (arrival || row_arrival) ? node_weight_of(node_stage, node_index)
                     : node_weight_q;
  assign dwell       = (arrival || row_arrival) ? '0 : dwell_q;

  // A stall is a cycle in which the walk waits only for the request queue.
  // The dwell stands still in a stall, and a stall outside a held outcome
  // counts as excess, so the exact waits below still hold behind a backlog.
  logic                 stall;
  logic                 wants_issue;
  logic                 walk_room;
  logic [  QUEUE_W-1:0] excess_q;

  assign walk_room   = (pending == '0) && (queue_count < QUEUE_W'(QUEUE_DEPTH));
  assign wants_issue = (walk_state == WALK_ISSUE)
                    || ((walk_state == WALK_ARRIVE) && !u_core.u_sequencer.node_leaf
                        && !u_core.u_sequencer.node_rate1
                        && !(u_core.u_sequencer.node_rate0 && u_core.u_sequencer.walk_over))
                    || ((walk_state == WALK_COMPLETE) && !u_core.u_sequencer.walk_over);

  always_comb begin
    stall = 1'b0;
    if (decoding_q) begin
      case (walk_state)
        WALK_LEAF:      stall = !u_core.u_datapath.post_leaf && (queue_count != '0);
        WALK_FORK_WAIT: stall = (queue_count != '0);
        WALK_FORK:      stall = !walk_room;
        WALK_BITS:      stall = !walk_room;
        WALK_FINISH:    stall = u_core.u_sequencer.released && (pending == '0) && !walk_room;
        WALK_END:       stall = (queue_count != '0);
        default:        stall = wants_issue && u_core.u_sequencer.issue_last
                             && !u_core.u_sequencer.room;
      endcase
    end
  end

  assign potential   = cost_of(node_stage, node_index) + siblings_of(node_stage, node_index)
                     + SUM_W'(W_END) - SUM_W'(dwell);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_last_q  <= 1'b0;
      issued_split_q <= 1'b0;
      g_rows_q       <= 1'b0;
    end else begin
      issued_last_q  <= issue_valid && issue_last;
      issued_split_q <= issue_valid && issue_first && !issue_last && u_core.issue_g;
      g_rows_q       <= (walk_state == WALK_ISSUE) && u_core.u_sequencer.op_g;
    end
    if (start) begin
      node_stage_q  <= STAGE_W'(CODE_LOG2);
      node_index_q  <= '0;
      node_weight_q <= SUM_W'(W_START + ROOT_ROWS);
      dwell_q       <= DWELL_W'(1);
      excess_q      <= '0;
    end else begin
      node_stage_q  <= node_stage;
      node_index_q  <= node_index;
      node_weight_q <= node_weight;
      dwell_q       <= dwell;
      if ((dwell != '1) && !stall) begin
        dwell_q <= dwell + DWELL_W'(1);
      end
      if ((excess_q != '1) && stall && !held) begin
        excess_q <= excess_q + QUEUE_W'(1);
      end
    end
  end

  // Excess still to come
  logic [QUEUE_W+1:0] backlog_cost;

  assign backlog_cost = backlog_q ? (QUEUE_W + 2)'(queue_count) + (QUEUE_W + 2)'(pending)
                                    + (QUEUE_W + 2)'(2 * (outcome.valid && !opened_q))
                      : '0;

  // ==========================================================================
  // Issue rules that the ownership proof assumes
  // ==========================================================================

  logic               in_op_q;
  logic [STAGE_W-1:0] op_stage_q;
  logic [ WINDOW-1:0] issued_q;
  logic               quiet;
  logic [  L_MAX-1:0] live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_op_q  <= 1'b0;
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[WINDOW-2:0], issue_valid};
      if (issue_valid) begin
        in_op_q <= !issue_last;
      end
    end
    if (issue_valid && issue_first) begin
      op_stage_q <= issue_stage;
    end
  end

  assign quiet = !in_op_q && !issue_valid && (issued_q[WRITE_LATENCY-1:0] == '0);

  // Selections in flight, at most one at a time
  logic [2:0] selections;

  assign selections = 3'(u_core.u_path_unit.u_path_prune.rank_valid)
                    + 3'(u_core.u_path_unit.u_path_prune.assign_valid)
                    + 3'(u_core.decide.resp_valid);

  // ==========================================================================
  // Wait states
  // ==========================================================================
  // Without a backlog no request waits in the queue, so each wait of the
  // walk ends a fixed number of cycles after the node's arrival, not counting
  // stalls. The dwell is tied to that count in every wait state to keep stale
  // requests and selections out of the induction. Behind a backlog the
  // request awaited at a leaf or fork can still be in the queue.

  logic                 leaf_result;
  logic                 rate1_result;
  logic                 ranking;
  logic                 assigning;
  logic                 responding;
  logic                 outcome_valid;
  logic                 settled;
  logic                 fork_ready;
  logic                 rows_in_flight;
  logic [  DWELL_W-1:0] fork_dwell;
  logic [  DWELL_W-1:0] bits_dwell;
  logic [  DWELL_W-1:0] rate1_dwell;
  logic [LIST_SIZE_W:0] fork_limit;

  logic                 info_queued;
  logic [  DWELL_W-1:0] arrive_dwell;

  // Dwell on arrival, past the rows of a g
  assign arrive_dwell = walk_index[0] ? DWELL_W'(rows_of(walk_stage)) : '0;

  assign leaf_result    = u_core.u_datapath.post_leaf;
  assign info_queued    = decoding_q && (walk_state == WALK_LEAF) && !leaf_result
                       && (queue_count != '0);
  assign rate1_result   = u_core.u_datapath.post_rate1;
  assign ranking        = u_core.u_path_unit.u_path_prune.rank_valid;
  assign assigning      = u_core.u_path_unit.u_path_prune.assign_valid;
  assign responding     = u_core.decide.resp_valid;
  assign outcome_valid  = u_core.u_path_unit.outcome_valid;
  assign settled        = u_core.u_sequencer.settle;
  assign fork_ready     = u_core.u_datapath.cand_valid;
  assign rows_in_flight = u_core.u_datapath.exec_valid || u_core.u_datapath.post_valid
                       || u_core.u_datapath.final_rate0;
  assign fork_dwell     = DWELL_W'(3) + DWELL_W'(4 * u_core.u_sequencer.fork_step);
  assign bits_dwell     = DWELL_W'(3) + DWELL_W'(4 * u_core.u_sequencer.fork_total);
  assign rate1_dwell    = bits_dwell + (DWELL_W'(1) << walk_stage);

  always_comb begin
    fork_limit = (LIST_SIZE_W + 1)'(u_core.u_sequencer.list_size) - (LIST_SIZE_W + 1)'(1);
    if (fork_limit > (LIST_SIZE_W + 1)'(1 << walk_stage)) begin
      fork_limit = (LIST_SIZE_W + 1)'(1 << walk_stage);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // Progress
      if (decoding_q) begin
        assert (cycles_q < COUNT_W'(BOUND));
      end
      if (start) begin
        assert (!decoding_q);
      end

      // Cost potential and the walk state it rests on
      assert (PROVED + W_BACKLOG <= BOUND);
      if (valid_q) begin
        assert ((hyp_q.list_size != '0) && (hyp_q.list_size <= LIST_SIZE_W'(L_MAX)));
      end
      if (decoding_q) begin
        assert (cycles_q < COUNT_W'(PROVED + W_BACKLOG));
        assert (SUM_W'(dwell) <= cost_of(node_stage, node_index)
                                 + siblings_of(node_stage, node_index) + SUM_W'(W_END));
        assert (SUM_W'(cycles_q) + potential <= SUM_W'(PROVED) + SUM_W'(excess_q));
        assert (SUM_W'(excess_q) + SUM_W'(backlog_cost) <= SUM_W'(W_BACKLOG));
        assert (dwell < DWELL_W'(node_weight + SUM_W'(W_END)));
        if ((walk_state != WALK_FINISH) && (walk_state != WALK_END)) begin
          assert (dwell < DWELL_W'(node_weight));
        end
        assert (valid_q);
        assert (u_core.u_sequencer.n_reg == N_LOG2_W'(CODE_LOG2));
        assert (u_core.u_sequencer.list_size == hyp_q.list_size);
        if (walk_state == WALK_LEAF) begin
          assert ((walk_stage == '0) && (walk_type != NODE_RATE0));
        end
        if ((walk_state >= WALK_RATE1_SETTLE) && (walk_state <= WALK_BITS)) begin
          assert ((walk_type == NODE_RATE1) && (walk_stage != '0));
          assert ((LIST_SIZE_W + 1)'(u_core.u_sequencer.fork_total) == fork_limit);
          assert (u_core.u_sequencer.fork_step <= u_core.u_sequencer.fork_total);
          if (walk_state == WALK_BITS) begin
            assert (5'(u_core.u_sequencer.bit_index) < (5'(1) << walk_stage));
          end else begin
            assert (u_core.u_sequencer.bit_index == '0);
          end
        end
        if ((walk_state == WALK_FORK) || (walk_state == WALK_FORK_WAIT)) begin
          assert (u_core.u_sequencer.fork_step < u_core.u_sequencer.fork_total);
        end
        assert ((walk_state >= WALK_ISSUE) && (walk_state <= WALK_END));
        if (walk_state == WALK_ISSUE) begin
          assert ((walk_stage == STAGE_W'(CODE_LOG2)) && (walk_index == '0));
          assert (int'(u_core.u_sequencer.op_row) <= ROOT_ROWS);
          if (u_core.u_sequencer.op_g) begin
            assert (u_core.u_sequencer.op_row != '0);
            assert (in_op_q && (op_stage_q == STAGE_W'(CODE_LOG2 - 1)));
            assert ((node_stage == STAGE_W'(CODE_LOG2 - 1)) && (node_index == NODE_W'(1)));
            assert (node_weight == node_weight_of(node_stage, node_index));
          end else begin
            assert (pending == '0);
            assert (issued_q == WINDOW'((1 << u_core.u_sequencer.op_row) - 1));
            assert (in_op_q == (u_core.u_sequencer.op_row != '0));
            assert (queue_count == QUEUE_W'(!opened_q));
            assert (node_stage == STAGE_W'(CODE_LOG2));
          end
        end
        if ((walk_state == WALK_FINISH) || (walk_state == WALK_END)) begin
          assert (walk_stage < STAGE_W'(CODE_LOG2));
          assert (walk_index < NODE_W'(N >> walk_stage));
          assert ((node_stage == walk_stage) && (node_index == walk_index));
          assert (node_weight == node_weight_of(walk_stage, walk_index));
        end
        if ((walk_state >= WALK_ARRIVE) && (walk_state <= WALK_COMPLETE)) begin
          assert (walk_stage < STAGE_W'(CODE_LOG2));
          assert (walk_index < NODE_W'(N >> walk_stage));
          assert (walk_type == lookup(walk_stage, walk_index));
          assert ((node_stage == walk_stage) && (node_index == walk_index));
          assert (node_weight == node_weight_of(walk_stage, walk_index));
          for (int level = 0; level < CODE_LOG2; level++) begin
            if ((STAGE_W'(level) >= walk_stage) && !walk_index[level-int'(walk_stage)]) begin
              assert (walk_right[level]
                      == lookup(STAGE_W'(level), (walk_index >> (level - int'(walk_stage))) | 1));
            end
          end
        end
      end else begin
        assert (walk_state <= WALK_START);
        if (walk_state == WALK_START) begin
          assert (valid_q);
          assert (u_core.u_sequencer.n_reg == N_LOG2_W'(CODE_LOG2));
          assert (u_core.u_sequencer.list_size == hyp_q.list_size);
        end
        if (walk_state == WALK_PREP) begin
          assert (valid_q);
        end
        if (walk_state != WALK_IDLE) begin
          assert ((walk_stage == STAGE_W'(CODE_LOG2)) && (walk_index == '0));
          assert (!u_core.u_sequencer.op_g && (u_core.u_sequencer.op_row == '0));
        end
      end
      if (in_op_q) begin
        assert (walk_state == WALK_ISSUE);
      end
      if (decoding_q) begin
        assert (selections <= 3'(1));
        if (walk_state == WALK_LEAF) begin
          assert (selections + 3'(u_core.u_datapath.post_leaf) + 3'(info_queued) == 3'(1));
        end
        if (walk_state == WALK_FORK_WAIT) begin
          assert (selections + 3'(queue_count != '0) == 3'(1));
        end
      end
      if (decoding_q && opened_q) begin
        assert (u_core.u_path_unit.list_size == hyp_q.list_size);
      end
      if (decoding_q && opened_q && !u_core.decide.resp_valid) begin
        assert (u_core.u_path_unit.live == live);
      end

      // Request queue, selections and outcome
      if (!backlog_q) begin
        assert (queue_count == '0);
      end
      assert (QUEUE_W'(queue_count) + QUEUE_W'(pending) <= QUEUE_W'(QUEUE_DEPTH));
      assert (queue_tail == SLOT_W'(queue_head + SLOT_W'(queue_count)));
      if (walk_state <= WALK_START) begin
        assert (queue_count == '0);
      end
      if (ranking || assigning || responding) begin
        assert (queue_count == '0);
      end
      if (decoding_q && !opened_q) begin
        assert ((queue_count != '0) && (queued_op(0) == DEC_START));
        assert (!ranking && !assigning && !responding);
        assert (live == L_MAX'(1));
      end
      for (int position = 0; position < QUEUE_DEPTH; position++) begin
        if (QUEUE_W'(position) < queue_count) begin
          if (queued_op(position) == DEC_START) begin
            assert ((position == 0) && decoding_q && !opened_q);
          end
          if ((queued_op(position) == DEC_INFO) || (queued_op(position) == DEC_FORK)
              || (queued_op(position) == DEC_END)) begin
            assert (QUEUE_W'(position + 1) == queue_count);
          end
          assert (queued_op(position) <= DEC_END);
        end
      end
      if (info_queued) begin
        assert (queued_op(int'(queue_count) - 1) == DEC_INFO);
      end
      if ((queue_count != '0) && (queued_op(int'(queue_count) - 1) == DEC_INFO)) begin
        assert (decoding_q && (walk_state == WALK_LEAF) && !u_core.u_datapath.post_leaf);
      end
      if ((queue_count != '0) && (queued_op(int'(queue_count) - 1) == DEC_FORK)) begin
        assert (decoding_q && (walk_state == WALK_FORK_WAIT));
      end
      if ((queue_count != '0) && (queued_op(int'(queue_count) - 1) == DEC_END)) begin
        assert (decoding_q && (walk_state == WALK_END));
      end
      if ((walk_state == WALK_FORK_WAIT) && (queue_count != '0)) begin
        assert (queued_op(int'(queue_count) - 1) == DEC_FORK);
      end
      if ((walk_state == WALK_END) && (queue_count != '0)) begin
        assert (queued_op(int'(queue_count) - 1) == DEC_END);
      end
      if (outcome_valid && decoding_q && opened_q) begin
        assert ((walk_state == WALK_END) && (queue_count == '0));
      end
      if (outcome_valid && !(decoding_q && opened_q)) begin
        assert (backlog_q);
      end
      if (outcome_valid && decoding_q && !opened_q) begin
        assert (excess_q == '0);
      end
      if (!HOLD) begin
        assert (!backlog_q);
        assert (!decoding_q || opened_q);
      end
      if (!decoding_q) begin
        assert (!ranking && !assigning && !responding);
        assert (!u_core.u_datapath.exec_valid && !u_core.u_datapath.post_valid);
        assert (!u_core.u_datapath.final_rate0);
      end
      if (ranking || assigning || responding) begin
        assert ((walk_state == WALK_LEAF) || (walk_state == WALK_FORK_WAIT));
      end
      if (leaf_result) begin
        assert (walk_state == WALK_LEAF);
      end
      if (rate1_result) begin
        assert ((walk_state == WALK_RATE1_SETTLE) && !settled);
      end
      assert (u_core.u_datapath.exec_valid == issued_q[0]);
      assert (u_core.u_datapath.post_valid == issued_q[1]);

      // Dwell in each wait state
      if (decoding_q) begin
        case (walk_state)
          WALK_ISSUE: begin
            if (u_core.u_sequencer.op_g) begin
              assert (dwell == DWELL_W'(u_core.u_sequencer.op_row) - DWELL_W'(1));
            end else begin
              assert (dwell == DWELL_W'(1) + DWELL_W'(u_core.u_sequencer.op_row));
            end
          end
          WALK_ARRIVE: begin
            assert (arrival || backlog_q || (arrive_dwell != '0));
            assert (dwell == arrive_dwell);
          end
          WALK_LEAF: begin
            assert (dwell == (leaf_result ? DWELL_W'(1) : (ranking || info_queued) ? DWELL_W'(2)
                              : assigning ? DWELL_W'(3) : DWELL_W'(4)));
          end
          WALK_RATE1_SETTLE: begin
            assert (dwell == (settled ? DWELL_W'(2) : DWELL_W'(1)));
            if (settled) begin
              assert (!fork_ready);
            end
          end
          WALK_FORK: begin
            assert (dwell == fork_dwell);
            assert (fork_ready && !rows_in_flight);
          end
          WALK_FORK_WAIT: begin
            assert (dwell == fork_dwell + ((ranking || (queue_count != '0)) ? DWELL_W'(1)
                                           : assigning ? DWELL_W'(2) : DWELL_W'(3)));
            assert (!rows_in_flight);
          end
          WALK_BITS: begin
            assert (dwell == bits_dwell + DWELL_W'(u_core.u_sequencer.bit_index));
            assert (!rows_in_flight);
          end
          WALK_COMPLETE: begin
            assert (dwell == ((walk_stage == '0) ? DWELL_W'(5) : rate1_dwell));
          end
          WALK_FINISH: begin
            assert (!u_core.u_datapath.exec_valid);
            if (u_core.u_datapath.post_valid) begin
              assert (dwell == DWELL_W'(1) + arrive_dwell);
            end
            if (u_core.u_datapath.final_rate0) begin
              assert (dwell <= DWELL_W'(2) + arrive_dwell);
            end
            assert (SUM_W'(dwell) <= node_weight + SUM_W'(W_END - 2));
            if (!u_core.u_sequencer.released) begin
              assert (SUM_W'(dwell) <= node_weight + SUM_W'(W_END - 3));
            end
          end
          WALK_END: begin
            assert (SUM_W'(dwell) <= node_weight + SUM_W'(W_END - 1));
          end
          default: ;
        endcase
      end

      // Issue stream
      if (issue_valid) begin
        assert (issue_stage < STAGE_W'(n_log2));
        if (in_op_q) begin
          assert (issue_stage == op_stage_q);
        end else begin
          assert (issue_first);
        end
      end
      if (combine_valid) begin
        assert (combine_top < STAGE_W'(n_log2));
        assert (combine_stage <= combine_top);
      end
      if (start || remap_valid) begin
        assert (quiet);
        assert (!combine_valid);
      end
      if (start) begin
        assert (!remap_valid);
      end
      if (remap_valid) begin
        for (int lane = 0; lane < L_MAX; lane++) begin
          assert (remap_parent[lane] < LANE_W'(L_MAX));
          if (u_core.decide.live[lane]) begin
            assert (live[remap_parent[lane]]);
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
      cover (decoding_q && code.done && !outcome.stopped);
      cover (decoding_q && code.done && !outcome.stopped && (k_count > K_W'(1)));
      cover (remap_valid && u_core.remap_flip && (u_core.decide.live == '1));
      if (HOLD) begin
        cover (decoding_q && code.done && (excess_q != '0));
        cover (decoding_q && (walk_state == WALK_LEAF) && (queue_count == QUEUE_W'(QUEUE_DEPTH)));
        cover (decoding_q && (walk_state == WALK_BITS) && stall);
      end
    end
  end

endmodule
