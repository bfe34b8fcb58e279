// ----------------------------------------------------------------------------
// hfs_result_builder_checker.sv : outcome pairing, record beats and FOUND checks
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
    input logic                                        drained,

    // RNTI table
    input logic [RNTI_ENTRIES-1:0]             rnti_enable,
    input logic [RNTI_ENTRIES-1:0][RNTI_W-1:0] rnti_value,

    // Decide port of the core
    input logic                               decide_valid,
    input logic                               decide_ready,
    input decide_op_e                         decide_op,
    input logic       [ PI_W-1:0]             decide_pi,
    input logic       [L_MAX-1:0]             decide_bits,
    input logic                               resp_valid,
    input logic       [L_MAX-1:0]             resp_live,
    input logic       [L_MAX-1:0][LANE_W-1:0] resp_parent,
    input logic       [L_MAX-1:0]             resp_decided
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

  // ==========================================================================
  // Decided blocks
  // ==========================================================================
  // Each lane's CRC-attached block c_0 .. c_{K-1} is rebuilt from the decide
  // port, so the CRC check below does not rely on the path unit's
  // accumulators, masks or payload registers.

  logic                        decide_taken;
  logic [ PI_W-1:0]            select_pi_q;
  logic                        select_leaf_q;
  logic [L_MAX-1:0]            lane_live_q;
  logic [L_MAX-1:0]            lane_live_d;
  logic [L_MAX-1:0][K_MAX-1:0] lane_block_q;
  logic [L_MAX-1:0][K_MAX-1:0] lane_block_d;

  assign decide_taken = decide_valid && decide_ready;

  always_comb begin
    lane_live_d  = lane_live_q;
    lane_block_d = lane_block_q;

    // Selection response
    if (resp_valid) begin
      lane_live_d = resp_live;
      for (int lane = 0; lane < L_MAX; lane++) begin
        if (resp_live[lane]) begin
          lane_block_d[lane] = lane_block_q[resp_parent[lane]];
          if (select_leaf_q && (select_pi_q < PI_W'(K_MAX))) begin
            lane_block_d[lane][select_pi_q] = resp_decided[lane];
          end
        end
      end
    end

    // A rate-1 bit can be taken in the cycle of a response, and it then
    // applies to the lanes of that response.
    if (decide_taken && (decide_op == DEC_BIT) && (decide_pi < PI_W'(K_MAX))) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        if (lane_live_d[lane]) lane_block_d[lane][decide_pi] = decide_bits[lane];
      end
    end

    if (decide_taken && (decide_op == DEC_START)) begin
      lane_live_d  = L_MAX'(1);
      lane_block_d = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_live_q <= '0;
    end else begin
      lane_live_q <= lane_live_d;
    end
  end

  always_ff @(posedge clk) begin
    lane_block_q <= lane_block_d;
    if (decide_taken && ((decide_op == DEC_INFO) || (decide_op == DEC_FORK))) begin
      select_pi_q   <= decide_pi;
      select_leaf_q <= decide_op == DEC_INFO;
    end
  end

  // Lanes as the builder took them
  logic [L_MAX-1:0]               taken_live_q;
  logic [L_MAX-1:0][   K_MAX-1:0] taken_block_q;
  logic [L_MAX-1:0][METRIC_W-1:0] taken_metric_q;

  always_ff @(posedge clk) begin
    if (outcome_valid && outcome_ready) begin
      taken_live_q   <= lane_live_q;
      taken_block_q  <= lane_block_q;
      taken_metric_q <= outcome_metric;
    end
  end

  // ==========================================================================
  // CRC of a decided block
  // ==========================================================================

  // g(x) of CRC24C without its x^24 term
  localparam logic [CRC_W-1:0] CRC24C_POLY = 24'hB2_B117;

  // Remainder of the PDCCH prefix of 24 ones (none for PBCH), the payload and
  // the parity bits as received, divided by g(x). The RNTI is XORed onto the
  // last 16 parity bits, so a block that passes under an RNTI leaves exactly
  // that RNTI as its remainder.
  function automatic logic [CRC_W-1:0] block_remainder(logic [K_MAX-1:0] block,
                                                       logic [A_W-1:0] a_len, logic pbch);
    logic [CRC_W-1:0] remainder;
    logic             feedback;
    logic             next_bit;
    int               length;

    remainder = '0;
    length    = 2 * CRC_W + int'(a_len);
    for (int i = 0; i < CRC_W + K_MAX; i++) begin
      if (i < length) begin
        if (i < CRC_W) begin
          next_bit = !pbch;
        end else begin
          next_bit = block[i-CRC_W];
        end
        feedback  = remainder[CRC_W-1];
        remainder = {remainder[CRC_W-2:0], next_bit};
        if (feedback) remainder = remainder ^ CRC24C_POLY;
      end
    end
    return remainder;
  endfunction

  // ==========================================================================
  // FOUND records
  // ==========================================================================

  logic                              header_taken;
  logic                              payload_taken;
  logic                              found_done;
  logic                              record_found_q;
  logic [     A_W-1:0]               record_a_q;
  logic                              record_pbch_q;
  logic [  LIST_W-1:0]               record_list_q;
  logic [ ENTRY_W-1:0]               record_entry_q;
  logic [METRIC_W-1:0]               record_metric_q;
  logic [   L_MAX-1:0]               record_live_q;
  logic [   L_MAX-1:0][   K_MAX-1:0] record_block_q;
  logic [   L_MAX-1:0][METRIC_W-1:0] record_lane_metric_q;
  logic [   L_MAX-1:0][   CRC_W-1:0] record_remainder_q;
  logic [   A_MAX-1:0]               record_payload_q;
  logic [   A_MAX-1:0]               reported;

  assign header_taken  = result_valid && result_ready && !in_record_q;
  assign payload_taken = result_valid && result_ready && in_record_q;
  assign found_done    = payload_taken && result_last && record_found_q;

  // Payload so far, with the beat on the bus
  always_comb begin
    reported = record_payload_q;
    for (int i = 0; i < A_MAX; i++) begin
      if (i / OUT_BEAT_W == int'(beat_q) - 1) reported[i] = result_data[i%OUT_BEAT_W];
    end
  end

  // The next outcome can be taken while the last payload beat waits on the
  // FIFO, so the lanes are copied with the header.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_found_q <= 1'b0;
    end else if (header_taken) begin
      record_found_q <= (header.status == REC_FOUND) && !result_last;
    end
  end

  always_ff @(posedge clk) begin
    if (header_taken && (header.status == REC_FOUND)) begin
      record_a_q           <= header.payload;
      record_pbch_q        <= header.pbch;
      record_list_q        <= header.rnti_list;
      record_entry_q       <= header.rnti_entry;
      record_metric_q      <= header.metric;
      record_live_q        <= taken_live_q;
      record_block_q       <= taken_block_q;
      record_lane_metric_q <= taken_metric_q;
      for (int lane = 0; lane < L_MAX; lane++) begin
        record_remainder_q[lane] <=
            block_remainder(taken_block_q[lane], header.payload, header.pbch);
      end
    end
    if (payload_taken) begin
      record_payload_q <= reported;
    end
  end

  // Lanes that match the record
  logic [A_MAX-1:0] payload_used;
  logic [CRC_W-1:0] expected_remainder;
  logic [L_MAX-1:0] lane_decided;
  logic [L_MAX-1:0] lane_passes;
  logic [L_MAX-1:0] lane_lower;

  always_comb begin
    payload_used       = ~(A_MAX'('1) << record_a_q);
    expected_remainder = '0;
    if (!record_pbch_q) begin
      expected_remainder = CRC_W'(rnti_value[{record_list_q, record_entry_q}]);
    end

    for (int lane = 0; lane < L_MAX; lane++) begin
      lane_decided[lane] = record_live_q[lane]
          && (((record_block_q[lane][A_MAX-1:0] ^ reported) & payload_used) == '0)
          && (record_lane_metric_q[lane] == record_metric_q);
      lane_passes[lane] = lane_decided[lane] && (record_remainder_q[lane] == expected_remainder);

      lane_lower[lane] = 1'b0;
      for (int lower = 0; lower < RNTI_PER_LIST; lower++) begin
        if (!record_pbch_q && (ENTRY_W'(lower) < record_entry_q)
            && rnti_enable[{record_list_q, ENTRY_W'(lower)}]
            && (record_remainder_q[lane] == CRC_W'(rnti_value[{record_list_q, ENTRY_W'(lower)}])))
        begin
          lane_lower[lane] = 1'b1;
        end
      end
    end
  end

  a_found_entry_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !in_record_q && (header.status == REC_FOUND)
      |-> (header.pbch ? (header.rnti_entry == '0) : rnti_enable[{header.rnti_list, header.rnti_entry}]));

  // Each of the three points at one cause, so the later ones wait for the
  // earlier ones to hold.
  a_found_payload_decided :
  assert property (@(posedge clk) disable iff (!rst_n) found_done |-> |lane_decided);

  a_found_crc_passes :
  assert property (@(posedge clk) disable iff (!rst_n) found_done && |lane_decided |-> |lane_passes);

  a_found_entry_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      found_done && |lane_passes |-> |(lane_passes & ~lane_lower));

endmodule

// The RNTI values and the decide port lie outside the builder, so they are
// reached upward through hfs_top. The checker is bound only where the whole
// block is.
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
    .drained         (record_cmd.drained),
    .rnti_enable     (cfg.rnti_enable),
    .rnti_value      (hfs_top.cfg.rnti_value),
    .decide_valid    (hfs_top.u_scl_core.decide.valid),
    .decide_ready    (hfs_top.u_scl_core.decide.ready),
    .decide_op       (hfs_top.u_scl_core.decide.op),
    .decide_pi       (hfs_top.u_scl_core.decide.pi),
    .decide_bits     (hfs_top.u_scl_core.decide.bits),
    .resp_valid      (hfs_top.u_scl_core.decide.resp_valid),
    .resp_live       (hfs_top.u_scl_core.decide.live),
    .resp_parent     (hfs_top.u_scl_core.decide.parent),
    .resp_decided    (hfs_top.u_scl_core.decide.decided)
);
