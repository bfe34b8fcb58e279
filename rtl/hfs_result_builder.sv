// ----------------------------------------------------------------------------
// hfs_result_builder.sv : final path selection and record assembly
// ----------------------------------------------------------------------------

module hfs_result_builder
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic                 clk,
    input logic                 rst_n,
          hfs_cfg_if.builder    cfg,
          hfs_record_cmd_if.dst record_cmd,
          hfs_outcome_if.dst    outcome,
          hfs_result_if.src     result
);

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef enum logic [1:0] {
    OUTCOME_EMPTY,
    OUTCOME_SEARCH,
    OUTCOME_HELD
  } outcome_state_e;

  localparam int HALF = L_LIMIT / 2;
  localparam int PAYLOAD_W = PAYLOAD_BEATS_MAX * OUT_BEAT_W;
  localparam int BEAT_W = $clog2(PAYLOAD_BEATS_MAX + 1);
  localparam int BEAT_SHIFT = $clog2(OUT_BEAT_W);

  // Candidate of the winner search: qualifies, lane
  typedef struct packed {
    logic              found;
    logic [LANE_W-1:0] lane;
  } pick_t;

  // ==========================================================================
  // Lane qualification
  // ==========================================================================
  // Lanes above L_MAX are padded as never qualifying, so the search tree has
  // the same shape for every build.

  logic [RNTI_LISTS-1:0][L_LIMIT-1:0] qualifies;
  logic [L_LIMIT-1:0][METRIC_W-1:0] metric;

  always_comb begin
    qualifies = '0;
    metric    = '0;
    for (int l = 0; l < L_MAX; l++) begin
      metric[l] = outcome.metric[l];
      for (int r = 0; r < RNTI_LISTS; r++) begin
        if (outcome.pbch) begin
          qualifies[r][l] = (r == 0) && outcome.live[l] && !outcome.stopped && outcome.mask[l][0];
        end else begin
          qualifies[r][l] = outcome.live[l] && !outcome.stopped
              && |(outcome.mask[l][r*RNTI_PER_LIST+:RNTI_PER_LIST]
                   & cfg.rnti_enable[r*RNTI_PER_LIST+:RNTI_PER_LIST]);
        end
      end
    end
  end

  // Lower lane wins a tie, and a is always the lower half.
  function automatic pick_t better(pick_t a, pick_t b, logic [METRIC_W-1:0] metric_a,
                                   logic [METRIC_W-1:0] metric_b);
    if (a.found && (!b.found || (metric_a <= metric_b))) begin
      return a;
    end
    return b;
  endfunction

  // ==========================================================================
  // Winner search, first stage: eight lanes to two per list
  // ==========================================================================

  outcome_state_e                       outcome_state_q;
  pick_t          [RNTI_LISTS-1:0][1:0] half_pick_q;
  pick_t          [RNTI_LISTS-1:0][1:0] half_pick_d;

  pick_t          [      HALF-1:0]      pair_pick;
  pick_t                                lane_a;
  pick_t                                lane_b;

  always_comb begin
    for (int r = 0; r < RNTI_LISTS; r++) begin
      for (int p = 0; p < HALF; p++) begin
        lane_a.found = qualifies[r][2*p];
        lane_a.lane  = LANE_W'(2 * p);
        lane_b.found = qualifies[r][2*p+1];
        lane_b.lane  = LANE_W'(2 * p + 1);
        pair_pick[p] = better(lane_a, lane_b, metric[2*p], metric[2*p+1]);
      end
      for (int h = 0; h < 2; h++) begin
        half_pick_d[r][h] = better(
          pair_pick[2*h],
          pair_pick[2*h+1],
          metric[pair_pick[2*h].lane],
          metric[pair_pick[2*h+1].lane]
        );
      end
    end
  end

  // ==========================================================================
  // Winner search, second stage: winner, entry and payload per list
  // ==========================================================================
  // The core holds the outcome until ready, so this stage reads it again.

  logic  [   RNTI_LISTS-1:0]                   found_d;
  logic  [   RNTI_LISTS-1:0][    METRIC_W-1:0] win_metric_d;
  logic  [   RNTI_LISTS-1:0][     ENTRY_W-1:0] win_entry_d;
  logic  [   RNTI_LISTS-1:0][       A_MAX-1:0] win_bits_d;

  pick_t                                       winner;
  logic  [RNTI_PER_LIST-1:0]                   entries;
  logic  [      L_LIMIT-1:0][RNTI_ENTRIES-1:0] mask;
  logic  [      L_LIMIT-1:0][       A_MAX-1:0] bits;

  always_comb begin
    mask = '0;
    bits = '0;
    for (int l = 0; l < L_MAX; l++) begin
      mask[l] = outcome.mask[l];
      bits[l] = outcome.bits[l];
    end

    for (int r = 0; r < RNTI_LISTS; r++) begin
      winner = better(
        half_pick_q[r][0],
        half_pick_q[r][1],
        metric[half_pick_q[r][0].lane],
        metric[half_pick_q[r][1].lane]
      );
      entries = mask[winner.lane][r*RNTI_PER_LIST+:RNTI_PER_LIST]
          & cfg.rnti_enable[r*RNTI_PER_LIST+:RNTI_PER_LIST];
      win_entry_d[r] = '0;
      if (!outcome.pbch) begin
        for (int e = RNTI_PER_LIST - 1; e >= 0; e--) begin
          if (entries[e]) begin
            win_entry_d[r] = ENTRY_W'(e);
          end
        end
      end
      found_d[r]      = winner.found;
      win_metric_d[r] = metric[winner.lane];
      win_bits_d[r]   = bits[winner.lane];
    end
  end

  // ==========================================================================
  // Outcome slot
  // ==========================================================================
  // The outcome is reduced to one winner per list and released to the core,
  // which then starts its next decode while these records drain.

  outcome_state_e                                outcome_state_d;
  logic           [RNTI_LISTS-1:0]               found_q;
  logic           [RNTI_LISTS-1:0][METRIC_W-1:0] win_metric_q;
  logic           [RNTI_LISTS-1:0][ ENTRY_W-1:0] win_entry_q;
  logic           [RNTI_LISTS-1:0][   A_MAX-1:0] win_bits_q;
  logic           [DESC_IDX_W-1:0]               tag_q;
  logic                                          release_outcome;

  always_comb begin
    outcome_state_d = outcome_state_q;
    case (outcome_state_q)
      OUTCOME_EMPTY:  if (outcome.valid) outcome_state_d = OUTCOME_SEARCH;
      OUTCOME_SEARCH: outcome_state_d = OUTCOME_HELD;
      OUTCOME_HELD:   if (release_outcome) outcome_state_d = OUTCOME_EMPTY;
      default:        outcome_state_d = OUTCOME_EMPTY;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outcome_state_q <= OUTCOME_EMPTY;
      half_pick_q     <= '0;
      found_q         <= '0;
      win_metric_q    <= '0;
      win_entry_q     <= '0;
      tag_q           <= '0;
    end else begin
      outcome_state_q <= outcome_state_d;
      if (outcome_state_q == OUTCOME_EMPTY) begin
        half_pick_q <= half_pick_d;
      end
      if (outcome_state_q == OUTCOME_SEARCH) begin
        found_q      <= found_d;
        win_metric_q <= win_metric_d;
        win_entry_q  <= win_entry_d;
        tag_q        <= outcome.tag;
      end
    end
  end

  // Payload bits are data, read only when found_q says so.
  always_ff @(posedge clk) begin
    if (outcome_state_q == OUTCOME_SEARCH) begin
      win_bits_q <= win_bits_d;
    end
  end

  assign outcome.ready = outcome_state_q == OUTCOME_SEARCH;

  // ==========================================================================
  // Record assembly
  // ==========================================================================

  logic                         cmd_valid_q;
  rec_cmd_t                     cmd_q;
  logic        [    BEAT_W-1:0] beat_q;
  logic                         beat_valid_q;
  logic        [OUT_BEAT_W-1:0] beat_data_q;
  logic                         beat_last_q;

  logic                         is_member;
  logic                         outcome_match;
  logic                         can_emit;
  logic                         emit;
  logic        [    LIST_W-1:0] list;
  logic                         found;
  logic        [    BEAT_W-1:0] payload_beats;
  logic        [    BEAT_W-1:0] last_beat;
  logic                         record_end;
  rec_header_t                  header;
  logic        [ PAYLOAD_W-1:0] payload;
  logic        [OUT_BEAT_W-1:0] beat_data;

  assign is_member = cmd_q.kind == CMD_MEMBER;
  assign can_emit = !beat_valid_q || result.ready;
  assign outcome_match = (outcome_state_q == OUTCOME_HELD) && (tag_q == cmd_q.first_member);
  assign emit = cmd_valid_q && can_emit && (!is_member || outcome_match);
  assign list = cmd_q.pbch ? '0 : cmd_q.desc.rnti_list;
  assign found = is_member && found_q[list];

  // ceil(A/64) payload beats, A at most 140
  assign payload_beats = BEAT_W'((A_W'(cmd_q.pbch ? A_W'(PBCH_A) : cmd_q.desc.payload)
                                  + A_W'(OUT_BEAT_W - 1)) >> BEAT_SHIFT);
  assign last_beat = found ? payload_beats : '0;
  assign record_end = beat_q == last_beat;
  assign release_outcome = emit && record_end && is_member && cmd_q.last_member;

  always_comb begin
    header              = '0;
    header.index        = cmd_q.index;
    header.first_member = is_member ? cmd_q.first_member : cmd_q.index;
    header.pbch         = cmd_q.pbch;
    if (cmd_q.pbch) begin
      header.payload   = A_W'(PBCH_A);
      header.agg_level = 5'(PBCH_CCES);
    end else begin
      header.rnti_list = cmd_q.desc.rnti_list;
      header.payload   = cmd_q.desc.payload;
      header.agg_level = cmd_q.desc.agg_level;
      header.first_cce = cmd_q.desc.first_cce;
    end
    case (cmd_q.kind)
      CMD_MEMBER:  header.status = found ? REC_FOUND : REC_NOT_FOUND;
      CMD_SKIPPED: header.status = REC_SKIPPED;
      default:     header.status = REC_INVALID;
    endcase
    if (found) begin
      header.rnti_entry = win_entry_q[list];
      header.metric     = win_metric_q[list];
    end

    payload = PAYLOAD_W'(win_bits_q[list]);
    case (beat_q)
      BEAT_W'(1): beat_data = payload[0+:OUT_BEAT_W];
      BEAT_W'(2): beat_data = payload[OUT_BEAT_W+:OUT_BEAT_W];
      BEAT_W'(3): beat_data = payload[2*OUT_BEAT_W+:OUT_BEAT_W];
      default:    beat_data = header;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q  <= 1'b0;
      cmd_q        <= '0;
      beat_q       <= '0;
      beat_valid_q <= 1'b0;
      beat_data_q  <= '0;
      beat_last_q  <= 1'b0;
    end else begin
      if (record_cmd.valid && record_cmd.ready) begin
        cmd_valid_q <= 1'b1;
        cmd_q       <= record_cmd.cmd;
      end else if (emit && record_end) begin
        cmd_valid_q <= 1'b0;
      end

      if (emit) begin
        beat_q <= record_end ? '0 : beat_q + 1'b1;
      end

      if (emit) begin
        beat_valid_q <= 1'b1;
        beat_data_q  <= beat_data;
        beat_last_q  <= record_end;
      end else if (result.ready) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  assign record_cmd.ready = !cmd_valid_q;
  assign record_cmd.drained = !cmd_valid_q && (outcome_state_q == OUTCOME_EMPTY)
      && !beat_valid_q && result.empty;

  assign result.valid = beat_valid_q;
  assign result.data = beat_data_q;
  assign result.last = beat_last_q;

endmodule
