// ----------------------------------------------------------------------------
// hfs_cover_checker.sv : cover points of the test plan
// ----------------------------------------------------------------------------

module hfs_cover_checker
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // APB, with address bits 1:0 and the data bits above the fields ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [           3:0] pstrb,
    input logic                  pslverr,

    // Output stream
    input logic [OUT_BEAT_W-1:0] m_axis_tdata,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  m_axis_tlast,

    // Job and load state
    input logic                  busy,
    input logic [  BUDGET_W-1:0] budget,
    input logic                  job_done,
    input logic                  loaded,
    input logic                  hold,
    input logic                  stream_error,
    input logic                  discard,
    input logic [DESC_IDX_W-1:0] queue_count,

    // Input stream, store port and core reads
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic                   s_axis_tlast,
    input logic                   store_we,
    input logic                   store_re,
    input logic                   store_grant,
    input logic [STORE_ROW_W-1:0] store_raddr,
    input logic                   core_re,
    input logic                   core_row_held,
    input logic                   chan_full,

    // Two-cycle channel writes in rate recovery
    input logic                    rate_second_write,
    input logic                    rate_double_wait,
    input rm_mode_e                rate_mode,
    input logic     [N_LOG2_W-1:0] rate_n_log2,

    // Hypothesis issue
    input logic                   hyp_valid,
    input logic                   hyp_ready,
    input logic                   hyp_pbch,
    input logic [            4:0] hyp_agg_level,
    input logic [LIST_SIZE_W-1:0] hyp_list_size,

    // Code tables
    input logic                code_valid,
    input logic                code_done,
    input logic [     E_W-1:0] code_e_len,
    input logic [     K_W-1:0] code_k_len,
    input logic [N_LOG2_W-1:0] code_n_log2,

    // Record order and outcome
    input logic                 record_valid,
    input logic                 record_ready,
    input rec_cmd_e             record_kind,
    input logic                 outcome_valid,
    input logic                 outcome_ready,
    input logic                 outcome_stopped,
    input logic     [L_MAX-1:0] outcome_live,

    // Decision requests
    input logic       decide_valid,
    input logic       decide_ready,
    input decide_op_e decide_op,

    // List selection
    input logic                             prune_select,
    input logic                             prune_fork_step,
    input logic [  L_MAX-1:0][   LLR_W-1:0] prune_llr,
    input logic [  L_MAX-1:0]               prune_live,
    input logic [  L_MAX-1:0][METRIC_W-1:0] prune_metric,
    input logic                             prune_commit,
    input logic [2*L_MAX-1:0]               prune_kept
);

  localparam int CANDIDATES = 2 * L_MAX;
  localparam int RATE_W = 16;

  // ==========================================================================
  // APB writes
  // ==========================================================================

  logic [APB_ADDR_W-1:0] address;
  logic                  full_write;
  logic                  start_write;
  logic                  push_write;
  logic [     IRQ_W-1:0] irq_events;
  logic [     IRQ_W-1:0] irq_clears;

  assign address = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign full_write = psel && penable && pwrite && (pstrb == 4'b1111);
  assign start_write = full_write && (address == REG_CTRL)
      && (pwdata[2:0] == 3'(1 << CTRL_START_BIT));
  assign push_write = full_write && (address == REG_DESC_PUSH);

  always_comb begin
    irq_events                     = '0;
    irq_events[IRQ_JOB_DONE_BIT]   = job_done;
    irq_events[IRQ_STREAM_ERR_BIT] = stream_error;
    irq_clears                     = '0;
    if (full_write && !pslverr && (address == REG_IRQ_STATUS)) begin
      irq_clears = pwdata[IRQ_W-1:0];
    end
  end

  // ==========================================================================
  // Record headers at the output
  // ==========================================================================

  // Only the fields that name a record are read.
  /* verilator lint_off UNUSEDSIGNAL */
  rec_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        in_record;
  logic        header_beat;
  logic        shared_record;

  assign header = rec_header_t'(m_axis_tdata);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record <= 1'b0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      in_record <= !m_axis_tlast;
    end
  end

  assign header_beat = m_axis_tvalid && m_axis_tready && !in_record;
  assign shared_record = ((header.status == REC_FOUND) || (header.status == REC_NOT_FOUND))
      && (header.first_member != header.index);

  // ==========================================================================
  // Rate matching mode of a finished decode
  // ==========================================================================

  logic [RATE_W-1:0] n_len;
  logic [RATE_W-1:0] e_len;
  logic [RATE_W-1:0] k_len;
  logic              code_end;
  logic              repetition;
  logic              puncturing;
  logic              shortening;

  assign n_len      = RATE_W'(1) << code_n_log2;
  assign e_len      = RATE_W'(code_e_len);
  assign k_len      = RATE_W'(code_k_len);
  assign code_end   = code_valid && code_done;
  assign repetition = e_len >= n_len;
  assign puncturing = !repetition && ((k_len << 4) <= 7 * e_len);
  assign shortening = !repetition && !puncturing;

  // ==========================================================================
  // Ties at the list selection
  // ==========================================================================

  // The candidate metrics are rebuilt from the selection inputs, so a kept
  // and a dropped candidate of equal metric can be seen at the commit.
  logic [CANDIDATES-1:0][METRIC_W-1:0] candidate_metric;
  logic [CANDIDATES-1:0]               candidate_valid;
  logic                                boundary_tie;
  logic                                lane_tie;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate_valid <= '0;
    end else if (prune_select) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        candidate_valid[2*lane]   <= prune_live[lane];
        candidate_valid[2*lane+1] <= prune_live[lane];
      end
    end
  end

  logic [CANDIDATES-1:0][METRIC_W-1:0] candidate_sum;

  always_comb begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      logic signed [LLR_W-1:0] value;
      logic        [LLR_W-1:0] magnitude;

      value     = prune_llr[lane];
      magnitude = value[LLR_W-1] ? -value : value;
      if (prune_fork_step) begin
        candidate_sum[2*lane]   = prune_metric[lane];
        candidate_sum[2*lane+1] = prune_metric[lane] + METRIC_W'(prune_llr[lane]);
      end else if (value[LLR_W-1]) begin
        candidate_sum[2*lane]   = prune_metric[lane] + METRIC_W'(magnitude);
        candidate_sum[2*lane+1] = prune_metric[lane];
      end else begin
        candidate_sum[2*lane]   = prune_metric[lane];
        candidate_sum[2*lane+1] = prune_metric[lane] + METRIC_W'(magnitude);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prune_select) begin
      candidate_metric <= candidate_sum;
    end
  end

  // A lane tie is one between candidates of two different lanes.
  always_comb begin
    boundary_tie = 1'b0;
    lane_tie     = 1'b0;
    for (int kept = 0; kept < CANDIDATES; kept++) begin
      for (int dropped = 0; dropped < CANDIDATES; dropped++) begin
        if (prune_kept[kept] && !prune_kept[dropped] && candidate_valid[dropped]
            && (candidate_metric[kept] == candidate_metric[dropped])) begin
          boundary_tie = 1'b1;
          if ((kept / 2) != (dropped / 2)) lane_tie = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Decoded hypotheses
  // ==========================================================================

  logic issue;

  assign issue = hyp_valid && hyp_ready;

  c_decode_al1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && !hyp_pbch && (hyp_agg_level == 5'd1));

  c_decode_al2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && !hyp_pbch && (hyp_agg_level == 5'd2));

  c_decode_al4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && !hyp_pbch && (hyp_agg_level == 5'd4));

  c_decode_al8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && !hyp_pbch && (hyp_agg_level == 5'd8));

  c_decode_al16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && !hyp_pbch && (hyp_agg_level == 5'd16));

  c_decode_pbch :
  cover property (@(posedge clk) disable iff (!rst_n) issue && hyp_pbch);

  c_list_size_1 :
  cover property (@(posedge clk) disable iff (!rst_n) issue && (hyp_list_size == 4'd1));

  c_list_size_2 :
  cover property (@(posedge clk) disable iff (!rst_n) issue && (hyp_list_size == 4'd2));

  c_list_size_3 :
  cover property (@(posedge clk) disable iff (!rst_n) issue && (hyp_list_size == 4'd3));

  c_list_size_4 :
  cover property (@(posedge clk) disable iff (!rst_n) issue && (hyp_list_size == 4'd4));

  c_list_size_8 :
  cover property (@(posedge clk) disable iff (!rst_n) issue && (hyp_list_size == 4'd8));

  // Rate matching
  c_rate_puncturing :
  cover property (@(posedge clk) disable iff (!rst_n) code_end && puncturing);

  c_rate_shortening :
  cover property (@(posedge clk) disable iff (!rst_n) code_end && shortening);

  c_rate_repetition :
  cover property (@(posedge clk) disable iff (!rst_n) code_end && repetition);

  c_rate_repetition_over_3n :
  cover property (@(posedge clk) disable iff (!rst_n) code_end && (e_len > 3 * n_len));

  // ==========================================================================
  // Records
  // ==========================================================================

  c_record_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_beat && (header.status == REC_FOUND) && !header.pbch);

  c_record_found_pbch :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_beat && (header.status == REC_FOUND) && header.pbch);

  c_record_not_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_beat && (header.status == REC_NOT_FOUND));

  c_record_skipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_beat && (header.status == REC_SKIPPED));

  c_record_invalid :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_beat && (header.status == REC_INVALID));

  c_record_shared_hypothesis :
  cover property (@(posedge clk) disable iff (!rst_n) header_beat && shared_record);

  // Budget used up by decodes, not set to zero
  c_budget_reached :
  cover property (@(posedge clk) disable iff (!rst_n)
      record_valid && record_ready && (record_kind == CMD_SKIPPED) && (budget != '0));

  c_output_held :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  c_output_held_in_record :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready && in_record);

  // ==========================================================================
  // Refusals, stream and reset
  // ==========================================================================

  c_queue_full_push_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      push_write && !busy && (queue_count == DESC_IDX_W'(QUEUE_DEPTH)) && pslverr);

  c_start_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n) start_write && busy && pslverr);

  c_start_refused_config :
  cover property (@(posedge clk) disable iff (!rst_n) start_write && !busy && pslverr);

  c_stream_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) stream_error);

  c_discard_loaded :
  cover property (@(posedge clk) disable iff (!rst_n) discard && loaded);

  c_w1c_meets_event :
  cover property (@(posedge clk) disable iff (!rst_n) (irq_clears & irq_events) != '0);

  // BUSY and the buffer hold still show the job in the first reset cycle
  c_reset_in_job :
  cover property (@(posedge clk) !rst_n && busy && hold);

  // ==========================================================================
  // CORESET store
  // ==========================================================================
  // A decode runs from the cycle its tables and channel LLRs are both ready
  // until it releases the tables.

  logic odd_beat_q;
  logic decoding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      odd_beat_q <= 1'b0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      odd_beat_q <= !odd_beat_q && !s_axis_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding_q <= 1'b0;
    end else if (code_valid && code_done) begin
      decoding_q <= 1'b0;
    end else if (code_valid && chan_full) begin
      decoding_q <= 1'b1;
    end
  end

  c_store_read_denied :
  cover property (@(posedge clk) disable iff (!rst_n) store_re && core_re);

  c_store_read_in_decode :
  cover property (@(posedge clk) disable iff (!rst_n) store_grant && decoding_q);

  c_stream_ends_mid_row :
  cover property (@(posedge clk) disable iff (!rst_n) store_we && s_axis_tlast && !odd_beat_q);

  c_store_last_row_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      store_grant && (32'(store_raddr) >= STORE_ROWS - 2));

  // The core claims the read port in a cycle whose last row waits for
  // request room, so the claim stands without a read.
  c_read_claim_row_held :
  cover property (@(posedge clk) disable iff (!rst_n) core_re && core_row_held);

  // ==========================================================================
  // Channel columns
  // ==========================================================================

  c_double_write_n128_puncturing :
  cover property (@(posedge clk) disable iff (!rst_n)
      rate_second_write && (rate_n_log2 == N_LOG2_W'(7)) && (rate_mode == RM_PUNCTURING));

  c_double_write_n128_shortening :
  cover property (@(posedge clk) disable iff (!rst_n)
      rate_second_write && (rate_n_log2 == N_LOG2_W'(7)) && (rate_mode == RM_SHORTENING));

  c_double_write_n256_puncturing :
  cover property (@(posedge clk) disable iff (!rst_n)
      rate_second_write && (rate_n_log2 == N_LOG2_W'(8)) && (rate_mode == RM_PUNCTURING));

  c_double_write_n256_shortening :
  cover property (@(posedge clk) disable iff (!rst_n)
      rate_second_write && (rate_n_log2 == N_LOG2_W'(8)) && (rate_mode == RM_SHORTENING));

  c_double_step_read_denied :
  cover property (@(posedge clk) disable iff (!rst_n) rate_double_wait);

  // ==========================================================================
  // Decode core
  // ==========================================================================

  logic request;
  logic several_live;

  assign request      = decide_valid && decide_ready;
  assign several_live = $countones(outcome_live) > 1;

  c_early_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && outcome_ready && outcome_stopped);

  c_early_stop_list :
  cover property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && outcome_ready && outcome_stopped && several_live);

  c_rate1_fork :
  cover property (@(posedge clk) disable iff (!rst_n) request && (decide_op == DEC_FORK));

  c_rate1_bits :
  cover property (@(posedge clk) disable iff (!rst_n) request && (decide_op == DEC_BIT));

  c_rate0_node :
  cover property (@(posedge clk) disable iff (!rst_n) request && (decide_op == DEC_RATE0));

  c_prune_tie :
  cover property (@(posedge clk) disable iff (!rst_n) prune_commit && boundary_tie);

  c_prune_tie_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) prune_commit && lane_tie);

endmodule

bind hfs_top hfs_cover_checker #(
    .L_MAX(L_MAX)
) u_cover_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .paddr            (paddr),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .pslverr          (pslverr),
    .m_axis_tdata     (m_axis_tdata),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tlast     (m_axis_tlast),
    .busy             (cfg.busy),
    .budget           (cfg.budget),
    .job_done         (cfg.job_done),
    .loaded           (stream.loaded),
    .hold             (stream.hold),
    .stream_error     (stream.stream_error),
    .discard          (stream.discard),
    .queue_count      (desc.count),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tlast     (s_axis_tlast),
    .store_we         (store.we),
    .store_re         (store.re),
    .store_grant      (store.grant),
    .store_raddr      (store.raddr),
    .core_re          (bank.re),
    .core_row_held    (u_scl_core.issue_last && !u_scl_core.u_sequencer.room),
    .chan_full        (chan.full),
    .rate_second_write(u_rate_recovery.write_second),
    .rate_double_wait (u_rate_recovery.fetch_gap && !u_rate_recovery.fetch_free),
    .rate_mode        (u_rate_recovery.mode),
    .rate_n_log2      (u_rate_recovery.n_log2),
    .hyp_valid        (hyp_code.valid),
    .hyp_ready        (hyp_code.ready),
    .hyp_pbch         (hyp_code.hyp.pbch),
    .hyp_agg_level    (hyp_code.hyp.agg_level),
    .hyp_list_size    (hyp_code.hyp.list_size),
    .code_valid       (code.valid),
    .code_done        (code.done),
    .code_e_len       (code.hyp.e_len),
    .code_k_len       (code.hyp.k_len),
    .code_n_log2      (code.n_log2),
    .record_valid     (record_cmd.valid),
    .record_ready     (record_cmd.ready),
    .record_kind      (record_cmd.cmd.kind),
    .outcome_valid    (outcome.valid),
    .outcome_ready    (outcome.ready),
    .outcome_stopped  (outcome.stopped),
    .outcome_live     (outcome.live),
    .decide_valid     (u_scl_core.decide.valid),
    .decide_ready     (u_scl_core.decide.ready),
    .decide_op        (u_scl_core.decide.op),
    .prune_select     (u_scl_core.u_path_unit.u_path_prune.select),
    .prune_fork_step  (u_scl_core.u_path_unit.u_path_prune.fork_step),
    .prune_llr        (u_scl_core.u_path_unit.u_path_prune.llr),
    .prune_live       (u_scl_core.u_path_unit.u_path_prune.live),
    .prune_metric     (u_scl_core.u_path_unit.u_path_prune.metric),
    .prune_commit     (u_scl_core.u_path_unit.u_path_prune.commit),
    .prune_kept       (u_scl_core.u_path_unit.u_path_prune.kept)
);
