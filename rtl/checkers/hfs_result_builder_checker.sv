// ----------------------------------------------------------------------------
// hfs_result_builder_checker.sv : outcome pairing and record beat assertions
// ----------------------------------------------------------------------------

module hfs_result_builder_checker
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        outcome_valid,
    input logic                                        outcome_ready,
    input logic     [DESC_IDX_W-1:0]                   outcome_tag,
    input logic                                        outcome_pbch,
    input logic                                        outcome_stopped,
    input logic     [     L_MAX-1:0]                   outcome_live,
    input logic     [     L_MAX-1:0][RNTI_ENTRIES-1:0] outcome_mask,
    input logic     [     L_MAX-1:0][    METRIC_W-1:0] outcome_metric,
    input logic     [     L_MAX-1:0][       A_MAX-1:0] outcome_bits,
    input logic                                        held,
    input logic     [DESC_IDX_W-1:0]                   held_tag,
    input logic                                        cmd_valid,
    input rec_cmd_e                                    cmd_kind,
    input logic                                        cmd_pbch,
    input logic     [DESC_IDX_W-1:0]                   cmd_first_member,
    input logic                                        result_valid,
    input logic                                        result_ready,
    input logic     [OUT_BEAT_W-1:0]                   result_data,
    input logic                                        result_last,
    input logic                                        result_empty,
    input logic                                        drained
);

  // ==========================================================================
  // Outcome
  // ==========================================================================

  // The second search stage reads the outcome again, so it must not move.
  a_outcome_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && !outcome_ready |=> outcome_valid
      && $stable(
      outcome_tag
  ) && $stable(
      outcome_pbch
  ) && $stable(
      outcome_stopped
  ) && $stable(
      outcome_live
  ) && $stable(
      outcome_mask
  ) && $stable(
      outcome_metric
  ) && $stable(
      outcome_bits
  ));

  a_ready_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_ready |-> outcome_valid);

  // A held outcome always belongs to the next MEMBER command.
  a_outcome_matches_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      held && cmd_valid && (cmd_kind == CMD_MEMBER) |-> held_tag == cmd_first_member);

  a_outcome_mode_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && cmd_valid && (cmd_kind == CMD_MEMBER) && (outcome_tag == cmd_first_member)
      |-> outcome_pbch == cmd_pbch);

  // ==========================================================================
  // Beats
  // ==========================================================================

  rec_header_t                  header;
  logic                         in_record_q;
  logic        [       A_W-1:0] payload_q;
  logic        [           1:0] beat_q;
  logic        [       A_W+1:0] used_bits;
  logic        [OUT_BEAT_W-1:0] unused_mask;

  assign header = rec_header_t'(result_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record_q <= 1'b0;
      payload_q   <= '0;
      beat_q      <= '0;
    end else if (result_valid && result_ready) begin
      in_record_q <= !result_last;
      if (!in_record_q) begin
        payload_q <= header.payload;
        beat_q    <= 2'd1;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Bits of a payload beat at or above A
  always_comb begin
    used_bits   = (A_W + 2)'(payload_q) - (A_W + 2)'(OUT_BEAT_W) * (A_W + 2)'(beat_q - 1'b1);
    unused_mask = '0;
    for (int b = 0; b < OUT_BEAT_W; b++) begin
      unused_mask[b] = (A_W + 2)'(b) >= used_bits;
    end
  end

  a_payload_padding_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && in_record_q && result_last |-> (result_data & unused_mask) == '0);

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready |=> result_valid && $stable(
      result_data
  ) && $stable(
      result_last
  ));

  a_header_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !in_record_q |-> (header.reserved_31 == '0) && (header.reserved_39 == '0)
      && (header.reserved_47 == '0));

  a_single_beat_unless_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !in_record_q && (header.status != REC_FOUND) |-> result_last
      && (header.metric == '0) && (header.rnti_entry == '0));

  a_found_has_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !in_record_q && (header.status == REC_FOUND) |-> !result_last);

  a_first_member_of_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !in_record_q && (header.status inside {REC_SKIPPED, REC_INVALID})
      |-> header.first_member == header.index);

  a_pbch_header_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !in_record_q && header.pbch |-> (header.index == '0)
      && (header.first_member == '0) && (header.rnti_list == '0)
      && (header.payload == A_W'(PBCH_A)) && (header.agg_level == 5'(PBCH_CCES))
      && (header.first_cce == '0));

  a_drained_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      drained |-> !cmd_valid && !held && !result_valid && result_empty);

endmodule

bind hfs_result_builder hfs_result_builder_checker #(
    .L_MAX(L_MAX)
) u_result_builder_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .outcome_valid   (outcome.valid),
    .outcome_ready   (outcome.ready),
    .outcome_tag     (outcome.tag),
    .outcome_pbch    (outcome.pbch),
    .outcome_stopped (outcome.stopped),
    .outcome_live    (outcome.live),
    .outcome_mask    (outcome.mask),
    .outcome_metric  (outcome.metric),
    .outcome_bits    (outcome.bits),
    .held            (outcome_state_q == OUTCOME_HELD),
    .held_tag        (tag_q),
    .cmd_valid       (cmd_valid_q),
    .cmd_kind        (cmd_q.kind),
    .cmd_pbch        (cmd_q.pbch),
    .cmd_first_member(cmd_q.first_member),
    .result_valid    (result.valid),
    .result_ready    (result.ready),
    .result_data     (result.data),
    .result_last     (result.last),
    .result_empty    (result.empty),
    .drained         (record_cmd.drained)
);
