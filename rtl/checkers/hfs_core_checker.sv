// ----------------------------------------------------------------------------
// hfs_core_checker.sv : tree-side assertions of the decode core
// ----------------------------------------------------------------------------

module hfs_core_checker
  import hfs_pkg::*;
#(
    parameter int L_MAX         = 8,
    parameter int STAGES        = N_LOG2_MAX,
    parameter int REQUEST_DEPTH = 4,
    parameter int REQUEST_W     = 3 + PI_W + L_MAX * METRIC_W,
    parameter int ROW_INDEX_W   = $clog2(N_MAX / (2 * ROW_LLRS))
) (
    input logic clk,
    input logic rst_n,

    // Lanes and pointer tables
    input logic [L_MAX-1:0]                         live,
    input logic [L_MAX-1:0][STAGES-1:0][LANE_W-1:0] llr_pointer,
    input logic [L_MAX-1:0][STAGES-1:0][LANE_W-1:0] psum_pointer,

    // Row writes
    input logic               exec_valid,
    input logic               exec_macro_out,
    input logic               exec_flops_out,
    input logic [STAGE_W-1:0] exec_stage,
    input logic               remap_valid,
    input logic               start,
    input logic               combine_valid,
    input logic [STAGE_W-1:0] combine_stage,
    input logic [STAGE_W-1:0] combine_top,

    // Issue stream, selection outcome and partial sums
    input logic [N_LOG2_W-1:0]             n_log2,
    input logic                            issue_first,
    input logic                            issue_last,
    input logic [ STAGE_W-1:0]             issue_stage,
    input logic [   L_MAX-1:0][LANE_W-1:0] remap_parent,
    input logic [   L_MAX-1:0]             remap_live,
    input logic [   L_MAX-1:0][ N_MAX-2:0] psum,
    input logic [   N_MAX-2:0]             psum_top_mask,

    // Bank port and read bypasses
    input logic                      issue_valid,
    input logic                      issue_macro,
    input logic                      bank_re,
    input logic [LLR_ROW_W-1:0]      bank_raddr,
    input logic [    L_MAX-1:0][1:0] bank_we,
    input logic [LLR_ROW_W-1:0]      bank_waddr,
    input logic [    L_MAX-1:0]      exec_bypass_a,
    input logic [    L_MAX-1:0]      exec_bypass_b,
    input logic [    L_MAX-1:0]      exec_late_a,
    input logic [    L_MAX-1:0]      exec_late_b,

    // Decide port
    input logic                                 decide_valid,
    input logic                                 decide_ready,
    input decide_op_e                           decide_op,
    input logic       [ PI_W-1:0]               decide_pi,
    input logic       [L_MAX-1:0][   LLR_W-1:0] decide_llr,
    input logic       [L_MAX-1:0][METRIC_W-1:0] decide_penalty,
    input logic       [L_MAX-1:0]               decide_bits,
    input logic                                 resp_valid,
    input logic                                 resp_stop,

    // Request queue
    input logic                                                    walk_push,
    input logic                                                    rate0_push,
    input logic                                                    info_push,
    input logic                                                    queue_store,
    input logic       [$clog2(REQUEST_DEPTH+1)-1:0]                queue_count,
    input logic       [  $clog2(REQUEST_DEPTH)-1:0]                queue_head,
    input logic       [  $clog2(REQUEST_DEPTH)-1:0]                queue_tail,
    input logic       [          REQUEST_DEPTH-1:0][REQUEST_W-1:0] queue,
    input logic       [                    K_W-1:0]                info_next,
    input logic                                                    request_push,
    input decide_op_e                                              request_op,
    input logic       [                   PI_W-1:0]                request_pi,
    input logic                                                    pi_load,
    input logic       [                    K_W-1:0]                pi_index,
    input logic       [                   PI_W-1:0]                pi_value,
    input logic                                                    target_rate0,
    input logic                                                    target_leaf,
    input logic                                                    target_rate1,

    // Code tables and channel buffer
    input logic                           code_valid,
    input logic                           code_done,
    input logic [     K_W-1:0]            k_len,
    input logic                           chan_full,
    input logic                           chan_re,
    input logic                           chan_release,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_a,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_b,

    // Walk and the waits it makes
    input logic [            3:0] walk_state,
    input logic [    STAGE_W-1:0] node_stage,
    input logic [     NODE_W-1:0] node_index,
    input logic [LIST_SIZE_W-1:0] list_size,
    input logic                   settle,
    input logic [            2:0] fork_step,
    input logic [            2:0] fork_total,
    input logic [            3:0] bit_index,
    input logic [            1:0] pending,
    input logic                   leaf_result,
    input logic                   rate1_result,
    input logic                   fork_ready,
    input logic                   ranking,
    input logic                   assigning,
    input logic                   outcome_valid,
    input logic                   outcome_ready,

    // Stall terms and path-side copies
    input logic                   post_valid,
    input logic                   final_rate0,
    input logic                   walk_released,
    input logic                   room,
    input logic                   walk_over,
    input logic                   node_rate0,
    input logic                   node_leaf,
    input logic                   node_rate1,
    input logic [LIST_SIZE_W-1:0] path_list_size,
    input logic [      L_MAX-1:0] path_live,
    input logic                   op_g,
    input logic [ROW_INDEX_W-1:0] op_row
);

  localparam int LANE_INDEX_W = (L_MAX > 1) ? $clog2(L_MAX) : 1;

  // ==========================================================================
  // Reference counts
  // ==========================================================================
  // The count of a (bank, stage, kind) is the number of live lanes whose
  // pointer selects that bank.

  function automatic int llr_count(input int owner, input int stage);
    int count = 0;
    for (int lane = 0; lane < L_MAX; lane++) begin
      if (live[lane] && (int'(llr_pointer[lane][stage]) == owner)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic logic [L_MAX-1:0][LANE_W-1:0] column(input logic [STAGE_W-1:0] stage);
    for (int lane = 0; lane < L_MAX; lane++) begin
      column[lane] = llr_pointer[lane][stage];
    end
  endfunction

  function automatic int psum_count(input int owner, input int stage);
    int count = 0;
    for (int lane = 0; lane < L_MAX; lane++) begin
      if (live[lane] && (int'(psum_pointer[lane][stage]) == owner)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Flop stages are written in the execute cycle and macro rows one cycle
  // later, both with the pointers of the written stage moved at issue.
  logic                           late_seen;
  logic [STAGE_W-1:0]             late_stage;
  logic [  L_MAX-1:0]             late_live;
  logic [  L_MAX-1:0][LANE_W-1:0] late_pointer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_seen <= 1'b0;
    end else begin
      late_seen <= exec_valid && exec_macro_out;
    end
  end

  always_ff @(posedge clk) begin
    late_stage <= exec_stage;
    late_live  <= live;
    for (int lane = 0; lane < L_MAX; lane++) begin
      late_pointer[lane] <= llr_pointer[lane][exec_stage];
    end
  end

  for (genvar owner = 0; owner < L_MAX; owner++) begin : g_llr_rows
    a_llr_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        (|bank_we[owner]) |-> late_seen && (llr_count(
        owner, int'(late_stage)
    ) == 1))
    else
      $error(
          "LLR stage %0d of bank %0d written with %0d references",
          late_stage,
          owner,
          llr_count(
              owner, int'(late_stage)
          )
      );

    a_flop_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        exec_valid && exec_flops_out && live[owner] |-> llr_count(
        owner, int'(exec_stage)
    ) == 1)
    else
      $error(
          "LLR stage %0d of lane %0d written with %0d references",
          exec_stage,
          owner,
          llr_count(
              owner, int'(exec_stage)
          )
      );
  end

  // Nothing may move a lane or a pointer of the written stage between the
  // execute cycle and the macro write, or the row could land in a shared bank.
  // A rate-0 left child issues the right g of the same stage in that cycle,
  // but its pointer move finds every pointer already at its own bank.
  a_late_write_no_remap :
  assert property (@(posedge clk) disable iff (!rst_n)
      exec_valid && exec_macro_out |-> !remap_valid && !start);

  a_late_write_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      late_seen |-> (live == late_live) && (late_pointer == column(
      late_stage
  )));

  // The read claim covers every issued macro read and nothing else. It may
  // stand in a cycle whose last row is held back for request room.
  a_claim_covers_read :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && issue_macro |-> bank_re);

  a_claim_for_macro_input :
  assert property (@(posedge clk) disable iff (!rst_n) bank_re |-> issue_macro);

  // The late bypass is taken exactly when a read issued in the write cycle
  // hits the written row in the same half, and never with the other bypass.
  logic [L_MAX-1:0][1:0] late_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_hit <= '0;
    end else begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        for (int half = 0; half < 2; half++) begin
          late_hit[lane][half] <= issue_valid && bank_re && bank_we[lane][half]
                               && (bank_raddr == bank_waddr);
        end
      end
    end
  end

  for (genvar owner = 0; owner < L_MAX; owner++) begin : g_late_bypass
    a_late_bypass_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (exec_valid && exec_late_a[owner]) == late_hit[owner][0]);

    a_late_bypass_b :
    assert property (@(posedge clk) disable iff (!rst_n)
        (exec_valid && exec_late_b[owner]) == late_hit[owner][1]);

    a_one_bypass :
    assert property (@(posedge clk) disable iff (!rst_n)
        exec_valid |-> !(exec_bypass_a[owner] && exec_late_a[owner])
                    && !(exec_bypass_b[owner] && exec_late_b[owner]));
  end

  // Partial sums and their pointers change at the same edge, so the count is
  // taken right after it.
  logic               combine_seen;
  logic [STAGE_W-1:0] combine_stage_seen;
  logic [  L_MAX-1:0] combine_lanes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      combine_seen <= 1'b0;
    end else begin
      combine_seen       <= combine_valid;
      combine_stage_seen <= combine_top;
      combine_lanes      <= live;
    end
  end

  for (genvar owner = 0; owner < L_MAX; owner++) begin : g_psum_rows
    a_psum_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        combine_seen && combine_lanes[owner]
        |-> psum_count(
        owner, int'(combine_stage_seen)
    ) == 1)
    else
      $error(
          "partial sums of stage %0d in bank %0d written with %0d references",
          combine_stage_seen,
          owner,
          psum_count(
              owner, int'(combine_stage_seen)
          )
      );
  end

  // A written row belongs to the writing lane, so its own pointer must
  // select its bank as well as the count being one.
  logic [L_MAX-1:0] late_own;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      late_own[lane] <= live[lane] && (llr_pointer[lane][exec_stage] == LANE_W'(lane));
    end
  end

  for (genvar owner = 0; owner < L_MAX; owner++) begin : g_own_pointer
    a_llr_write_own_pointer :
    assert property (@(posedge clk) disable iff (!rst_n)
        (|bank_we[owner]) |-> live[owner]
                              && (llr_pointer[owner][late_stage] == LANE_W'(owner))
                              && late_own[owner]);

    a_flop_write_own_pointer :
    assert property (@(posedge clk) disable iff (!rst_n)
        exec_valid && exec_flops_out && live[owner]
        |-> llr_pointer[owner][exec_stage] == LANE_W'(owner));

    a_psum_write_own_pointer :
    assert property (@(posedge clk) disable iff (!rst_n)
        combine_seen && combine_lanes[owner]
        |-> psum_pointer[owner][combine_stage_seen] == LANE_W'(owner));

    // Partial sums move only on a combine, and only in its top stage
    a_psum_only_on_combine :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(combine_valid && live[owner]) |=> $stable(
        psum[owner]
    ));

    a_psum_only_top_stage :
    assert property (@(posedge clk) disable iff (!rst_n)
        combine_valid && live[owner] |=> (psum[owner] & ~$past(
        psum_top_mask
    )) == ($past(
        psum[owner]
    ) & ~$past(
        psum_top_mask
    )));
  end

  // ==========================================================================
  // Issue stream and selection outcome
  // ==========================================================================
  // The rows of an operation share one stage and the first opens with
  // issue_first. A decode starts and a selection lands only with no row in
  // flight and no macro write still to come.

  logic               in_op;
  logic [STAGE_W-1:0] op_stage;
  logic [        1:0] issued;
  logic               quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_op  <= 1'b0;
      issued <= '0;
    end else begin
      issued <= {issued[0], issue_valid};
      if (issue_valid) begin
        in_op <= !issue_last;
      end
    end
    if (issue_valid && issue_first) begin
      op_stage <= issue_stage;
    end
  end

  assign quiet = !in_op && !issue_valid && (issued == '0);

  a_issue_below_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> issue_stage < STAGE_W'(n_log2));

  a_issue_one_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && in_op |-> issue_stage == op_stage);

  a_issue_opens_first :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && !in_op |-> issue_first);

  a_combine_below_root :
  assert property (@(posedge clk) disable iff (!rst_n)
      combine_valid |-> (combine_top < STAGE_W'(n_log2)) && (combine_stage <= combine_top));

  a_remap_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      start || remap_valid |-> quiet && !combine_valid);

  a_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !remap_valid);

  for (genvar lane = 0; lane < L_MAX; lane++) begin : g_remap
    a_remap_parent_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        remap_valid |-> int'(remap_parent[lane]) < L_MAX);

    a_remap_parent_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        remap_valid && remap_live[lane] |-> live[LANE_INDEX_W'(remap_parent[lane])]);
  end

  // ==========================================================================
  // Decide handshake
  // ==========================================================================

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && !decide_ready
      |=> decide_valid && $stable(
      decide_op
  ) && $stable(
      decide_pi
  ) && $stable(
      decide_llr
  ) && $stable(
      decide_penalty
  ) && $stable(
      decide_bits
  ));

  logic outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (decide_valid && decide_ready
                 && ((decide_op == DEC_INFO) || (decide_op == DEC_FORK))) begin
      outstanding <= 1'b1;
    end else if (resp_valid) begin
      outstanding <= 1'b0;
    end
  end

  a_no_request_while_selecting :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> !decide_valid);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> outstanding);

  // ==========================================================================
  // Request queue
  // ==========================================================================

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {walk_push, rate0_push, info_push}
  ));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_store |-> queue_count < ($clog2(
      REQUEST_DEPTH + 1
  ))'(REQUEST_DEPTH));

  a_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {target_rate0, target_leaf, target_rate1}
  ));

  // Every information index is visited once in a decode that was not stopped.
  logic stopped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= 1'b0;
    end else if (decide_valid && decide_ready && (decide_op == DEC_START)) begin
      stopped <= 1'b0;
    end else if (resp_valid && resp_stop) begin
      stopped <= 1'b1;
    end
  end

  a_all_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && decide_ready && (decide_op == DEC_END) && !stopped
      |-> info_next == k_len + K_W'(1));

  // The interleaver lookup is exact only below K, and the sequencer holds the
  // value of the index after the last leaf it served. Each lookup it loads is
  // kept here with its index, and a leaf or rate-1 bit must take that value
  // from an index below K.
  logic [ K_W-1:0] held_pi_index;
  logic [PI_W-1:0] held_pi_value;

  // Index 0 is on the port only in the sequencer's prep cycle, which loads the
  // first value, and between reset and the first decode. The prep state is not
  // bound instead, because a bound reference to the sequencer's enum makes the
  // L_MAX = 2 build of Verilator 5.052 crash.
  always_ff @(posedge clk) begin
    if (pi_load || (pi_index == '0)) begin
      held_pi_index <= pi_index;
      held_pi_value <= pi_value;
    end
  end

  a_pi_index_below_k :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_push && ((request_op == DEC_INFO) || (request_op == DEC_BIT))
      |-> (request_pi == held_pi_value) && (held_pi_index < k_len))
  else
    $error(
        "Pi %0d taken, looked up as %0d at index %0d with K = %0d",
        request_pi,
        held_pi_value,
        held_pi_index,
        k_len
    );

  // ==========================================================================
  // Walk waits
  // ==========================================================================
  // A request is queued only behind an outcome that the result builder held,
  // and only until the queue drains. While no outcome is held, every wait of
  // the walk has a fixed length, which the progress proof relies on.

  // Walk states, in the order of the sequencer's enumeration
  localparam logic [3:0] WALK_START = 4'd2;
  localparam logic [3:0] WALK_ARRIVE = 4'd4;
  localparam logic [3:0] WALK_LEAF = 4'd5;
  localparam logic [3:0] WALK_RATE1_SETTLE = 4'd6;
  localparam logic [3:0] WALK_FORK = 4'd7;
  localparam logic [3:0] WALK_FORK_WAIT = 4'd8;
  localparam logic [3:0] WALK_BITS = 4'd9;
  localparam logic [3:0] WALK_COMPLETE = 4'd10;
  localparam logic [3:0] WALK_END = 4'd12;

  logic selecting;
  logic in_rate1;
  logic in_walk;
  logic backlog;
  logic [LIST_SIZE_W:0] fork_limit;

  assign selecting = ranking || assigning;
  assign in_rate1  = (walk_state >= WALK_RATE1_SETTLE) && (walk_state <= WALK_BITS);
  assign in_walk   = (walk_state >= WALK_ARRIVE) && (walk_state <= WALK_COMPLETE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog <= 1'b0;
    end else if (outcome_valid && !outcome_ready) begin
      backlog <= 1'b1;
    end else if ((queue_count == '0) && !outcome_valid) begin
      backlog <= 1'b0;
    end
  end

  always_comb begin
    fork_limit = (LIST_SIZE_W + 1)'(list_size) - (LIST_SIZE_W + 1)'(1);
    if (fork_limit > (LIST_SIZE_W + 1)'(1 << node_stage)) begin
      fork_limit = (LIST_SIZE_W + 1)'(1 << node_stage);
    end
  end

  // Queue and outcome
  a_no_push_while_selecting :
  assert property (@(posedge clk) disable iff (!rst_n)
      selecting |-> !(walk_push || rate0_push || info_push));

  a_queue_behind_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_count != '0) |-> backlog);

  // Every decode waits at a parity leaf for its answer, which drains the queue.
  a_end_queue_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state == WALK_END) |-> queue_count == '0);

  a_outcome_held_past_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && (walk_state != WALK_END) |-> backlog);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state <= WALK_START) |-> !selecting && !resp_valid && (pending == '0));

  // Selections against the walk
  a_selection_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
      selecting || resp_valid |-> (walk_state == WALK_LEAF) || (walk_state == WALK_FORK_WAIT));

  a_leaf_result_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_result |-> walk_state == WALK_LEAF);

  a_leaf_one_selection :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state == WALK_LEAF) && (queue_count == '0)
      |-> $onehot(
      {leaf_result, ranking, assigning, resp_valid}
  ));

  a_fork_one_selection :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state == WALK_FORK_WAIT) && (queue_count == '0)
      |-> $onehot(
      {ranking, assigning, resp_valid}
  ));

  // Rate-1 node
  a_rate1_result_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
      rate1_result |-> (walk_state == WALK_RATE1_SETTLE) && !settle);

  a_fork_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_state == WALK_FORK) |-> fork_ready);

  a_fork_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state == WALK_FORK) |-> 32'(queue_count) < REQUEST_DEPTH);

  a_rate1_no_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state >= WALK_FORK) && (walk_state <= WALK_BITS) |-> pending == '0);

  a_rate1_fork_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_rate1 |-> (node_stage != '0) && ((LIST_SIZE_W + 1)'(fork_total) == fork_limit)
                   && (fork_step <= fork_total));

  a_rate1_fork_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state == WALK_FORK) || (walk_state == WALK_FORK_WAIT) |-> fork_step < fork_total);

  a_rate1_bit_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_rate1 |-> (walk_state == WALK_BITS) ? (5'(bit_index) < (5'(1) << node_stage))
                                              : (bit_index == '0));

  a_node_in_tree :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_walk |-> (node_stage < STAGE_W'(n_log2))
                  && (10'(node_index) < (10'(1) << (n_log2 - N_LOG2_W'(node_stage)))));

  // Wait lengths with no outcome held
  a_leaf_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      target_leaf && !backlog |-> ##5 (walk_state >= WALK_COMPLETE));

  a_settle_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      target_rate1 |-> ##3 ((walk_state == WALK_FORK) || (walk_state == WALK_BITS)));

  a_fork_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state == WALK_FORK) && !backlog
      |-> ##1 (walk_state == WALK_FORK_WAIT) ##2 (walk_state == WALK_FORK_WAIT)
          ##1 (walk_state != WALK_FORK_WAIT));

  a_bits_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state == WALK_BITS) && !backlog |-> walk_push);

  // ==========================================================================
  // Walk behind a held outcome
  // ==========================================================================
  // A decode is opened when the path unit takes its DEC_START. Before that
  // the request sits at the queue head behind the previous outcome. A stall
  // is a cycle in which the walk waits only for the queue. Wait lengths here
  // count the cycles that are not stalls, and the stalls outside a held
  // outcome are limited by what the backlog holds.

  localparam int SLOT_W = $clog2(REQUEST_DEPTH);
  localparam int QUEUE_W = $clog2(REQUEST_DEPTH + 1);
  localparam logic [3:0] WALK_ISSUE = 4'd3;
  localparam logic [3:0] WALK_FINISH = 4'd11;
  localparam int EXCESS_MAX = REQUEST_DEPTH + 2;

  // Request at each queue position, counted from the head
  decide_op_e [REQUEST_DEPTH-1:0] queued_op;

  for (genvar position = 0; position < REQUEST_DEPTH; position++) begin : g_queued_op
    assign queued_op[position] = decide_op_e'(queue[queue_head+SLOT_W'(position)][REQUEST_W-1-:3]);
  end

  logic       held;
  logic       decoding;
  logic       opened;
  logic       start_taken;
  logic       info_queued;
  logic       wants_issue;
  logic       walk_room;
  logic       stall;
  decide_op_e last_op;

  assign held = outcome_valid && !outcome_ready;
  assign start_taken = decide_valid && decide_ready && (decide_op == DEC_START);
  assign info_queued = (walk_state == WALK_LEAF) && !leaf_result && (queue_count != '0);
  assign last_op = queued_op[SLOT_W'(queue_count-QUEUE_W'(1))];
  assign walk_room = (pending == '0) && (queue_count < QUEUE_W'(REQUEST_DEPTH));
  assign wants_issue = (walk_state == WALK_ISSUE)
                    || ((walk_state == WALK_ARRIVE) && !node_leaf && !node_rate1
                        && !(node_rate0 && walk_over))
                    || ((walk_state == WALK_COMPLETE) && !walk_over);

  always_comb begin
    stall = 1'b0;
    if (decoding) begin
      case (walk_state)
        WALK_LEAF:      stall = info_queued;
        WALK_FORK_WAIT: stall = (queue_count != '0);
        WALK_FORK:      stall = !walk_room;
        WALK_BITS:      stall = !walk_room;
        WALK_FINISH:    stall = walk_released && (pending == '0) && !walk_room;
        WALK_END:       stall = (queue_count != '0);
        default:        stall = wants_issue && issue_last && !room;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding <= 1'b0;
      opened   <= 1'b0;
    end else begin
      if (start) begin
        decoding <= 1'b1;
      end else if (code_done) begin
        decoding <= 1'b0;
      end
      if (start_taken) begin
        opened <= 1'b1;
      end else if (start) begin
        opened <= 1'b0;
      end
    end
  end

  // Stall-free cycles at a leaf, at a fork step and in the finish
  logic [      3:0] leaf_time;
  logic [      3:0] fork_time;
  logic [      3:0] finish_time;
  logic [QUEUE_W:0] excess;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_time   <= '0;
      fork_time   <= '0;
      finish_time <= '0;
      excess      <= '0;
    end else begin
      if (target_leaf) begin
        leaf_time <= 4'd1;
      end else if ((walk_state == WALK_LEAF) && !stall && (leaf_time != '1)) begin
        leaf_time <= leaf_time + 4'd1;
      end
      if ((walk_state == WALK_FORK) && walk_push) begin
        fork_time <= 4'd1;
      end else if ((walk_state == WALK_FORK_WAIT) && !stall && (fork_time != '1)) begin
        fork_time <= fork_time + 4'd1;
      end
      if (walk_state != WALK_FINISH) begin
        finish_time <= '0;
      end else if (!stall && (finish_time != '1)) begin
        finish_time <= finish_time + 4'd1;
      end
      if (start) begin
        excess <= '0;
      end else if (stall && !held && (excess != '1)) begin
        excess <= excess + (QUEUE_W + 1)'(1);
      end
    end
  end

  // Queue shape
  a_queue_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (QUEUE_W + 2)'(queue_count) + (QUEUE_W + 2)'(pending) <= (QUEUE_W + 2)'(REQUEST_DEPTH));

  a_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_tail == SLOT_W'(queue_head + SLOT_W'(queue_count)));

  a_queue_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state <= WALK_START) || selecting || resp_valid |-> queue_count == '0);

  for (genvar position = 0; position < REQUEST_DEPTH; position++) begin : g_queue_order
    a_queue_start_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        (QUEUE_W'(position) < queue_count) && (queued_op[position] == DEC_START)
        |-> (position == 0) && decoding && !opened);

    a_queue_wait_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        (QUEUE_W'(position) < queue_count)
        && ((queued_op[position] == DEC_INFO) || (queued_op[position] == DEC_FORK)
            || (queued_op[position] == DEC_END))
        |-> QUEUE_W'(position + 1) == queue_count);
  end

  a_queue_last_info :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_count != '0) |-> ((last_op == DEC_INFO) == info_queued)
                              && ((last_op == DEC_FORK) == (walk_state == WALK_FORK_WAIT))
                              && ((last_op == DEC_END) == (walk_state == WALK_END)));

  // Opening of a decode
  a_unopened_start_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding && !opened |-> (queue_count != '0) && (queued_op[0] == DEC_START)
                              && !selecting && !resp_valid && (live == L_MAX'(1)));

  a_opened_path_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding && opened |-> (path_list_size == list_size)
                             && (resp_valid || (path_live == live)));

  a_own_outcome_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && decoding && opened |-> (walk_state == WALK_END) && (queue_count == '0));

  a_prior_outcome_backlog :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && !(decoding && opened) |-> backlog);

  a_issue_from_root :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |=> (walk_state == WALK_ISSUE) && (pending == '0) && !exec_valid && !post_valid
                && (queue_count == QUEUE_W'(!opened)));

  // Rows of the root's f and g
  a_root_f_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding && (walk_state == WALK_ISSUE) && (node_stage == STAGE_W'(n_log2)) && !op_g
      |-> (pending == '0) && (queue_count == QUEUE_W'(!opened)) && (in_op == (op_row != '0)));

  a_root_g_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding && (walk_state == WALK_ISSUE) && (node_stage == STAGE_W'(n_log2)) && op_g
      |-> in_op && (op_row != '0));

  // Waits counted without stalls
  a_leaf_queued_selection :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_state == WALK_LEAF) |-> $onehot(
      {leaf_result, ranking, assigning, resp_valid, info_queued}
  ));

  a_fork_queued_selection :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_state == WALK_FORK_WAIT) |-> $onehot(
      {ranking, assigning, resp_valid, queue_count != '0}
  ));

  a_leaf_stall_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state == WALK_LEAF)
      |-> leaf_time == (leaf_result ? 4'd1 : (ranking || info_queued) ? 4'd2
                        : assigning ? 4'd3 : 4'd4));

  a_fork_stall_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state == WALK_FORK_WAIT)
      |-> fork_time == ((ranking || (queue_count != '0)) ? 4'd1 : assigning ? 4'd2 : 4'd3));

  a_finish_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_state == WALK_FINISH) |-> !exec_valid && (finish_time <= 4'd4)
                                      && (!final_rate0 || (finish_time <= 4'd2))
                                      && (!post_valid || (finish_time == '0)));

  // Stalls outside a held outcome
  a_excess_before_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding && outcome_valid && !opened |-> excess == '0);

  a_excess_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding |-> (QUEUE_W + 3)'(excess)
                   + (backlog ? (QUEUE_W + 3)'(queue_count) + (QUEUE_W + 3)'(pending)
                                + (QUEUE_W + 3)'(2 * (outcome_valid && !opened)) : '0)
                   <= (QUEUE_W + 3)'(EXCESS_MAX));

  // ==========================================================================
  // Code tables and channel buffer
  // ==========================================================================

  a_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) code_done |-> code_valid);

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) chan_re |-> chan_full);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) chan_release |-> chan_full);

  // One release per decode, and always before its end
  logic released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released <= 1'b0;
    end else if (decide_valid && decide_ready && (decide_op == DEC_START)) begin
      released <= 1'b0;
    end else if (chan_release) begin
      released <= 1'b1;
    end
  end

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) chan_release |-> !released);

  a_release_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && decide_ready && (decide_op == DEC_END) |-> released || chan_release);

  // The elements take magnitudes in seven bits, so -128 must never arrive.
  logic read_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen <= 1'b0;
    end else begin
      read_seen <= chan_re;
    end
  end

  for (genvar element = 0; element < ROW_LLRS; element++) begin : g_range
    a_channel_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_seen |-> (chan_rdata_a[element] != 8'h80) && (chan_rdata_b[element] != 8'h80));
  end

endmodule

bind hfs_scl_core hfs_core_checker #(
    .L_MAX(L_MAX)
) u_core_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .live          (live),
    .llr_pointer   (u_datapath.llr_pointer),
    .psum_pointer  (u_psum_network.pointer),
    .exec_valid    (u_datapath.exec_valid),
    .exec_macro_out(u_datapath.exec_macro_out),
    .exec_flops_out(u_datapath.exec_flops_out),
    .exec_stage    (u_datapath.exec_stage),
    .remap_valid   (remap_valid),
    .start         (start),
    .combine_valid (combine_valid),
    .combine_stage (combine_stage),
    .combine_top   (combine_top),
    .n_log2        (n_log2),
    .issue_first   (issue_first),
    .issue_last    (issue_last),
    .issue_stage   (issue_stage),
    .remap_parent  (remap_parent),
    .remap_live    (decide.live),
    .psum          (u_psum_network.psum),
    .psum_top_mask (u_psum_network.top_mask),
    .issue_valid   (issue_valid),
    .issue_macro   (u_datapath.in_macro),
    .bank_re       (bank.re),
    .bank_raddr    (bank.raddr),
    .bank_we       (bank.we),
    .bank_waddr    (bank.waddr),
    .exec_bypass_a (u_datapath.exec_bypass_a),
    .exec_bypass_b (u_datapath.exec_bypass_b),
    .exec_late_a   (u_datapath.exec_late_a),
    .exec_late_b   (u_datapath.exec_late_b),
    .decide_valid  (decide.valid),
    .decide_ready  (decide.ready),
    .decide_op     (decide.op),
    .decide_pi     (decide.pi),
    .decide_llr    (decide.llr),
    .decide_penalty(decide.penalty),
    .decide_bits   (decide.bits),
    .resp_valid    (decide.resp_valid),
    .resp_stop     (decide.stop),
    .walk_push     (u_sequencer.walk_push),
    .rate0_push    (rate0_push),
    .info_push     (info_push),
    .queue_store   (u_sequencer.store),
    .queue_count   (u_sequencer.queue_count),
    .queue_head    (u_sequencer.queue_head),
    .queue_tail    (u_sequencer.queue_tail),
    .queue         (u_sequencer.queue),
    .info_next     (u_sequencer.info_next),
    .request_push  (u_sequencer.push),
    .request_op    (u_sequencer.push_request.op),
    .request_pi    (u_sequencer.push_request.pi),
    .pi_load       (u_sequencer.consume_pi),
    .pi_index      (code.info_index),
    .pi_value      (code.pi),
    .target_rate0  (target_rate0),
    .target_leaf   (target_leaf),
    .target_rate1  (target_rate1),
    .code_valid    (code.valid),
    .code_done     (code.done),
    .k_len         (code.hyp.k_len),
    .chan_full     (chan.full),
    .chan_re       (chan.re),
    .chan_release  (chan.release_buf),
    .chan_rdata_a  (chan.rdata_a),
    .chan_rdata_b  (chan.rdata_b),
    .walk_state    (u_sequencer.state),
    .node_stage    (u_sequencer.node_stage),
    .node_index    (u_sequencer.node_index),
    .list_size     (u_sequencer.list_size),
    .settle        (u_sequencer.settle),
    .fork_step     (u_sequencer.fork_step),
    .fork_total    (u_sequencer.fork_total),
    .bit_index     (u_sequencer.bit_index),
    .pending       (pending),
    .leaf_result   (u_datapath.post_leaf),
    .rate1_result  (u_datapath.post_rate1),
    .fork_ready    (fork_ready),
    .ranking       (u_path_unit.u_path_prune.rank_valid),
    .assigning     (u_path_unit.u_path_prune.assign_valid),
    .outcome_valid (outcome.valid),
    .outcome_ready (outcome.ready),
    .post_valid    (u_datapath.post_valid),
    .final_rate0   (u_datapath.final_rate0),
    .walk_released (u_sequencer.released),
    .room          (u_sequencer.room),
    .walk_over     (u_sequencer.walk_over),
    .node_rate0    (u_sequencer.node_rate0),
    .node_leaf     (u_sequencer.node_leaf),
    .node_rate1    (u_sequencer.node_rate1),
    .path_list_size(u_path_unit.list_size),
    .path_live     (u_path_unit.live),
    .op_g          (u_sequencer.op_g),
    .op_row        (u_sequencer.op_row)
);
