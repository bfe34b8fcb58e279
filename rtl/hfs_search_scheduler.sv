// ----------------------------------------------------------------------------
// hfs_search_scheduler.sv : descriptor scan, deduplication, budget, record order
// ----------------------------------------------------------------------------

module hfs_search_scheduler
  import hfs_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          hfs_cfg_if.sched      cfg,
          hfs_stream_if.sched   stream,
          hfs_desc_if.sched     desc,
          hfs_hyp_if.src        hyp_code,
          hfs_hyp_if.src        hyp_rate,
          hfs_record_cmd_if.src record_cmd
);

  // ==========================================================================
  // Types and helpers
  // ==========================================================================

  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_LOAD,
    JOB_RUN,
    JOB_FINISH
  } job_state_e;

  typedef enum logic [1:0] {
    ISSUE_SCAN,
    ISSUE_LOAD,
    ISSUE_WAIT,
    ISSUE_DONE
  } issue_state_e;

  typedef enum logic [1:0] {
    RECORD_SCAN,
    RECORD_MEMBERS,
    RECORD_DONE
  } record_state_e;

  typedef logic [QUEUE_DEPTH-1:0] desc_set_t;

  // Hypothesis key
  typedef struct packed {
    logic [4:0]     first_cce;
    logic [4:0]     agg_level;
    logic [A_W-1:0] payload;
  } key_t;

  localparam int GROUP_SIZE = 8;
  localparam int GROUPS = QUEUE_DEPTH / GROUP_SIZE;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int MEMBER_W = $clog2(GROUP_SIZE);
  localparam logic [CCE_COUNT_W-1:0] PBCH_MIN_CCES = CCE_COUNT_W'(PBCH_CCES);
  localparam logic [4:0] PBCH_AGG_LEVEL = 5'(PBCH_CCES);

  // E = 108 AL for the five legal levels, zero for any other value
  function automatic logic [E_W-1:0] soft_bits(logic [4:0] agg_level);
    case (agg_level)
      5'd1:    return E_W'(LLRS_PER_CCE);
      5'd2:    return E_W'(2 * LLRS_PER_CCE);
      5'd4:    return E_W'(4 * LLRS_PER_CCE);
      5'd8:    return E_W'(8 * LLRS_PER_CCE);
      5'd16:   return E_W'(16 * LLRS_PER_CCE);
      default: return '0;
    endcase
  endfunction

  function automatic logic desc_valid(desc_t entry, logic [CCE_COUNT_W-1:0] loaded_cces,
                                      logic [RNTI_LISTS-1:0] lists_on);
    logic [E_W-1:0] e_len;
    logic [CCE_COUNT_W:0] end_cce;
    logic [E_W-1:0] k_len;
    e_len   = soft_bits(entry.agg_level);
    end_cce = (CCE_COUNT_W + 1)'(entry.first_cce) + (CCE_COUNT_W + 1)'(entry.agg_level);
    k_len   = E_W'(entry.payload) + E_W'(CRC_W);
    return (e_len != '0)
        && (entry.payload >= A_W'(A_MIN))
        && (entry.payload <= A_W'(A_MAX))
        && (end_cce <= (CCE_COUNT_W + 1)'(loaded_cces))
        && (k_len <= e_len)
        && lists_on[entry.rnti_list];
  endfunction

  // Parallel key comparison against every valid descriptor
  function automatic desc_set_t members_of(key_t key, desc_t [QUEUE_DEPTH-1:0] entries,
                                           desc_set_t valid);
    desc_set_t members;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      members[i] = valid[i]
          && (entries[i].first_cce == key.first_cce)
          && (entries[i].agg_level == key.agg_level)
          && (entries[i].payload == key.payload);
    end
    return members;
  endfunction

  // Lowest set bit, found per group of eight to keep the chain short
  function automatic logic [DESC_IDX_W-1:0] lowest_member(desc_set_t set);
    logic [GROUPS-1:0] group_any;
    logic [GROUP_W-1:0] group;
    logic [MEMBER_W-1:0] member;
    logic [GROUP_SIZE-1:0] group_bits;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |set[g*GROUP_SIZE+:GROUP_SIZE];
    end
    group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group = GROUP_W'(g);
      end
    end
    group_bits = set[group*GROUP_SIZE+:GROUP_SIZE];
    member = '0;
    for (int m = GROUP_SIZE - 1; m >= 0; m--) begin
      if (group_bits[m]) begin
        member = MEMBER_W'(m);
      end
    end
    return DESC_IDX_W'(group) * DESC_IDX_W'(GROUP_SIZE) + DESC_IDX_W'(member);
  endfunction

  // First position after pos whose entry is in set, or count when none is.
  // The scans jump over entries they would only step past, so a queue that
  // ends in members of earlier hypotheses does not delay the end of the job.
  function automatic logic [DESC_IDX_W-1:0] next_position(desc_set_t set,
                                                          logic [DESC_IDX_W-1:0] pos,
                                                          logic [DESC_IDX_W-1:0] count);
    desc_set_t ahead;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      ahead[i] = set[i] && (DESC_IDX_W'(i) > pos) && (DESC_IDX_W'(i) < count);
    end
    return (ahead == '0) ? count : lowest_member(ahead);
  endfunction

  function automatic desc_t pbch_desc();
    desc_t entry;
    entry.first_cce = '0;
    entry.agg_level = PBCH_AGG_LEVEL;
    entry.payload   = A_W'(PBCH_A);
    entry.rnti_list = '0;
    return entry;
  endfunction

  // ==========================================================================
  // Job sequence
  // ==========================================================================

  job_state_e                     job_state_q;
  job_state_e                     job_state_d;
  logic                           hold_q;
  logic                           job_done_q;
  logic                           pbch_q;
  logic                           pbch_ok_q;
  desc_set_t                      valid_q;
  logic                           take;
  logic                           scans_done;

  issue_state_e                   issue_state_q;
  record_state_e                  record_state_q;
  logic                           cmd_valid_q;

  logic          [RNTI_LISTS-1:0] list_enabled;
  desc_set_t                      valid_d;

  always_comb begin
    for (int l = 0; l < RNTI_LISTS; l++) begin
      list_enabled[l] = |cfg.rnti_enable[l*RNTI_PER_LIST+:RNTI_PER_LIST];
    end
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      valid_d[i] = (DESC_IDX_W'(i) < desc.count) &&
          desc_valid(desc.entries[i], stream.cce_count, list_enabled);
    end
  end

  assign take = (job_state_q == JOB_LOAD) && cfg.busy && stream.loaded;
  assign scans_done = (issue_state_q == ISSUE_DONE) && (record_state_q == RECORD_DONE)
      && !cmd_valid_q;

  always_comb begin
    job_state_d = job_state_q;
    case (job_state_q)
      JOB_IDLE: begin
        if (cfg.start) begin
          if ((cfg.mode == MODE_PDCCH) && (desc.count == '0)) begin
            job_state_d = JOB_FINISH;
          end else begin
            job_state_d = JOB_LOAD;
          end
        end
      end
      JOB_LOAD: begin
        if (stream.loaded) begin
          job_state_d = JOB_RUN;
        end
      end
      JOB_RUN: begin
        if (scans_done) begin
          job_state_d = JOB_FINISH;
        end
      end
      JOB_FINISH: begin
        if (record_cmd.drained) begin
          job_state_d = JOB_IDLE;
        end
      end
      default: job_state_d = JOB_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_state_q <= JOB_IDLE;
      hold_q      <= 1'b0;
      job_done_q  <= 1'b0;
      pbch_q      <= 1'b0;
      pbch_ok_q   <= 1'b0;
      valid_q     <= '0;
    end else begin
      job_state_q <= job_state_d;
      job_done_q  <= (job_state_q == JOB_FINISH) && record_cmd.drained;
      if (take) begin
        hold_q    <= 1'b1;
        pbch_q    <= cfg.mode == MODE_PBCH;
        pbch_ok_q <= stream.cce_count >= PBCH_MIN_CCES;
        valid_q   <= valid_d;
      end else if (job_done_q) begin
        hold_q <= 1'b0;
      end
    end
  end

  assign stream.take  = take;
  assign stream.hold  = hold_q;
  assign cfg.job_done = job_done_q;

  // ==========================================================================
  // Hypothesis issue
  // ==========================================================================
  // This scan runs ahead of the record scan, so the next hypothesis is built
  // and rate-recovered while the current one decodes.

  issue_state_e                  issue_state_d;
  logic         [DESC_IDX_W-1:0] issue_pos_q;
  logic         [DESC_IDX_W-1:0] issue_pos_d;
  desc_set_t                     issue_covered_q;
  desc_set_t                     issue_covered_d;
  logic         [DESC_IDX_W-1:0] issued_q;
  logic         [DESC_IDX_W-1:0] issued_d;
  desc_set_t                     issue_members_q;
  desc_set_t                     issue_members_d;
  desc_t                         issue_desc_q;
  desc_t                         issue_desc_d;
  hyp_t                          hyp_q;
  hyp_t                          hyp_d;
  logic                          code_pending_q;
  logic                          code_pending_d;
  logic                          rate_pending_q;
  logic                          rate_pending_d;
  logic                          inc_decoded_d;
  logic                          inc_decoded_q;

  logic         [RNTI_LISTS-1:0] issue_lists;
  hyp_t                          issue_hyp;
  hyp_t                          pbch_hyp;
  logic                          code_still;
  logic                          rate_still;

  // RNTI set of the hypothesis: enabled entries of every member's list
  always_comb begin
    issue_lists = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (issue_members_q[i]) begin
        issue_lists[desc.entries[i].rnti_list] = 1'b1;
      end
    end

    issue_hyp           = '0;
    issue_hyp.tag       = issue_pos_q;
    issue_hyp.pbch      = 1'b0;
    issue_hyp.list_size = cfg.list_size;
    issue_hyp.first_cce = issue_desc_q.first_cce;
    issue_hyp.agg_level = issue_desc_q.agg_level;
    issue_hyp.e_len     = soft_bits(issue_desc_q.agg_level);
    issue_hyp.a_len     = issue_desc_q.payload;
    issue_hyp.k_len     = issue_desc_q.payload + K_W'(CRC_W);
    for (int e = 0; e < RNTI_ENTRIES; e++) begin
      issue_hyp.rnti_set[e] = cfg.rnti_enable[e] && issue_lists[e/RNTI_PER_LIST];
    end

    pbch_hyp           = '0;
    pbch_hyp.tag       = '0;
    pbch_hyp.pbch      = 1'b1;
    pbch_hyp.list_size = cfg.list_size;
    pbch_hyp.first_cce = '0;
    pbch_hyp.agg_level = PBCH_AGG_LEVEL;
    pbch_hyp.e_len     = E_W'(PBCH_E);
    pbch_hyp.a_len     = A_W'(PBCH_A);
    pbch_hyp.k_len     = K_W'(PBCH_K);
    pbch_hyp.rnti_set  = RNTI_ENTRIES'(1'b1);
  end

  desc_t                  issue_entry;
  key_t                   issue_key;
  logic  [DESC_IDX_W-1:0] issue_next;

  assign issue_entry = desc.entries[issue_pos_q];
  assign issue_key   = '{issue_entry.first_cce, issue_entry.agg_level, issue_entry.payload};

  assign issue_next  = next_position(valid_q & ~issue_covered_q, issue_pos_q, desc.count);
  assign code_still  = code_pending_q && !hyp_code.ready;
  assign rate_still  = rate_pending_q && !hyp_rate.ready;

  always_comb begin
    issue_state_d   = issue_state_q;
    issue_pos_d     = issue_pos_q;
    issue_covered_d = issue_covered_q;
    issued_d        = issued_q;
    issue_members_d = issue_members_q;
    issue_desc_d    = issue_desc_q;
    hyp_d           = hyp_q;
    code_pending_d  = code_still;
    rate_pending_d  = rate_still;
    inc_decoded_d   = 1'b0;

    case (issue_state_q)
      ISSUE_SCAN: begin
        if (pbch_q) begin
          if (pbch_ok_q && (issued_q == '0)) begin
            hyp_d          = pbch_hyp;
            code_pending_d = 1'b1;
            rate_pending_d = 1'b1;
            issued_d       = issued_q + 1'b1;
            inc_decoded_d  = 1'b1;
            issue_state_d  = ISSUE_WAIT;
          end else begin
            issue_state_d = ISSUE_DONE;
          end
        end else if ((issue_pos_q >= desc.count) || (issued_q >= cfg.budget)) begin
          issue_state_d = ISSUE_DONE;
        end else if (valid_q[issue_pos_q] && !issue_covered_q[issue_pos_q]) begin
          issue_desc_d    = issue_entry;
          issue_members_d = members_of(issue_key, desc.entries, valid_q);
          issue_state_d   = ISSUE_LOAD;
        end else begin
          issue_pos_d = issue_next;
        end
      end
      ISSUE_LOAD: begin
        hyp_d           = issue_hyp;
        code_pending_d  = 1'b1;
        rate_pending_d  = 1'b1;
        issue_covered_d = issue_covered_q | issue_members_q;
        issued_d        = issued_q + 1'b1;
        issue_pos_d     = issue_pos_q + 1'b1;
        inc_decoded_d   = 1'b1;
        issue_state_d   = ISSUE_WAIT;
      end
      ISSUE_WAIT: begin
        if (!code_still && !rate_still) begin
          issue_state_d = ISSUE_SCAN;
        end
      end
      ISSUE_DONE: ;
      default: issue_state_d = ISSUE_DONE;
    endcase

    if (take) begin
      issue_state_d   = ISSUE_SCAN;
      issue_pos_d     = '0;
      issue_covered_d = '0;
      issued_d        = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_state_q   <= ISSUE_DONE;
      issue_pos_q     <= '0;
      issue_covered_q <= '0;
      issued_q        <= '0;
      issue_members_q <= '0;
      issue_desc_q    <= '0;
      hyp_q           <= '0;
      code_pending_q  <= 1'b0;
      rate_pending_q  <= 1'b0;
      inc_decoded_q   <= 1'b0;
    end else begin
      issue_state_q   <= issue_state_d;
      issue_pos_q     <= issue_pos_d;
      issue_covered_q <= issue_covered_d;
      issued_q        <= issued_d;
      issue_members_q <= issue_members_d;
      issue_desc_q    <= issue_desc_d;
      hyp_q           <= hyp_d;
      code_pending_q  <= code_pending_d;
      rate_pending_q  <= rate_pending_d;
      inc_decoded_q   <= inc_decoded_d;
    end
  end

  assign hyp_code.valid = code_pending_q;
  assign hyp_code.hyp   = hyp_q;
  assign hyp_rate.valid = rate_pending_q;
  assign hyp_rate.hyp   = hyp_q;

  // ==========================================================================
  // Record order
  // ==========================================================================
  // Applies the same validity, key and budget rules as the issue scan, so the
  // n-th hypothesis issued is the n-th one whose records are placed here.

  record_state_e                  record_state_d;
  logic          [DESC_IDX_W-1:0] record_pos_q;
  logic          [DESC_IDX_W-1:0] record_pos_d;
  desc_set_t                      record_covered_q;
  desc_set_t                      record_covered_d;
  logic          [DESC_IDX_W-1:0] placed_q;
  logic          [DESC_IDX_W-1:0] placed_d;
  desc_set_t                      pending_q;
  desc_set_t                      pending_d;
  logic                           cmd_valid_d;
  rec_cmd_t                       cmd_q;
  rec_cmd_t                       cmd_d;
  logic                           inc_invalid_d;
  logic                           inc_skipped_d;
  logic                           inc_duplicate_d;
  logic                           inc_invalid_q;
  logic                           inc_skipped_q;
  logic                           inc_duplicate_q;

  logic                           slot_free;
  logic          [DESC_IDX_W-1:0] member_index;
  desc_set_t                      member_bit;
  desc_set_t                      pending_left;
  rec_cmd_t                       single_cmd;

  desc_t                          record_entry;
  key_t                           record_key;
  logic          [DESC_IDX_W-1:0] record_next;

  assign record_entry = desc.entries[record_pos_q];
  assign record_key   = '{record_entry.first_cce, record_entry.agg_level, record_entry.payload};
  assign record_next  = next_position(~(valid_q & record_covered_q), record_pos_q, desc.count);
  assign slot_free    = !cmd_valid_q || record_cmd.ready;
  assign member_index = lowest_member(pending_q);
  assign member_bit   = desc_set_t'(1) << member_index;
  assign pending_left = pending_q & ~member_bit;

  // SKIPPED or INVALID record at the scan position
  always_comb begin
    single_cmd              = '0;
    single_cmd.index        = record_pos_q;
    single_cmd.first_member = record_pos_q;
    single_cmd.desc         = record_entry;
    single_cmd.kind         = valid_q[record_pos_q] ? CMD_SKIPPED : CMD_INVALID;
  end

  always_comb begin
    record_state_d   = record_state_q;
    record_pos_d     = record_pos_q;
    record_covered_d = record_covered_q;
    placed_d         = placed_q;
    pending_d        = pending_q;
    cmd_valid_d      = cmd_valid_q && !record_cmd.ready;
    cmd_d            = cmd_q;
    inc_invalid_d    = 1'b0;
    inc_skipped_d    = 1'b0;
    inc_duplicate_d  = 1'b0;

    case (record_state_q)
      RECORD_SCAN: begin
        if (pbch_q) begin
          if (slot_free) begin
            cmd_d             = '0;
            cmd_d.kind        = pbch_ok_q ? CMD_MEMBER : CMD_INVALID;
            cmd_d.pbch        = 1'b1;
            cmd_d.last_member = pbch_ok_q;
            cmd_d.desc        = pbch_desc();
            cmd_valid_d       = 1'b1;
            inc_invalid_d     = !pbch_ok_q;
            record_state_d    = RECORD_DONE;
          end
        end else if (record_pos_q >= desc.count) begin
          record_state_d = RECORD_DONE;
        end else if (valid_q[record_pos_q] && record_covered_q[record_pos_q]) begin
          record_pos_d = record_next;
        end else if (valid_q[record_pos_q] && (placed_q < cfg.budget)) begin
          pending_d      = members_of(record_key, desc.entries, valid_q);
          placed_d       = placed_q + 1'b1;
          record_state_d = RECORD_MEMBERS;
        end else if (slot_free) begin
          cmd_d         = single_cmd;
          cmd_valid_d   = 1'b1;
          inc_invalid_d = !valid_q[record_pos_q];
          inc_skipped_d = valid_q[record_pos_q];
          record_pos_d  = record_pos_q + 1'b1;
        end
      end
      RECORD_MEMBERS: begin
        if (slot_free) begin
          cmd_d              = '0;
          cmd_d.kind         = CMD_MEMBER;
          cmd_d.last_member  = pending_left == '0;
          cmd_d.index        = member_index;
          cmd_d.first_member = record_pos_q;
          cmd_d.desc         = desc.entries[member_index];
          cmd_valid_d        = 1'b1;
          inc_duplicate_d    = member_index != record_pos_q;
          pending_d          = pending_left;
          record_covered_d   = record_covered_q | member_bit;
          if (pending_left == '0) begin
            record_pos_d   = record_pos_q + 1'b1;
            record_state_d = RECORD_SCAN;
          end
        end
      end
      RECORD_DONE: ;
      default: record_state_d = RECORD_DONE;
    endcase

    if (take) begin
      record_state_d   = RECORD_SCAN;
      record_pos_d     = '0;
      record_covered_d = '0;
      placed_d         = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_state_q   <= RECORD_DONE;
      record_pos_q     <= '0;
      record_covered_q <= '0;
      placed_q         <= '0;
      pending_q        <= '0;
      cmd_valid_q      <= 1'b0;
      cmd_q            <= '0;
      inc_invalid_q    <= 1'b0;
      inc_skipped_q    <= 1'b0;
      inc_duplicate_q  <= 1'b0;
    end else begin
      record_state_q   <= record_state_d;
      record_pos_q     <= record_pos_d;
      record_covered_q <= record_covered_d;
      placed_q         <= placed_d;
      pending_q        <= pending_d;
      cmd_valid_q      <= cmd_valid_d;
      cmd_q            <= cmd_d;
      inc_invalid_q    <= inc_invalid_d;
      inc_skipped_q    <= inc_skipped_d;
      inc_duplicate_q  <= inc_duplicate_d;
    end
  end

  assign record_cmd.valid  = cmd_valid_q;
  assign record_cmd.cmd    = cmd_q;

  assign cfg.inc_decoded   = inc_decoded_q;
  assign cfg.inc_duplicate = inc_duplicate_q;
  assign cfg.inc_skipped   = inc_skipped_q;
  assign cfg.inc_invalid   = inc_invalid_q;

endmodule
