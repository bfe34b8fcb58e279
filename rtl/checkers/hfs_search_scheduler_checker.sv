// ----------------------------------------------------------------------------
// hfs_search_scheduler_checker.sv : job, buffer hold and record count assertions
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
    input logic                       pbch_scan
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

  // The PBCH record scan never finds the command slot taken.
  a_pbch_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) pbch_scan |-> !cmd_valid || cmd_ready);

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

endmodule

bind hfs_search_scheduler hfs_search_scheduler_checker u_search_scheduler_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (cfg.start),
    .busy       (cfg.busy),
    .mode       (cfg.mode),
    .budget     (cfg.budget),
    .job_done   (cfg.job_done),
    .take       (stream.take),
    .hold       (stream.hold),
    .loaded     (stream.loaded),
    .count      (desc.count),
    .code_valid (hyp_code.valid),
    .code_ready (hyp_code.ready),
    .code_hyp   (hyp_code.hyp),
    .rate_valid (hyp_rate.valid),
    .rate_ready (hyp_rate.ready),
    .rate_hyp   (hyp_rate.hyp),
    .cmd_valid  (record_cmd.valid),
    .cmd_ready  (record_cmd.ready),
    .cmd        (record_cmd.cmd),
    .drained    (record_cmd.drained),
    .inc_decoded(inc_decoded_q),
    .pbch_scan  (pbch_q && (record_state_q == RECORD_SCAN))
);
