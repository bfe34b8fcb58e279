// ----------------------------------------------------------------------------
// hfs_search_scheduler_checker.sv : job, hold, record order and scan assertions
// ----------------------------------------------------------------------------

module hfs_search_scheduler_checker
  import hfs_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start,
    input logic                       busy,
    input job_mode_e                  mode,
    input logic      [  BUDGET_W-1:0] budget,
    input logic                       job_done,
    input logic                       take,
    input logic                       hold,
    input logic                       loaded,
    input logic      [DESC_IDX_W-1:0] count,
    input logic                       code_valid,
    input logic                       code_ready,
    input hyp_t                       code_hyp,
    input logic                       rate_valid,
    input logic                       rate_ready,
    input hyp_t                       rate_hyp,
    input logic                       cmd_valid,
    input logic                       cmd_ready,
    input rec_cmd_t                   cmd,
    input logic                       drained,
    input logic                       inc_decoded,

    // Scheduler state
    input logic  [            1:0] job_state,
    input logic                    pbch,
    input logic                    pbch_ok,
    input logic  [CCE_COUNT_W-1:0] cce_count,
    input desc_t [QUEUE_DEPTH-1:0] entries,
    input logic  [QUEUE_DEPTH-1:0] valid,
    input logic  [QUEUE_DEPTH-1:0] valid_next,
    input logic  [            1:0] issue_state,
    input logic  [ DESC_IDX_W-1:0] issue_pos,
    input logic  [QUEUE_DEPTH-1:0] issue_covered,
    input logic  [ DESC_IDX_W-1:0] issued,
    input logic  [QUEUE_DEPTH-1:0] issue_members,
    input desc_t                   issue_desc,
    input logic  [            1:0] record_state,
    input logic  [ DESC_IDX_W-1:0] record_pos,
    input logic  [QUEUE_DEPTH-1:0] record_covered,
    input logic  [ DESC_IDX_W-1:0] placed,
    input logic  [QUEUE_DEPTH-1:0] pending
);

  // ==========================================================================
  // Job bookkeeping
  // ==========================================================================

  logic                                   pbch_job_q;
  logic [QUEUE_DEPTH-1:0]                 seen_q;
  logic [ DESC_IDX_W-1:0]                 hypotheses_q;
  logic [   DESC_IDX_W:0]                 code_issued_q;
  logic [   DESC_IDX_W:0]                 rate_issued_q;
  logic [QUEUE_DEPTH-1:0]                 expected;
  logic [   DESC_IDX_W:0]                 groups_q;
  logic [QUEUE_DEPTH-1:0][DESC_IDX_W-1:0] issued_tags_q;
  logic [QUEUE_DEPTH-1:0][DESC_IDX_W-1:0] group_tags_q;
  logic                                   cmd_fire;
  logic                                   group_closed;
  logic                                   code_fire;
  logic                                   rate_fire;

  assign cmd_fire = cmd_valid && cmd_ready;
  assign group_closed = cmd_fire && (cmd.kind == CMD_MEMBER) && cmd.last_member;
  assign code_fire = code_valid && code_ready;
  assign rate_fire = rate_valid && rate_ready;
  assign expected = pbch_job_q ? QUEUE_DEPTH'(1) : ~({QUEUE_DEPTH{1'b1}} << count);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      pbch_job_q    <= start && (mode == MODE_PBCH);
      seen_q        <= '0;
      hypotheses_q  <= '0;
      code_issued_q <= '0;
      rate_issued_q <= '0;
      groups_q      <= '0;
      issued_tags_q <= '0;
      group_tags_q  <= '0;
    end else begin
      if (code_fire && (code_issued_q < (DESC_IDX_W + 1)'(QUEUE_DEPTH))) begin
        issued_tags_q[code_issued_q[DESC_IDX_W-1:0]] <= code_hyp.tag;
      end
      if (group_closed && (groups_q < (DESC_IDX_W + 1)'(QUEUE_DEPTH))) begin
        group_tags_q[groups_q[DESC_IDX_W-1:0]] <= cmd.first_member;
        groups_q <= groups_q + 1'b1;
      end
      if (cmd_fire) begin
        seen_q[cmd.index] <= 1'b1;
      end
      if (inc_decoded) begin
        hypotheses_q <= hypotheses_q + 1'b1;
      end
      code_issued_q <= code_issued_q + (DESC_IDX_W + 1)'(code_fire);
      rate_issued_q <= rate_issued_q + (DESC_IDX_W + 1)'(rate_fire);
    end
  end

  // ==========================================================================
  // Job sequence and buffer hold
  // ==========================================================================

  a_done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |=> !job_done);

  a_done_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> busy);

  a_done_when_drained :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> drained);

  a_take_when_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> busy && loaded && !hold);

  a_take_sets_hold :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> hold);

  a_hold_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) hold && !job_done |=> hold);

  a_done_releases_hold :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |=> !hold);

  a_hold_only_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) !hold && !take |=> !hold);

  a_hold_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> busy);

  a_nothing_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> !code_valid && !rate_valid && !cmd_valid && !take);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_code_hyp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_valid && !code_ready |=> code_valid && $stable(
      code_hyp
  ));

  a_rate_hyp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rate_valid && !rate_ready |=> rate_valid && $stable(
      rate_hyp
  ));

  // Both consumers see the same hypotheses in the same order.
  a_hyp_streams_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (code_issued_q <= rate_issued_q + 1'b1) && (rate_issued_q <= code_issued_q + 1'b1));

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));

  // ==========================================================================
  // Records and budget
  // ==========================================================================

  a_one_record_per_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> !seen_q[cmd.index]);

  a_record_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> expected[cmd.index]);

  a_every_descriptor_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> seen_q == expected);

  a_pbch_record_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> cmd.pbch == pbch_job_q);

  // Only a decoded member closes a hypothesis.
  a_last_member_only_on_members :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd.last_member |-> cmd.kind == CMD_MEMBER);

  a_budget_respected :
  assert property (@(posedge clk) disable iff (!rst_n)
      inc_decoded && !pbch_job_q |-> hypotheses_q < budget);

  a_hyp_mode_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid |-> code_hyp.pbch == pbch_job_q);

  // The n-th hypothesis issued is the n-th one whose records are closed.
  a_records_follow_hypotheses :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done |-> (groups_q == code_issued_q) && (group_tags_q == issued_tags_q));

  // ==========================================================================
  // Record and hypothesis trackers
  // ==========================================================================

  logic                   any_record_q;
  logic [ DESC_IDX_W-1:0] last_position_q;
  logic [ DESC_IDX_W-1:0] last_index_q;
  logic                   skipped_q;
  logic [QUEUE_DEPTH-1:0] tag_set_q;
  logic [QUEUE_DEPTH-1:0] group_set_q;
  logic [ DESC_IDX_W-1:0] last_tag_q;
  logic                   code_ahead_q;
  logic                   rate_ahead_q;
  logic [ DESC_IDX_W-1:0] code_tag_q;
  logic [ DESC_IDX_W-1:0] rate_tag_q;
  logic                   willing_q;
  logic                   cmd_fired_q;
  logic [ DESC_IDX_W+1:0] since_take_q;
  logic [ DESC_IDX_W+1:0] job_bound;

  assign job_bound = (DESC_IDX_W + 2)'(4 * 32'(count) + 8);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      any_record_q    <= 1'b0;
      last_position_q <= '0;
      last_index_q    <= '0;
      skipped_q       <= 1'b0;
      tag_set_q       <= '0;
      group_set_q     <= '0;
      last_tag_q      <= '0;
    end else begin
      if (cmd_fire) begin
        any_record_q    <= 1'b1;
        last_position_q <= cmd.first_member;
        last_index_q    <= cmd.index;
        if (cmd.kind == CMD_MEMBER) begin
          group_set_q[cmd.first_member] <= 1'b1;
        end
        if (cmd.kind == CMD_SKIPPED) begin
          skipped_q <= 1'b1;
        end
      end
      if (code_fire) begin
        tag_set_q[code_hyp.tag] <= 1'b1;
        last_tag_q              <= code_hyp.tag;
      end
    end
  end

  // A consumer that takes a hypothesis first keeps its tag until the other
  // one takes it too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_ahead_q <= 1'b0;
      rate_ahead_q <= 1'b0;
      code_tag_q   <= '0;
      rate_tag_q   <= '0;
    end else begin
      if (code_fire && !rate_fire && !rate_ahead_q) begin
        code_ahead_q <= 1'b1;
        code_tag_q   <= code_hyp.tag;
      end else if (rate_fire && code_ahead_q) begin
        code_ahead_q <= 1'b0;
      end
      if (rate_fire && !code_fire && !code_ahead_q) begin
        rate_ahead_q <= 1'b1;
        rate_tag_q   <= rate_hyp.tag;
      end else if (code_fire && rate_ahead_q) begin
        rate_ahead_q <= 1'b0;
      end
    end
  end

  // Willing means every consumer ready and the builder drained whenever it
  // can be, in every cycle since the take.
  always_ff @(posedge clk) begin
    cmd_fired_q <= rst_n && cmd_fire;
    if (!rst_n || take) begin
      willing_q    <= 1'b1;
      since_take_q <= '0;
    end else begin
      if (!code_ready || !rate_ready || !cmd_ready || (!drained && !cmd_fired_q)) begin
        willing_q <= 1'b0;
      end
      if (hold && !(&since_take_q)) begin
        since_take_q <= since_take_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Scan model
  // ==========================================================================
  // The rules of the specification, computed from the queue as the scheduler
  // classified it. A leader is the first member of its hypothesis, and the
  // rank of a position is the number of leaders before it. The emitted set
  // holds every descriptor whose record the record scan has ordered. The
  // invariants below are those that close the scheduler's induction proof.

  localparam logic [1:0] JOB_IDLE = 2'd0;
  localparam logic [1:0] JOB_RUN = 2'd2;
  localparam logic [1:0] JOB_FINISH = 2'd3;
  localparam logic [1:0] ISSUE_SCAN = 2'd0;
  localparam logic [1:0] ISSUE_LOAD = 2'd1;
  localparam logic [1:0] ISSUE_WAIT = 2'd2;
  localparam logic [1:0] ISSUE_DONE = 2'd3;
  localparam logic [1:0] RECORD_SCAN = 2'd0;
  localparam logic [1:0] RECORD_MEMBERS = 2'd1;
  localparam logic [1:0] RECORD_DONE = 2'd2;
  localparam int POTENTIAL_W = 8;

  logic [QUEUE_DEPTH-1:0][DESC_IDX_W-1:0] first_index;
  logic [QUEUE_DEPTH-1:0]                 leader;
  logic [QUEUE_DEPTH-1:0]                 decoded_leader;
  logic [QUEUE_DEPTH-1:0]                 decoded;
  logic [QUEUE_DEPTH-1:0][DESC_IDX_W-1:0] record_at;
  logic [ DESC_IDX_W-1:0]                 issue_rank;
  logic [ DESC_IDX_W-1:0]                 record_rank;
  logic [ DESC_IDX_W-1:0]                 hypotheses;
  logic [QUEUE_DEPTH-1:0]                 issue_group;
  logic [QUEUE_DEPTH-1:0]                 record_group;
  logic [QUEUE_DEPTH-1:0]                 seen_group;
  logic [QUEUE_DEPTH-1:0]                 issue_cover;
  logic [QUEUE_DEPTH-1:0]                 record_cover;
  logic [QUEUE_DEPTH-1:0]                 here;
  logic [QUEUE_DEPTH-1:0]                 emitted;
  logic [QUEUE_DEPTH-1:0]                 cmd_bit;
  logic [QUEUE_DEPTH-1:0]                 leaders_issued;
  logic [ DESC_IDX_W-1:0]                 emitted_count;
  logic                                   in_members;
  logic                                   pending_ordered;
  logic                                   cmd_last;
  logic                                   seen_last;
  logic                                   pending_below;
  logic [QUEUE_DEPTH-1:0][       A_W+9:0] key;

  assign in_members = record_state == RECORD_MEMBERS;

  // Leaders, ranks and the decoded hypotheses
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      key[i] = {entries[i].payload, entries[i].agg_level, entries[i].first_cce};
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      first_index[i] = DESC_IDX_W'(i);
      for (int j = i; j >= 0; j--) begin
        if (valid[i] && valid[j] && (key[j] == key[i])) begin
          first_index[i] = DESC_IDX_W'(j);
        end
      end
      leader[i] = valid[i] && (first_index[i] == DESC_IDX_W'(i));
    end

    hypotheses  = '0;
    issue_rank  = '0;
    record_rank = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      decoded_leader[i] = leader[i] && (hypotheses < DESC_IDX_W'(budget));
      hypotheses        = hypotheses + DESC_IDX_W'(leader[i]);
      if (DESC_IDX_W'(i) < issue_pos) begin
        issue_rank = issue_rank + DESC_IDX_W'(leader[i]);
      end
      if (DESC_IDX_W'(i) < record_pos) begin
        record_rank = record_rank + DESC_IDX_W'(decoded_leader[i]);
      end
    end

    seen_group = '0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      decoded[j] = valid[j] && decoded_leader[first_index[j]];
      record_at[j] = decoded[j] ? first_index[j] : DESC_IDX_W'(j);
      issue_group[j] = valid[j] && (first_index[j] == issue_pos);
      record_group[j] = valid[j] && (first_index[j] == record_pos);
      if (seen_q[j] && valid[j]) begin
        seen_group[first_index[j]] = 1'b1;
      end
    end
  end

  // Sets of both scans
  always_comb begin
    emitted_count = '0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      issue_cover[j] = valid[j] && (first_index[j] < issue_pos);
      leaders_issued[j] = leader[j] && (DESC_IDX_W'(j) < issue_pos)
          && !(code_valid && (DESC_IDX_W'(j) + 1'b1 == issue_pos));
      here[j] = in_members && record_group[j];
      record_cover[j] = (decoded[j] && (first_index[j] < record_pos)) || (here[j] && !pending[j]);
      if (pbch_job_q) begin
        emitted[j] = (j == 0) && (record_state == RECORD_DONE);
      end else begin
        emitted[j] = (DESC_IDX_W'(j) < count)
            && ((record_at[j] < record_pos) || (here[j] && !pending[j]));
      end
      cmd_bit[j]    = cmd_valid && (cmd.index == DESC_IDX_W'(j));
      emitted_count = emitted_count + DESC_IDX_W'(emitted[j]);
    end
  end

  // Members leave in index order, and the command and the last record taken
  // are the latest of their sets.
  always_comb begin
    pending_ordered = 1'b1;
    pending_below   = 1'b0;
    cmd_last        = 1'b1;
    seen_last       = 1'b1;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (here[j] && !pending[j] && pending_below) begin
        pending_ordered = 1'b0;
      end
      pending_below = pending_below || pending[j];
      if (emitted[j] && !((record_at[j] < cmd.first_member)
          || ((record_at[j] == cmd.first_member) && (DESC_IDX_W'(j) <= cmd.index)))) begin
        cmd_last = 1'b0;
      end
      if (seen_q[j] && !((record_at[j] < last_position_q)
          || ((record_at[j] == last_position_q) && (DESC_IDX_W'(j) <= last_index_q)))) begin
        seen_last = 1'b0;
      end
    end
  end

  // Cycles left to the end of the job while every consumer is ready, as a
  // potential that falls by at least one every cycle
  logic [POTENTIAL_W-1:0] issue_left;
  logic [POTENTIAL_W-1:0] record_left;
  logic [POTENTIAL_W-1:0] scan_left;
  logic [POTENTIAL_W-1:0] job_left;

  always_comb begin
    if (pbch_job_q) begin
      case (issue_state)
        ISSUE_SCAN: issue_left = (pbch_ok && (issued == '0)) ? 8'd3 : 8'd1;
        ISSUE_WAIT: issue_left = 8'd2;
        default:    issue_left = '0;
      endcase
      record_left = (record_state == RECORD_SCAN) ? 8'd2 : 8'(cmd_valid);
    end else begin
      case (issue_state)
        ISSUE_SCAN: issue_left = 8'd4 * 8'(count - issue_pos) + 8'd1;
        ISSUE_LOAD: issue_left = 8'd4 * 8'(count - issue_pos);
        ISSUE_WAIT: issue_left = 8'd4 * 8'(count - issue_pos) + 8'd2;
        default:    issue_left = '0;
      endcase
      case (record_state)
        RECORD_SCAN: record_left = 8'd2 * 8'(count - record_pos) + 8'(count - emitted_count) + 8'd1;
        RECORD_MEMBERS: record_left = 8'd2 * 8'(count - record_pos) + 8'(count - emitted_count);
        default: record_left = 8'(cmd_valid);
      endcase
    end
    scan_left = (issue_left > record_left) ? issue_left : record_left;
    case (job_state)
      JOB_RUN:    job_left = scan_left + 8'd2;
      JOB_FINISH: job_left = 8'd1;
      default:    job_left = '0;
    endcase
  end

  // ==========================================================================
  // Scan invariants
  // ==========================================================================

  // Job sequence
  a_record_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) record_state <= RECORD_DONE);

  a_busy_follows_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy == ((job_state != JOB_IDLE) || job_done));

  a_done_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> job_state == JOB_IDLE);

  a_hold_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold |-> (job_state == JOB_RUN) || (job_state == JOB_FINISH) || job_done);

  a_hold_queue_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold |-> (valid == valid_next) && (pbch == pbch_job_q)
      && (pbch_ok == (cce_count >= CCE_COUNT_W'(PBCH_CCES))));

  a_scans_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hold |-> (job_state != JOB_RUN) && (issue_state == ISSUE_DONE)
      && (record_state == RECORD_DONE) && !cmd_valid);

  a_mode_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> pbch_job_q == (mode == MODE_PBCH));

  a_finish_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_state == JOB_FINISH) |-> !cmd_valid && !cmd_fired_q && (issue_state == ISSUE_DONE)
      && (record_state == RECORD_DONE) && (hold || (!pbch_job_q && (count == '0))));

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done |-> (issue_state == ISSUE_DONE) && (record_state == RECORD_DONE) && !cmd_valid);

  a_nothing_before_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && !hold |-> (seen_q == '0) && !any_record_q && (code_issued_q == '0)
      && (tag_set_q == '0) && (group_set_q == '0) && !skipped_q);

  // Hypothesis handshakes
  a_pending_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_valid || rate_valid |-> hold && (issue_state == ISSUE_WAIT));

  a_consumer_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      (code_ahead_q == (rate_valid && !code_valid)) && (rate_ahead_q == (code_valid && !rate_valid))
      && (!code_ahead_q || (code_tag_q == code_hyp.tag))
      && (!rate_ahead_q || (rate_tag_q == code_hyp.tag)));

  a_issued_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold |-> code_issued_q == (DESC_IDX_W + 1)'(issued) - (DESC_IDX_W + 1)'(code_valid));

  // PBCH job
  a_pbch_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && pbch_job_q |-> (issue_pos == '0) && (issue_state != ISSUE_LOAD)
      && (record_state != RECORD_MEMBERS) && (issued <= DESC_IDX_W'(pbch_ok))
      && ((issue_state != ISSUE_WAIT) || ((issued == DESC_IDX_W'(1)) && (code_hyp.tag == '0)))
      && ((issue_state != ISSUE_DONE) || (issued == DESC_IDX_W'(pbch_ok))));

  a_pbch_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && pbch_job_q |-> (tag_set_q == QUEUE_DEPTH'(code_issued_q != '0))
      && (group_set_q == QUEUE_DEPTH'(pbch_ok && seen_q[0])) && !skipped_q
      && (!cmd_valid || ((cmd.index == '0) && (cmd.first_member == '0) && cmd.pbch
      && (cmd.kind == (pbch_ok ? CMD_MEMBER : CMD_INVALID)))));

  // Issue scan
  a_issue_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && !pbch_job_q |-> (issue_pos <= count) && (issue_covered == issue_cover)
      && (issued == issue_rank) && (issued <= DESC_IDX_W'(budget))
      && (tag_set_q == leaders_issued)
      && ((code_issued_q == '0) || (32'(last_tag_q) + 32'(code_valid) < 32'(issue_pos))));

  a_issue_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && !pbch_job_q && (issue_state == ISSUE_LOAD) |-> (issue_pos < count)
      && leader[issue_pos] && (issued < DESC_IDX_W'(budget)) && (issue_members == issue_group)
      && (issue_desc == entries[issue_pos]));

  a_issue_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && !pbch_job_q && (issue_state == ISSUE_WAIT) |-> (issue_pos != '0)
      && leader[issue_pos-1'b1] && (code_hyp.tag == issue_pos - 1'b1));

  a_issue_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && !pbch_job_q && (issue_state == ISSUE_DONE)
      |-> (issue_pos == count) || (issued == DESC_IDX_W'(budget)));

  // Record scan
  a_record_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && !pbch_job_q |-> (record_pos <= count) && (record_covered == record_cover)
      && (placed == record_rank + DESC_IDX_W'(in_members))
      && ((record_state != RECORD_DONE) || (record_pos == count))
      && (skipped_q == |(seen_q & valid & ~decoded))
      && (group_set_q == (decoded_leader & seen_group)));

  a_record_members :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && !pbch_job_q && in_members |-> (record_pos < count) && decoded_leader[record_pos]
      && (pending != '0) && ((pending & ~record_group) == '0) && pending_ordered);

  // Records ordered and taken
  a_records_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold |-> (seen_q == (emitted & ~cmd_bit)) && (any_record_q == (seen_q != '0)));

  a_command_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && cmd_valid |-> (cmd.index < (pbch_job_q ? DESC_IDX_W'(1) : count))
      && (cmd.pbch == pbch_job_q) && ((emitted & cmd_bit) != '0)
      && (cmd.first_member == record_at[cmd.index]) && cmd_last
      && (pbch_job_q || (cmd.kind == (decoded[cmd.index] ? CMD_MEMBER
      : valid[cmd.index] ? CMD_SKIPPED : CMD_INVALID))));

  a_taken_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && any_record_q |-> (last_index_q < DESC_IDX_W'(QUEUE_DEPTH)) && seen_q[last_index_q]
      && (last_position_q == record_at[last_index_q]) && seen_last);

  // Progress potential
  a_job_potential :
  assert property (@(posedge clk) disable iff (!rst_n)
      willing_q && hold |-> 32'(since_take_q) + 32'(job_left) <= 32'(job_bound));

  // The PBCH record scan never finds the command slot taken.
  a_pbch_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbch && (record_state == RECORD_SCAN) |-> !cmd_valid || cmd_ready);

endmodule

bind hfs_search_scheduler hfs_search_scheduler_checker u_search_scheduler_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (cfg.start),
    .busy          (cfg.busy),
    .mode          (cfg.mode),
    .budget        (cfg.budget),
    .job_done      (cfg.job_done),
    .take          (stream.take),
    .hold          (stream.hold),
    .loaded        (stream.loaded),
    .count         (desc.count),
    .code_valid    (hyp_code.valid),
    .code_ready    (hyp_code.ready),
    .code_hyp      (hyp_code.hyp),
    .rate_valid    (hyp_rate.valid),
    .rate_ready    (hyp_rate.ready),
    .rate_hyp      (hyp_rate.hyp),
    .cmd_valid     (record_cmd.valid),
    .cmd_ready     (record_cmd.ready),
    .cmd           (record_cmd.cmd),
    .drained       (record_cmd.drained),
    .inc_decoded   (inc_decoded_q),
    .job_state     (job_state_q),
    .pbch          (pbch_q),
    .pbch_ok       (pbch_ok_q),
    .cce_count     (stream.cce_count),
    .entries       (desc.entries),
    .valid         (valid_q),
    .valid_next    (valid_d),
    .issue_state   (issue_state_q),
    .issue_pos     (issue_pos_q),
    .issue_covered (issue_covered_q),
    .issued        (issued_q),
    .issue_members (issue_members_q),
    .issue_desc    (issue_desc_q),
    .record_state  (record_state_q),
    .record_pos    (record_pos_q),
    .record_covered(record_covered_q),
    .placed        (placed_q),
    .pending       (pending_q)
);
