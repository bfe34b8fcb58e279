// ----------------------------------------------------------------------------
// hfs_search_scheduler_formal.sv : proof harness of the search scheduler
// ----------------------------------------------------------------------------

module hfs_search_scheduler_formal
  import hfs_pkg::*;
#(
    parameter int MAX_COUNT = 9
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input job_mode_e                    mode,
    input logic      [ LIST_SIZE_W-1:0] list_size,
    input logic      [    BUDGET_W-1:0] budget,
    input logic      [RNTI_ENTRIES-1:0] rnti_enable,
    input logic      [  DESC_IDX_W-1:0] count,
    input desc_t     [   MAX_COUNT-1:0] queue_entries,
    input logic                         arrive,
    input logic      [ CCE_COUNT_W-1:0] arrive_count,
    input logic                         discard,
    input logic                         code_ready,
    input logic                         rate_ready,
    input logic                         cmd_ready,
    input logic                         drained
);

  // Records and hypotheses of a job are tracked per queue slot. The proof
  // covers jobs of up to MAX_COUNT descriptors in the full 48-entry
  // scheduler, and the entries past MAX_COUNT are zero. Three descriptors let
  // two members of one hypothesis meet a third under the budget. Nine put a
  // member in the second group of eight of the lowest-member search.
  localparam int SLOT_W = $clog2(MAX_COUNT);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  hfs_cfg_if cfg ();
  hfs_stream_if stream ();
  hfs_desc_if desc ();
  hfs_hyp_if hyp_code ();
  hfs_hyp_if hyp_rate ();
  hfs_record_cmd_if record_cmd ();

  logic                   busy_q;
  logic                   loaded_q;
  logic [CCE_COUNT_W-1:0] cce_count_q;

  assign cfg.start          = start;
  assign cfg.busy           = busy_q;
  assign cfg.mode           = mode;
  assign cfg.list_size      = list_size;
  assign cfg.budget         = budget;
  assign cfg.rnti_enable    = rnti_enable;
  assign stream.loaded      = loaded_q;
  assign stream.cce_count   = cce_count_q;
  assign desc.count         = count;
  assign hyp_code.ready     = code_ready;
  assign hyp_rate.ready     = rate_ready;
  assign record_cmd.ready   = cmd_ready;
  assign record_cmd.drained = drained;

  always_comb begin
    desc.entries = '0;
    for (int i = 0; i < MAX_COUNT; i++) begin
      desc.entries[i] = queue_entries[i];
    end
  end

  hfs_search_scheduler u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.sched),
      .stream    (stream.sched),
      .desc      (desc.sched),
      .hyp_code  (hyp_code.src),
      .hyp_rate  (hyp_rate.src),
      .record_cmd(record_cmd.src)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  // The initial value marks the first step of every trace, which is held in
  // reset. Nothing else in the harness or the unit relies on initial values.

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
  // Registers, buffer and builder
  // ==========================================================================
  // START comes only while idle and with a valid configuration, which the
  // registers keep steady, with the queue, for the whole job. The buffer
  // loads only while free and not held. The builder cannot be drained in the
  // cycle after it accepts a command.

  logic cmd_fire;

  assign cmd_fire = record_cmd.valid && record_cmd.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q <= 1'b1;
    end else if (cfg.job_done) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q    <= 1'b0;
      cce_count_q <= '0;
    end else if (arrive) begin
      loaded_q    <= 1'b1;
      cce_count_q <= arrive_count;
    end else if (stream.take) begin
      loaded_q <= 1'b0;
    end else if (discard && loaded_q) begin
      loaded_q    <= 1'b0;
      cce_count_q <= '0;
    end
  end

  always_comb begin
    assume (count <= DESC_IDX_W'(MAX_COUNT));
    assume (arrive_count <= CCE_COUNT_W'(CCE_DEPTH));
    assume ((mode == MODE_PDCCH) || (mode == MODE_PBCH));
    if (start) begin
      assume (!busy_q);
      assume ((list_size != '0) && (list_size <= LIST_SIZE_W'(L_LIMIT)));
      assume ((mode == MODE_PDCCH) || (count == '0));
    end
    if (arrive) begin
      assume (!loaded_q && !stream.hold);
    end
    if (discard) begin
      assume (!busy_q);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q) begin
      if ($past(busy_q || start)) begin
        assume (mode == $past(mode));
        assume (list_size == $past(list_size));
        assume (budget == $past(budget));
        assume (rnti_enable == $past(rnti_enable));
        assume (count == $past(count));
        assume (queue_entries == $past(queue_entries));
      end
      if ($past(cmd_fire)) begin
        assume (!drained);
      end
    end
  end

  // ==========================================================================
  // Job bookkeeping
  // ==========================================================================

  logic                  pbch_job_q;
  logic [ MAX_COUNT-1:0] seen_q;
  logic [ MAX_COUNT-1:0] expected;
  logic [DESC_IDX_W-1:0] last_position_q;
  logic [DESC_IDX_W-1:0] last_index_q;
  logic                  any_record_q;
  logic [DESC_IDX_W-1:0] issued_q;
  logic [ MAX_COUNT-1:0] issued_tags_q;
  logic [DESC_IDX_W-1:0] last_tag_q;
  logic [ MAX_COUNT-1:0] groups_q;
  logic                  skipped_q;
  logic [DESC_IDX_W-1:0] position;
  logic                  code_fire;
  logic                  rate_fire;
  logic [DESC_IDX_W-1:0] code_tag_q;
  logic                  code_ahead_q;
  logic [DESC_IDX_W-1:0] rate_tag_q;
  logic                  rate_ahead_q;

  assign code_fire = hyp_code.valid && hyp_code.ready;
  assign rate_fire = hyp_rate.valid && hyp_rate.ready;
  assign expected  = pbch_job_q ? MAX_COUNT'(1) : ~({MAX_COUNT{1'b1}} << count);
  assign position  = record_cmd.cmd.first_member;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      pbch_job_q      <= start && (mode == MODE_PBCH);
      seen_q          <= '0;
      last_position_q <= '0;
      last_index_q    <= '0;
      any_record_q    <= 1'b0;
      issued_q        <= '0;
      issued_tags_q   <= '0;
      last_tag_q      <= '0;
      groups_q        <= '0;
      skipped_q       <= 1'b0;
    end else begin
      if (cmd_fire) begin
        seen_q[SLOT_W'(record_cmd.cmd.index)] <= 1'b1;
        last_position_q                       <= position;
        last_index_q                          <= record_cmd.cmd.index;
        any_record_q                          <= 1'b1;
        if (record_cmd.cmd.kind == CMD_MEMBER) begin
          groups_q[SLOT_W'(position)] <= 1'b1;
        end
        if (record_cmd.cmd.kind == CMD_SKIPPED) begin
          skipped_q <= 1'b1;
        end
      end
      if (code_fire) begin
        issued_q                                 <= issued_q + 1'b1;
        issued_tags_q[SLOT_W'(hyp_code.hyp.tag)] <= 1'b1;
        last_tag_q                               <= hyp_code.hyp.tag;
      end
    end
  end

  // One consumer may take a hypothesis before the other. Its tag is kept
  // until the other one takes the hypothesis too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_ahead_q <= 1'b0;
      rate_ahead_q <= 1'b0;
      code_tag_q   <= '0;
      rate_tag_q   <= '0;
    end else begin
      if (code_fire && !rate_fire && !rate_ahead_q) begin
        code_ahead_q <= 1'b1;
        code_tag_q   <= hyp_code.hyp.tag;
      end else if (rate_fire && code_ahead_q) begin
        code_ahead_q <= 1'b0;
      end
      if (rate_fire && !code_fire && !code_ahead_q) begin
        rate_ahead_q <= 1'b1;
        rate_tag_q   <= hyp_rate.hyp.tag;
      end else if (code_fire && rate_ahead_q) begin
        rate_ahead_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Progress under a willing environment
  // ==========================================================================
  // From the take on, with every consumer ready and the builder drained
  // whenever allowed, the job must end within 4 cycles a descriptor plus 8.

  logic                  willing_q;
  logic [DESC_IDX_W+1:0] since_take_q;
  logic                  cmd_fired_q;
  logic [DESC_IDX_W+1:0] job_bound;

  assign job_bound = (DESC_IDX_W + 2)'(4 * 32'(count) + 8);

  always_ff @(posedge clk) begin
    cmd_fired_q <= rst_n && cmd_fire;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stream.take) begin
      willing_q    <= 1'b1;
      since_take_q <= '0;
    end else begin
      if (!code_ready || !rate_ready || !cmd_ready || (!drained && !cmd_fired_q)) begin
        willing_q <= 1'b0;
      end
      if (stream.hold && !(&since_take_q)) begin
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
  // holds every descriptor whose record the record scan has ordered.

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

  logic     [           1:0]                 job_state;
  logic     [           1:0]                 issue_state;
  logic     [           1:0]                 record_state;
  logic     [DESC_IDX_W-1:0]                 issue_pos;
  logic     [DESC_IDX_W-1:0]                 record_pos;
  logic     [DESC_IDX_W-1:0]                 issued;
  logic                                      pbch_ok;
  logic                                      hold;
  logic                                      code_pending;
  logic                                      rate_pending;
  logic                                      cmd_valid;
  rec_cmd_t                                  cmd;
  logic     [ MAX_COUNT-1:0]                 valid;
  logic     [ MAX_COUNT-1:0]                 pending;
  logic     [ MAX_COUNT-1:0][       A_W+9:0] key;
  logic     [ MAX_COUNT-1:0][DESC_IDX_W-1:0] first_index;
  logic     [ MAX_COUNT-1:0]                 leader;
  logic     [ MAX_COUNT-1:0]                 decoded_leader;
  logic     [ MAX_COUNT-1:0]                 decoded;
  logic     [ MAX_COUNT-1:0][DESC_IDX_W-1:0] record_at;
  logic     [DESC_IDX_W-1:0]                 issue_rank;
  logic     [DESC_IDX_W-1:0]                 record_rank;
  logic     [DESC_IDX_W-1:0]                 hypotheses;
  logic     [ MAX_COUNT-1:0]                 issue_group;
  logic     [ MAX_COUNT-1:0]                 record_group;
  logic     [ MAX_COUNT-1:0]                 seen_group;
  logic     [ MAX_COUNT-1:0]                 issue_cover;
  logic     [ MAX_COUNT-1:0]                 record_cover;
  logic     [ MAX_COUNT-1:0]                 here;
  logic     [ MAX_COUNT-1:0]                 emitted;
  logic     [ MAX_COUNT-1:0]                 cmd_bit;
  logic     [ MAX_COUNT-1:0]                 leaders_issued;
  logic     [DESC_IDX_W-1:0]                 emitted_count;
  logic                                      in_members;
  logic                                      pending_ordered;
  logic                                      cmd_last;
  logic                                      seen_last;
  logic                                      pending_below;

  assign job_state    = u_dut.job_state_q;
  assign issue_state  = u_dut.issue_state_q;
  assign record_state = u_dut.record_state_q;
  assign issue_pos    = u_dut.issue_pos_q;
  assign record_pos   = u_dut.record_pos_q;
  assign issued       = u_dut.issued_q;
  assign pbch_ok      = u_dut.pbch_ok_q;
  assign hold         = u_dut.hold_q;
  assign code_pending = u_dut.code_pending_q;
  assign rate_pending = u_dut.rate_pending_q;
  assign cmd_valid    = u_dut.cmd_valid_q;
  assign cmd          = u_dut.cmd_q;
  assign valid        = u_dut.valid_q[MAX_COUNT-1:0];
  assign pending      = u_dut.pending_q[MAX_COUNT-1:0];
  assign in_members   = record_state == RECORD_MEMBERS;

  // Leaders, ranks and the decoded hypotheses
  always_comb begin
    for (int i = 0; i < MAX_COUNT; i++) begin
      key[i] = {queue_entries[i].payload, queue_entries[i].agg_level, queue_entries[i].first_cce};
    end
    for (int i = 0; i < MAX_COUNT; i++) begin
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
    for (int i = 0; i < MAX_COUNT; i++) begin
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
    for (int j = 0; j < MAX_COUNT; j++) begin
      decoded[j]      = valid[j] && decoded_leader[SLOT_W'(first_index[j])];
      record_at[j]    = decoded[j] ? first_index[j] : DESC_IDX_W'(j);
      issue_group[j]  = valid[j] && (first_index[j] == issue_pos);
      record_group[j] = valid[j] && (first_index[j] == record_pos);
      if (seen_q[j] && valid[j]) begin
        seen_group[SLOT_W'(first_index[j])] = 1'b1;
      end
    end
  end

  // Sets of both scans
  always_comb begin
    emitted_count = '0;
    for (int j = 0; j < MAX_COUNT; j++) begin
      issue_cover[j] = valid[j] && (first_index[j] < issue_pos);
      leaders_issued[j] = leader[j] && (DESC_IDX_W'(j) < issue_pos)
          && !(code_pending && (DESC_IDX_W'(j) + 1'b1 == issue_pos));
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
    for (int j = 0; j < MAX_COUNT; j++) begin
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

  // Cycles left to the end of the job under a willing environment, as a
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
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // Exactly one record per descriptor
      if (cmd_fire) begin
        assert (record_cmd.cmd.index < (pbch_job_q ? DESC_IDX_W'(1) : count));
        assert (!seen_q[SLOT_W'(record_cmd.cmd.index)]);
        assert (record_cmd.cmd.pbch == pbch_job_q);
      end
      if (cfg.job_done) begin
        assert (seen_q == expected);
      end

      // Records by position, members of a position in index order
      if (cmd_fire) begin
        if (record_cmd.cmd.kind == CMD_MEMBER) begin
          assert (position <= record_cmd.cmd.index);
        end else begin
          assert (position == record_cmd.cmd.index);
        end
        if (any_record_q) begin
          assert (position >= last_position_q);
          if (position == last_position_q) begin
            assert (record_cmd.cmd.index > last_index_q);
          end
        end
      end

      // Budget
      if (busy_q && !pbch_job_q) begin
        assert (issued_q <= budget);
      end
      if (pbch_job_q) begin
        assert (issued_q <= 6'd1);
      end
      if (cfg.job_done && skipped_q) begin
        assert (issued_q == budget);
      end

      // Hypotheses issued in queue order, one record group for each
      if (code_fire) begin
        assert (hyp_code.hyp.tag < DESC_IDX_W'(MAX_COUNT));
      end
      if (code_fire && (issued_q != '0)) begin
        assert (hyp_code.hyp.tag > last_tag_q);
      end
      if (cfg.job_done) begin
        assert (groups_q == issued_tags_q);
      end

      // Both consumers get the same hypotheses in the same order
      assert (!(code_ahead_q && rate_ahead_q));
      assert (!(code_fire && code_ahead_q) && !(rate_fire && rate_ahead_q));
      if (rate_fire && code_ahead_q) begin
        assert (hyp_rate.hyp.tag == code_tag_q);
      end
      if (code_fire && rate_ahead_q) begin
        assert (hyp_code.hyp.tag == rate_tag_q);
      end
      if (code_fire && rate_fire) begin
        assert (hyp_code.hyp == hyp_rate.hyp);
      end

      // Job end, buffer take and hold
      if (cfg.job_done) begin
        assert (busy_q);
        assert ($past(drained));
      end
      if (stream.take) begin
        assert (busy_q && loaded_q && !stream.hold);
      end
      if (stream.hold) begin
        assert (busy_q);
      end
      if (!busy_q) begin
        assert (!record_cmd.valid && !hyp_code.valid && !hyp_rate.valid && !stream.take);
      end

      // Progress
      if (willing_q && stream.hold) begin
        assert (since_take_q <= job_bound);
      end
    end

    if (started_q && rst_n && $past(rst_n)) begin
      if ($past(stream.take)) begin
        assert (stream.hold);
      end
      if ($past(stream.hold && !cfg.job_done)) begin
        assert (stream.hold);
      end
      if ($past(cfg.job_done)) begin
        assert (!stream.hold);
        assert (!cfg.job_done);
      end
      if (!$past(stream.hold) && !$past(stream.take)) begin
        assert (!stream.hold);
      end
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // These tie the scheduler's state to the scan model, so that the induction
  // closes. The scheduler's checker holds each of them as a concurrent
  // assertion, in the same order.

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // Job sequence
      assert (record_state <= RECORD_DONE);
      assert (busy_q == ((job_state != JOB_IDLE) || cfg.job_done));
      if (cfg.job_done) begin
        assert (job_state == JOB_IDLE);
      end
      if (hold) begin
        assert ((job_state == JOB_RUN) || (job_state == JOB_FINISH) || cfg.job_done);
        assert (u_dut.valid_q == u_dut.valid_d);
        assert (u_dut.pbch_q == pbch_job_q);
        assert (pbch_ok == (cce_count_q >= CCE_COUNT_W'(PBCH_CCES)));
      end else begin
        assert ((job_state != JOB_RUN) && (issue_state == ISSUE_DONE));
        assert ((record_state == RECORD_DONE) && !cmd_valid);
      end
      if (busy_q) begin
        assert (pbch_job_q == (mode == MODE_PBCH));
      end
      if (job_state == JOB_FINISH) begin
        assert (!cmd_valid && !cmd_fired_q);
        assert ((issue_state == ISSUE_DONE) && (record_state == RECORD_DONE));
        assert (hold || (!pbch_job_q && (count == '0)));
      end
      if (cfg.job_done) begin
        assert ((issue_state == ISSUE_DONE) && (record_state == RECORD_DONE) && !cmd_valid);
      end
      if (busy_q && !hold) begin
        assert ((seen_q == '0) && !any_record_q && (issued_q == '0));
        assert ((issued_tags_q == '0) && (groups_q == '0) && !skipped_q);
      end

      // Hypothesis handshakes
      if (code_pending || rate_pending) begin
        assert (hold && (issue_state == ISSUE_WAIT));
      end
      assert (code_ahead_q == (rate_pending && !code_pending));
      assert (rate_ahead_q == (code_pending && !rate_pending));
      if (code_ahead_q) begin
        assert (code_tag_q == hyp_code.hyp.tag);
      end
      if (rate_ahead_q) begin
        assert (rate_tag_q == hyp_code.hyp.tag);
      end
      if (hold) begin
        assert (issued_q == issued - DESC_IDX_W'(code_pending));
      end

      // PBCH job
      if (hold && pbch_job_q) begin
        assert ((issue_pos == '0) && (issue_state != ISSUE_LOAD));
        assert (record_state != RECORD_MEMBERS);
        assert (issued <= DESC_IDX_W'(pbch_ok));
        if (issue_state == ISSUE_WAIT) begin
          assert ((issued == DESC_IDX_W'(1)) && (hyp_code.hyp.tag == '0));
        end
        if (issue_state == ISSUE_DONE) begin
          assert (issued == DESC_IDX_W'(pbch_ok));
        end
        assert (issued_tags_q == MAX_COUNT'(issued_q != '0));
        assert (groups_q == MAX_COUNT'(pbch_ok && seen_q[0]));
        assert (!skipped_q);
        if (cmd_valid) begin
          assert ((cmd.index == '0) && (cmd.first_member == '0) && cmd.pbch);
          assert (cmd.kind == (pbch_ok ? CMD_MEMBER : CMD_INVALID));
        end
      end

      // Issue scan
      if (hold && !pbch_job_q) begin
        assert (issue_pos <= count);
        assert (u_dut.issue_covered_q == QUEUE_DEPTH'(issue_cover));
        assert (issued == issue_rank);
        assert (issued <= DESC_IDX_W'(budget));
        assert (issued_tags_q == leaders_issued);
        if (issued_q != '0) begin
          assert (32'(last_tag_q) + 32'(code_pending) < 32'(issue_pos));
        end
        if (issue_state == ISSUE_LOAD) begin
          assert (issue_pos < count);
          assert (leader[SLOT_W'(issue_pos)]);
          assert (issued < DESC_IDX_W'(budget));
          assert (u_dut.issue_members_q == QUEUE_DEPTH'(issue_group));
          assert (u_dut.issue_desc_q == queue_entries[SLOT_W'(issue_pos)]);
        end
        if (issue_state == ISSUE_WAIT) begin
          assert (issue_pos != '0);
          assert (leader[SLOT_W'(issue_pos-1'b1)]);
          assert (hyp_code.hyp.tag == issue_pos - 1'b1);
        end
        if (issue_state == ISSUE_DONE) begin
          assert ((issue_pos == count) || (issued == DESC_IDX_W'(budget)));
        end
      end

      // Record scan
      if (hold && !pbch_job_q) begin
        assert (record_pos <= count);
        assert (u_dut.record_covered_q == QUEUE_DEPTH'(record_cover));
        assert (u_dut.placed_q == record_rank + DESC_IDX_W'(in_members));
        if (record_state == RECORD_DONE) begin
          assert (record_pos == count);
        end
        assert (skipped_q == |(seen_q & valid & ~decoded));
        assert (groups_q == (decoded_leader & seen_group));
        if (in_members) begin
          assert (record_pos < count);
          assert (decoded_leader[SLOT_W'(record_pos)]);
          assert (u_dut.pending_q == QUEUE_DEPTH'(pending));
          assert (pending != '0);
          assert ((pending & ~record_group) == '0);
          assert (pending_ordered);
        end
      end

      // Records ordered and taken
      if (hold) begin
        assert (seen_q == (emitted & ~cmd_bit));
        assert (any_record_q == (seen_q != '0));
        if (cmd_valid) begin
          assert (cmd.index < (pbch_job_q ? DESC_IDX_W'(1) : count));
          assert (cmd.pbch == pbch_job_q);
          assert ((emitted & cmd_bit) != '0);
          assert (cmd.first_member == record_at[SLOT_W'(cmd.index)]);
          assert (cmd_last);
          if (!pbch_job_q) begin
            assert (cmd.kind == (decoded[SLOT_W'(cmd.index)] ? CMD_MEMBER
                                 : valid[SLOT_W'(cmd.index)] ? CMD_SKIPPED : CMD_INVALID));
          end
        end
        if (any_record_q) begin
          assert (last_index_q < DESC_IDX_W'(MAX_COUNT));
          assert (seen_q[SLOT_W'(last_index_q)]);
          assert (last_position_q == record_at[SLOT_W'(last_index_q)]);
          assert (seen_last);
        end
      end

      // Progress potential
      if (willing_q && hold) begin
        assert (32'(since_take_q) + 32'(job_left) <= 32'(job_bound));
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  logic [1:0] jobs_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_q <= '0;
    end else if (cfg.job_done && (jobs_q != 2'd3)) begin
      jobs_q <= jobs_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (cfg.job_done && !pbch_job_q && (count == 6'd3) && (issued_q == 6'd2));
      cover (cfg.job_done && pbch_job_q && (issued_q == 6'd1));
      cover (cmd_fire && (record_cmd.cmd.kind == CMD_MEMBER) && (position != record_cmd.cmd.index));
      cover (cmd_fire && (record_cmd.cmd.kind == CMD_MEMBER) && (record_cmd.cmd.index == 6'd8)
             && (position < 6'd8));
      cover (cmd_fire && (record_cmd.cmd.kind == CMD_SKIPPED) && (record_cmd.cmd.index == 6'd2));
      cover (cfg.job_done && (jobs_q == 2'd1));
      cover (cfg.job_done && willing_q && (since_take_q + 8'd4 >= job_bound));
    end
  end

endmodule
