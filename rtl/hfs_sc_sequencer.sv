// ----------------------------------------------------------------------------
// hfs_sc_sequencer.sv : decoding tree walk and decision requests
// ----------------------------------------------------------------------------

module hfs_sc_sequencer
  import hfs_pkg::*;
#(
    parameter  int L_MAX         = 8,
    parameter  int REQUEST_DEPTH = 4,
    localparam int ROW_INDEX_W   = $clog2(N_MAX / (2 * ROW_LLRS)),
    localparam int PENDING_W     = 2
) (
    input logic clk,
    input logic rst_n,

    hfs_code_if.dst    code,
    hfs_decide_if.tree decide,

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

  localparam int STAGES = N_LOG2_MAX;
  localparam int ROW_STAGE = $clog2(PE_COUNT);
  localparam int RATE1_MAX = $clog2(PE_COUNT);
  localparam int COUNT_W = $clog2(REQUEST_DEPTH + 1);
  localparam int SLOT_W = (REQUEST_DEPTH > 1) ? $clog2(REQUEST_DEPTH) : 1;
  localparam int FORK_W = $clog2(L_LIMIT);
  localparam int BIT_W = $clog2(PE_COUNT);

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_PREP,
    WALK_START,
    WALK_ISSUE,
    WALK_ARRIVE,
    WALK_LEAF,
    WALK_RATE1_SETTLE,
    WALK_FORK,
    WALK_FORK_WAIT,
    WALK_BITS,
    WALK_COMPLETE,
    WALK_FINISH,
    WALK_END
  } walk_state_e;

  typedef enum logic [1:0] {
    BETA_ZERO,
    BETA_LEAF,
    BETA_RATE1
  } beta_source_e;

  typedef struct packed {
    decide_op_e                     op;
    logic [PI_W-1:0]                pi;
    logic [L_MAX-1:0][METRIC_W-1:0] data;
  } request_t;

  // ==========================================================================
  // State
  // ==========================================================================

  walk_state_e                    state;
  logic         [    STAGE_W-1:0] node_stage;
  logic         [     NODE_W-1:0] node_index;
  node_type_e                     node_type;
  node_type_e   [     STAGES-1:0] right_type;
  logic                           op_g;
  logic         [ROW_INDEX_W-1:0] op_row;
  logic         [   N_LOG2_W-1:0] n_reg;
  logic         [LIST_SIZE_W-1:0] list_size;
  logic         [      L_MAX-1:0] live_reg;
  logic         [      L_MAX-1:0] decided;
  beta_source_e                   beta_source;
  logic         [     FORK_W-1:0] fork_step;
  logic         [     FORK_W-1:0] fork_total;
  logic         [      BIT_W-1:0] bit_index;
  logic                           settle;
  logic                           released;
  logic                           release_pulse;
  logic         [        K_W-1:0] info_next;
  logic         [       PI_W-1:0] pi_current;

  walk_state_e                    state_next;

  assign n_log2 = n_reg;
  assign live = live_reg;

  // ==========================================================================
  // Node type lookups
  // ==========================================================================
  // Port a gives the left child of the node held, port b its right child.
  // The right child's type is kept per stage until the walk comes back to it.

  assign code.node_stage_a = node_stage - STAGE_W'(1);
  assign code.node_index_a = {node_index[NODE_W-2:0], 1'b0};
  assign code.node_stage_b = node_stage - STAGE_W'(1);
  assign code.node_index_b = {node_index[NODE_W-2:0], 1'b1};

  always_ff @(posedge clk) begin
    if (node_stage != '0) begin
      right_type[node_stage-STAGE_W'(1)] <= code.node_type_b;
    end
  end

  // ==========================================================================
  // Request queue
  // ==========================================================================
  // At most one request enters a cycle, and it falls through to the decide
  // port when the queue is empty. A node result cannot wait, so room for it is
  // reserved when the last row of its operation issues.

  request_t [REQUEST_DEPTH-1:0] queue;
  logic     [      COUNT_W-1:0] queue_count;
  logic     [       SLOT_W-1:0] queue_head;
  logic     [       SLOT_W-1:0] queue_tail;

  logic                         push;
  request_t                     push_request;
  logic                         walk_push;
  request_t                     walk_request;
  logic                         pop;
  logic                         store;
  logic                         room;
  logic                         consume_pi;

  assign room = (queue_count + COUNT_W'(pending)) < COUNT_W'(REQUEST_DEPTH);

  always_comb begin
    push         = walk_push || rate0_push || info_push;
    push_request = walk_request;
    if (rate0_push) begin
      push_request.op   = DEC_RATE0;
      push_request.pi   = '0;
      push_request.data = rate0_penalty;
    end else if (info_push) begin
      push_request.op = DEC_INFO;
      push_request.pi = pi_current;
      for (int lane = 0; lane < L_MAX; lane++) begin
        push_request.data[lane] = METRIC_W'(signed'(info_llr[lane]));
      end
    end
  end

  request_t head_request;

  assign head_request = (queue_count != '0) ? queue[queue_head] : push_request;
  assign decide.valid = (queue_count != '0) || push;
  assign pop          = decide.valid && decide.ready;
  assign store        = push && !((queue_count == '0) && decide.ready);

  always_comb begin
    decide.op       = head_request.op;
    decide.pi       = head_request.pi;
    decide.hyp      = code.hyp;
    decide.crc_init = code.crc_init;
    for (int lane = 0; lane < L_MAX; lane++) begin
      decide.llr[lane]     = head_request.data[lane][LLR_W-1:0];
      decide.penalty[lane] = head_request.data[lane];
      decide.bits[lane]    = head_request.data[lane][0];
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      queue[queue_tail] <= push_request;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
      queue_head  <= '0;
      queue_tail  <= '0;
    end else begin
      if (store) begin
        queue_tail <= (queue_tail == SLOT_W'(REQUEST_DEPTH - 1)) ? '0 : queue_tail + SLOT_W'(1);
      end
      if (pop && (queue_count != '0)) begin
        queue_head <= (queue_head == SLOT_W'(REQUEST_DEPTH - 1)) ? '0 : queue_head + SLOT_W'(1);
      end
      queue_count <= queue_count + COUNT_W'(store) - COUNT_W'(pop && (queue_count != '0));
    end
  end

  // ==========================================================================
  // Interleaver pattern lookahead
  // ==========================================================================
  // pi_current holds Pi of the next information index, and the lookup port
  // is already on the one after it.

  assign code.info_index = (state == WALK_PREP) ? '0 : info_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_next  <= '0;
      pi_current <= '0;
    end else if (state == WALK_PREP) begin
      info_next  <= K_W'(1);
      pi_current <= code.pi;
    end else if (consume_pi) begin
      info_next  <= info_next + K_W'(1);
      pi_current <= code.pi;
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  // Current operation
  logic [STAGE_W-1:0] out_stage;
  logic [ROW_INDEX_W-1:0] last_row;

  function automatic logic [ROW_INDEX_W-1:0] last_row_of(input logic [STAGE_W-1:0] stage);
    if (stage >= STAGE_W'(ROW_STAGE)) begin
      return ROW_INDEX_W'((1 << (stage - STAGE_W'(ROW_STAGE))) - 1);
    end
    return '0;
  endfunction

  assign out_stage = node_stage - STAGE_W'(1);
  assign last_row  = last_row_of(out_stage);

  // Node class on arrival
  logic node_rate0;
  logic node_rate1;
  logic node_leaf;

  assign node_rate0 = (node_type == NODE_RATE0);
  assign node_rate1 = (node_type == NODE_RATE1) && (node_stage != '0)
                   && (node_stage <= STAGE_W'(RATE1_MAX));
  assign node_leaf = (node_stage == '0) && !node_rate0;

  assign target_rate0 = (state == WALK_ARRIVE) && node_rate0;
  assign target_leaf = (state == WALK_ARRIVE) && node_leaf;
  assign target_rate1 = (state == WALK_ARRIVE) && node_rate1;

  // Completion: climb while the node is a right child, then g of the parent
  // of the first left child reached.
  logic [    STAGE_W-1:0] climb;
  logic [    STAGE_W-1:0] top;
  logic                   walk_over;
  logic [     NODE_W-1:0] top_index;
  logic [ROW_INDEX_W-1:0] top_last_row;

  function automatic logic [STAGE_W-1:0] climb_of(input logic [NODE_W-1:0] index);
    logic ones;

    climb_of = '0;
    ones     = 1'b1;
    for (int position = 0; position < NODE_W; position++) begin
      if (ones && index[position]) begin
        climb_of = climb_of + STAGE_W'(1);
      end else begin
        ones = 1'b0;
      end
    end
  endfunction

  assign climb        = climb_of(node_index);
  assign top          = node_stage + climb;
  assign walk_over    = (top >= n_reg);
  assign top_index    = node_index >> climb;
  assign top_last_row = last_row_of(top);

  logic completing;

  assign completing = ((state == WALK_ARRIVE) && node_rate0) || (state == WALK_COMPLETE);

  // Issue
  always_comb begin
    issue_valid = 1'b0;
    issue_g     = 1'b0;
    issue_stage = out_stage;
    issue_row   = op_row;
    issue_first = 1'b0;
    issue_last  = 1'b0;

    case (state)
      WALK_ISSUE: begin
        issue_g     = op_g;
        issue_first = (op_row == '0);
        issue_last  = (op_row == last_row);
        issue_valid = !issue_last || room;
      end
      WALK_ARRIVE: begin
        if (node_rate0) begin
          issue_g     = 1'b1;
          issue_stage = top;
          issue_row   = '0;
          issue_first = 1'b1;
          issue_last  = (top_last_row == '0);
          issue_valid = !walk_over && (!issue_last || room);
        end else if (!node_leaf && !node_rate1) begin
          issue_row   = '0;
          issue_first = 1'b1;
          issue_last  = (last_row == '0);
          issue_valid = !issue_last || room;
        end
      end
      WALK_COMPLETE: begin
        issue_g     = 1'b1;
        issue_stage = top;
        issue_row   = '0;
        issue_first = 1'b1;
        issue_last  = (top_last_row == '0);
        issue_valid = !walk_over && (!issue_last || room);
      end
      default: ;
    endcase
  end

  // Combine
  assign combine_valid = completing && !walk_over;
  assign combine_stage = node_stage;
  assign combine_top   = top;

  always_comb begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      case (beta_source)
        BETA_LEAF:  combine_beta[lane] = PE_COUNT'(decided[lane]);
        BETA_RATE1: combine_beta[lane] = rate1_beta[lane];
        default:    combine_beta[lane] = '0;
      endcase
      if (state == WALK_ARRIVE) begin
        combine_beta[lane] = '0;
      end
    end
  end

  // Responses
  logic responding;

  assign responding    = decide.resp_valid && ((state == WALK_LEAF) || (state == WALK_FORK_WAIT));
  assign remap_valid   = responding;
  assign remap_flip    = (state == WALK_FORK_WAIT);
  assign remap_parent  = decide.parent;
  assign remap_decided = decide.decided;

  // Requests of the walk
  logic walk_room;

  assign walk_room = (pending == '0) && (queue_count < COUNT_W'(REQUEST_DEPTH));

  always_comb begin
    walk_push         = 1'b0;
    walk_request.op   = DEC_START;
    walk_request.pi   = pi_current;
    walk_request.data = '0;
    fork_take         = 1'b0;
    consume_pi        = info_push;
    start             = 1'b0;

    case (state)
      WALK_START: begin
        walk_push = chan_full && walk_room;
        start     = walk_push;
      end
      WALK_FORK: begin
        walk_push       = fork_ready && walk_room;
        walk_request.op = DEC_FORK;
        for (int lane = 0; lane < L_MAX; lane++) begin
          walk_request.data[lane] = METRIC_W'(fork_llr[lane]);
        end
        fork_take = walk_push;
      end
      WALK_BITS: begin
        walk_push       = walk_room;
        walk_request.op = DEC_BIT;
        for (int lane = 0; lane < L_MAX; lane++) begin
          walk_request.data[lane] = METRIC_W'(rate1_bits[lane][bit_index]);
        end
        consume_pi = walk_push;
      end
      WALK_FINISH: begin
        walk_push       = walk_room && released;
        walk_request.op = DEC_END;
      end
      default: ;
    endcase
  end

  // Fork steps of a rate-1 node
  logic [FORK_W-1:0] fork_count;

  always_comb begin
    logic [LIST_SIZE_W:0] forks;

    forks = (LIST_SIZE_W + 1)'(list_size) - (LIST_SIZE_W + 1)'(1);
    if (forks > (LIST_SIZE_W + 1)'(1 << node_stage)) begin
      forks = (LIST_SIZE_W + 1)'(1 << node_stage);
    end
    fork_count = FORK_W'(forks);
  end

  // State transitions
  always_comb begin
    state_next = state;

    case (state)
      WALK_IDLE: begin
        if (code.valid) begin
          state_next = WALK_PREP;
        end
      end
      WALK_PREP: state_next = WALK_START;
      WALK_START: begin
        if (walk_push) begin
          state_next = WALK_ISSUE;
        end
      end
      WALK_ISSUE: begin
        if (issue_valid && issue_last) begin
          state_next = WALK_ARRIVE;
        end
      end
      WALK_ARRIVE: begin
        if (node_rate0) begin
          if (walk_over) begin
            state_next = WALK_FINISH;
          end else if (issue_valid && !issue_last) begin
            state_next = WALK_ISSUE;
          end
        end else if (node_leaf) begin
          state_next = WALK_LEAF;
        end else if (node_rate1) begin
          state_next = WALK_RATE1_SETTLE;
        end else if (issue_valid && !issue_last) begin
          state_next = WALK_ISSUE;
        end
      end
      WALK_LEAF: begin
        if (responding) begin
          state_next = decide.stop ? WALK_FINISH : WALK_COMPLETE;
        end
      end
      WALK_RATE1_SETTLE: begin
        if (settle) begin
          state_next = (fork_total == '0) ? WALK_BITS : WALK_FORK;
        end
      end
      WALK_FORK: begin
        if (walk_push) begin
          state_next = WALK_FORK_WAIT;
        end
      end
      WALK_FORK_WAIT: begin
        if (responding) begin
          state_next = (fork_step + FORK_W'(1) == fork_total) ? WALK_BITS : WALK_FORK;
        end
      end
      WALK_BITS: begin
        if (walk_push && (bit_index == BIT_W'((1 << node_stage) - 1))) begin
          state_next = WALK_COMPLETE;
        end
      end
      WALK_COMPLETE: begin
        if (walk_over) begin
          state_next = WALK_FINISH;
        end else if (issue_valid) begin
          state_next = issue_last ? WALK_ARRIVE : WALK_ISSUE;
        end
      end
      WALK_FINISH: begin
        if (walk_push) begin
          state_next = WALK_END;
        end
      end
      WALK_END: begin
        if (queue_count == '0) begin
          state_next = WALK_IDLE;
        end
      end
      default:   state_next = WALK_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WALK_IDLE;
    end else begin
      state <= state_next;
    end
  end

  // Node, operation and type registers
  logic       [    STAGE_W-1:0] node_stage_next;
  logic       [     NODE_W-1:0] node_index_next;
  node_type_e                   node_type_next;
  logic                         op_g_next;
  logic       [ROW_INDEX_W-1:0] op_row_next;

  always_comb begin
    node_stage_next = node_stage;
    node_index_next = node_index;
    node_type_next  = node_type;
    op_g_next       = op_g;
    op_row_next     = op_row;

    case (state)
      WALK_IDLE: begin
        node_stage_next = code.n_log2;
        node_index_next = '0;
        op_g_next       = 1'b0;
        op_row_next     = '0;
      end
      WALK_ISSUE: begin
        if (issue_valid) begin
          if (issue_last) begin
            node_stage_next = out_stage;
            node_index_next = {node_index[NODE_W-2:0], op_g};
            node_type_next  = op_g ? right_type[out_stage] : code.node_type_a;
          end else begin
            op_row_next = op_row + ROW_INDEX_W'(1);
          end
        end
      end
      WALK_ARRIVE, WALK_COMPLETE: begin
        if (issue_valid && issue_g) begin
          if (issue_last) begin
            node_stage_next = top;
            node_index_next = top_index | NODE_W'(1);
            node_type_next  = right_type[top];
          end else begin
            node_stage_next = top + STAGE_W'(1);
            node_index_next = top_index >> 1;
            op_g_next       = 1'b1;
            op_row_next     = ROW_INDEX_W'(1);
          end
        end else if (issue_valid) begin
          if (issue_last) begin
            node_stage_next = out_stage;
            node_index_next = {node_index[NODE_W-2:0], 1'b0};
            node_type_next  = code.node_type_a;
          end else begin
            op_g_next   = 1'b0;
            op_row_next = ROW_INDEX_W'(1);
          end
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      node_stage <= '0;
      node_index <= '0;
      node_type  <= NODE_MIXED;
      op_g       <= 1'b0;
      op_row     <= '0;
    end else begin
      node_stage <= node_stage_next;
      node_index <= node_index_next;
      node_type  <= node_type_next;
      op_g       <= op_g_next;
      op_row     <= op_row_next;
    end
  end

  // Macro read claim
  // The claim selects the read address of every macro in the bank array, so
  // it is a flop, set from the next node for the operation the next cycle
  // may issue. It ignores the request room, so a last row held back for room
  // still claims the read port for that cycle.
  function automatic logic reads_macro(input logic [STAGE_W-1:0] in_stage);
    return (in_stage != n_reg) && (in_stage > STAGE_W'(ROW_STAGE));
  endfunction

  logic macro_read_next;

  always_comb begin
    logic [STAGE_W-1:0] top_next;
    logic               g_read;

    top_next = node_stage_next + climb_of(node_index_next);
    g_read   = (top_next < n_reg) && reads_macro(top_next + STAGE_W'(1));

    case (state_next)
      WALK_ISSUE: macro_read_next = reads_macro(node_stage_next);
      WALK_ARRIVE: begin
        macro_read_next = (node_type_next == NODE_RATE0) ? g_read : reads_macro(node_stage_next);
      end
      WALK_COMPLETE: macro_read_next = g_read;
      default: macro_read_next = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      macro_read <= 1'b0;
    end else begin
      macro_read <= macro_read_next;
    end
  end

  // Decode registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_reg         <= N_LOG2_W'(N_LOG2_MIN);
      list_size     <= LIST_SIZE_W'(1);
      live_reg      <= '0;
      decided       <= '0;
      beta_source   <= BETA_ZERO;
      fork_step     <= '0;
      fork_total    <= '0;
      bit_index     <= '0;
      settle        <= 1'b0;
      released      <= 1'b0;
      release_pulse <= 1'b0;
    end else begin
      release_pulse <= 1'b0;

      // The list size is clamped to the build as the path side does.
      if (state == WALK_PREP) begin
        n_reg <= code.n_log2;
        list_size <= (code.hyp.list_size > LIST_SIZE_W'(L_MAX)) ? LIST_SIZE_W'(L_MAX)
                   : code.hyp.list_size;
      end

      if (start) begin
        live_reg <= L_MAX'(1);
        released <= 1'b0;
      end

      if (responding) begin
        live_reg <= decide.live;
        decided  <= decide.decided;
      end

      if ((state == WALK_LEAF) && responding) begin
        beta_source <= BETA_LEAF;
      end

      // Rate-1 node
      if ((state == WALK_ARRIVE) && node_rate1) begin
        fork_step  <= '0;
        fork_total <= fork_count;
        bit_index  <= '0;
        settle     <= 1'b0;
      end
      if (state == WALK_RATE1_SETTLE) begin
        settle <= 1'b1;
      end
      if ((state == WALK_FORK_WAIT) && responding) begin
        fork_step <= fork_step + FORK_W'(1);
      end
      if ((state == WALK_BITS) && walk_push) begin
        bit_index   <= bit_index + BIT_W'(1);
        beta_source <= BETA_RATE1;
      end

      // The buffer is released after the last channel read of the top g, or
      // at the end of a decode that stopped before it.
      if (issue_valid && issue_last && issue_g && (issue_stage == n_reg - STAGE_W'(1))) begin
        released      <= 1'b1;
        release_pulse <= 1'b1;
      end
      if ((state == WALK_FINISH) && !released) begin
        released      <= 1'b1;
        release_pulse <= 1'b1;
      end
    end
  end

  assign chan_release = release_pulse;
  assign code.done    = (state == WALK_END) && (queue_count == '0);

endmodule
