// ----------------------------------------------------------------------------
// tb_rate.sv : CCE buffer, rate recovery and channel buffer
// ----------------------------------------------------------------------------

module tb_rate;
  import hfs_pkg::*;
  import hfs_model_dpi_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int E_LONGEST = LLRS_PER_CCE * 16;
  localparam int FILL_LIMIT = 120;
  localparam int WAIT_LIMIT = 4000;
  localparam int MAX_REPORTS = 10;
  localparam int RANDOM_CORESETS = 100;
  localparam int AGG_LEVELS[5] = '{1, 2, 4, 8, 16};
  localparam int CORE_LOADS[4] = '{0, 30, 60, 85};
  localparam int SMALL_JOB_SIZE = 50;
  localparam string MODE_NAMES[3] = '{"repetition", "puncturing", "shortening"};

  typedef struct {
    bit pbch;
    int first_cce;
    int agg_level;
    int a_len;
  } candidate_t;

  typedef struct {
    int llr[$];
    int handle;
    int cce_count;
    string profile;
  } coreset_t;

  // ==========================================================================
  // Devices under test
  // ==========================================================================

  logic                 clk;
  logic                 rst_n;
  logic [IN_BEAT_W-1:0] s_axis_tdata;
  logic                 s_axis_tvalid;
  logic                 s_axis_tready;
  logic                 s_axis_tlast;

  hfs_stream_if stream ();
  hfs_hyp_if hyp_rate ();
  hfs_cce_rd_if cce_rd ();
  hfs_store_if store ();
  hfs_bank_if #(.L_MAX(L_LIMIT)) bank ();
  hfs_chan_if chan ();

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hfs_cce_buffer u_cce_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .stream       (stream.buffer),
      .rd           (cce_rd.buffer),
      .store        (store.buffer)
  );

  hfs_bank_array #(
      .L_MAX(L_LIMIT)
  ) u_bank_array (
      .clk  (clk),
      .rst_n(rst_n),
      .bank (bank.array),
      .store(store.array)
  );

  hfs_rate_recovery u_rate_recovery (
      .clk  (clk),
      .rst_n(rst_n),
      .hyp  (hyp_rate.dst),
      .rd   (cce_rd.reader),
      .chan (chan.writer)
  );

  hfs_chan_buffer u_chan_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .chan (chan.buffer)
  );

  hfs_front_checker u_front_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .loaded        (stream.loaded),
      .receiving     (stream.receiving),
      .cce_count     (stream.cce_count),
      .stream_error  (stream.stream_error),
      .discard       (stream.discard),
      .take          (stream.take),
      .hold          (stream.hold),
      .rd_re         (cce_rd.re),
      .rd_quad       (cce_rd.quad),
      .rd_grant      (cce_rd.grant),
      .rd_data       (cce_rd.data),
      .capture       (u_rate_recovery.capture),
      .captured      (u_rate_recovery.captured),
      .store_locked  (store.locked),
      .store_we      (store.we),
      .store_waddr   (store.waddr),
      .store_re      (store.re),
      .core_re       (bank.re),
      .core_we       (|bank.we),
      .code_valid    (1'b0),
      .hyp_valid     (hyp_rate.valid),
      .hyp_ready     (hyp_rate.ready),
      .hyp           (hyp_rate.hyp),
      .chan_we       (chan.we),
      .chan_wrow     (chan.wrow),
      .chan_fill_done(chan.fill_done),
      .chan_full     (chan.full),
      .chan_re       (chan.re),
      .chan_release  (chan.release_buf)
  );

  // ==========================================================================
  // Decode core traffic
  // ==========================================================================
  // While a job holds the buffer, the core port reads and writes LLR rows at
  // random, so store reads are denied at random and LLR writes meet the
  // store in the same macros. The port is driven after the other inputs have
  // settled, so it sees the hold of the coming edge.

  int core_read_percent;
  int core_write_percent;

  initial
    forever begin
      @(negedge clk);
      #2;
      bank.re    = 1'b0;
      bank.raddr = LLR_ROW_W'($urandom_range(LLR_ROWS - 1));
      bank.we    = '0;
      bank.waddr = LLR_ROW_W'($urandom_range(LLR_ROWS - 1));
      for (int lane = 0; lane < L_LIMIT; lane++) begin
        for (int llr = 0; llr < ROW_LLRS; llr++) begin
          bank.wdata[lane][llr] = LLR_W'($urandom());
        end
      end
      if (rst_n && stream.hold) begin
        bank.re = ($urandom_range(99) < core_read_percent);
        if ($urandom_range(99) < core_write_percent) begin
          bank.we = (2 * L_LIMIT)'($urandom());
        end
      end
    end

  // ==========================================================================
  // Results
  // ==========================================================================

  int passed;
  int failed;
  int reports;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < MAX_REPORTS) $display("ERROR %0t: %s", $time, what);
      reports++;
    end
  endfunction

  // Coverage of the stimulus
  int          agg_seen            [int];
  int          mode_seen           [int];
  int          switch_seen         [string];
  int          profile_seen        [string];
  int          long_fills;
  int          overflow_streams;
  int          mid_row_streams;
  int          discards;
  int          overlapped_streams;
  int          code_seen           [string];

  // ==========================================================================
  // Monitor
  // ==========================================================================
  // Drivers change inputs at the falling edge and everything is sampled 1 ns
  // later, so a sample describes the coming rising edge.

  int unsigned cycle;
  int unsigned accept_cycle        [$];
  int unsigned accept_denied       [$];
  int          accept_e_len        [$];
  int unsigned free_since;
  int unsigned free_denied;
  bit          full_before;
  int          error_pulses;
  int          fill_cycles         [int]    [$];
  int unsigned granted_reads;
  int unsigned denied_reads;
  int unsigned last_row_reads;
  int unsigned refusal_run;
  int unsigned longest_refusal;
  int unsigned waited_steps;
  int unsigned long_waits;
  int unsigned double_steps;
  int unsigned waited_double_steps;
  int unsigned second_writes       [int];

  always @(posedge clk) cycle <= cycle + 1;

  initial
    forever begin
      @(negedge clk);
      #1;
      if (!rst_n) begin
        check(!s_axis_tready, "s_axis_tready high in reset");
        accept_cycle.delete();
        accept_denied.delete();
        accept_e_len.delete();
        full_before = 1'b0;
        free_since  = cycle;
        free_denied = denied_reads;
      end else begin
        if (full_before && !chan.full) begin
          free_since  = cycle;
          free_denied = denied_reads;
        end
        full_before = chan.full;
        if (stream.stream_error) error_pulses++;
        if (hyp_rate.valid && hyp_rate.ready) begin
          accept_cycle.push_back(cycle);
          accept_denied.push_back(denied_reads);
          accept_e_len.push_back(int'(hyp_rate.hyp.e_len));
        end

        // Fill time without the cycles the core port took
        if (chan.fill_done) begin
          if (accept_cycle.size() == 0) begin
            check(1'b0, "fill_done without an accepted hypothesis");
          end else begin
            int unsigned start;
            int unsigned start_denied;
            int          e_len;
            start        = accept_cycle.pop_front();
            start_denied = accept_denied.pop_front();
            e_len        = accept_e_len.pop_front();
            if (free_since > start) begin
              start        = free_since;
              start_denied = free_denied;
            end
            fill_cycles[e_len].push_back(cycle - start - (denied_reads - start_denied));
          end
        end
      end
    end

  // The store grant follows the core port, which changes 2 ns after the
  // falling edge, so grants are sampled after it and not with the rest.
  initial
    forever begin
      @(negedge clk);
      #3;
      if (!rst_n) begin
        refusal_run = 0;
      end else begin
        if (store.re && store.grant) granted_reads++;
        if (store.re && !store.grant) denied_reads++;
        if (store.grant && int'(store.raddr) >= STORE_ROWS - 2) last_row_reads++;

        // Steps refused before their grant
        if (cce_rd.re && !cce_rd.grant) refusal_run++;
        if (cce_rd.re && cce_rd.grant) begin
          if (u_rate_recovery.fetch_valid && u_rate_recovery.fetch_double) double_steps++;
          if (refusal_run != 0) begin
            waited_steps++;
            if (refusal_run >= 3) long_waits++;
            if (u_rate_recovery.fetch_valid && u_rate_recovery.fetch_double) begin
              waited_double_steps++;
            end
          end
          if (refusal_run > longest_refusal) longest_refusal = refusal_run;
          refusal_run = 0;
        end
        if (u_rate_recovery.write_second) second_writes[int'(u_rate_recovery.n_log2)]++;
      end
    end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  task automatic idle_inputs();
    s_axis_tvalid    = 1'b0;
    s_axis_tlast     = 1'b0;
    s_axis_tdata     = '0;
    stream.discard   = 1'b0;
    stream.take      = 1'b0;
    stream.hold      = 1'b0;
    hyp_rate.valid   = 1'b0;
    hyp_rate.hyp     = '0;
    chan.re          = 1'b0;
    chan.raddr_a     = '0;
    chan.raddr_b     = '0;
    chan.release_buf = 1'b0;
  endtask

  task automatic reset_block(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic int random_llr(string profile);
    case (profile)
      "negative": return -32;
      "positive": return 31;
      "extreme":  return ($urandom_range(1) != 0) ? 31 : -32;
      "small":    return $urandom_range(8) - 4;
      default:    return $urandom_range(63) - 32;
    endcase
  endfunction

  // A CORESET of the given length and its model job
  function automatic coreset_t make_coreset(int llr_count, string profile);
    coreset_t coreset;
    int       beats;
    coreset.profile = profile;
    coreset.handle  = hfs_model_new();
    for (int index = 0; index < llr_count; index++) begin
      coreset.llr.push_back(random_llr(profile));
      hfs_model_push_llr(coreset.handle, coreset.llr[index]);
    end
    beats = (llr_count + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
    coreset.cce_count = (beats * LLRS_PER_BEAT) / LLRS_PER_CCE;
    if (coreset.cce_count > CCE_DEPTH) coreset.cce_count = CCE_DEPTH;
    profile_seen[profile]++;
    return coreset;
  endfunction

  // Random length: mostly whole CCEs plus a partial one, sometimes past the end
  function automatic int random_length();
    int choice;
    choice = $urandom_range(9);
    if (choice == 0) return CORESET_LLRS;
    if (choice == 1) return CORESET_LLRS + 1 + $urandom_range(300);
    return LLRS_PER_CCE * (1 + $urandom_range(CCE_DEPTH - 1)) + $urandom_range(LLRS_PER_CCE - 1);
  endfunction

  // Stream one CORESET with random gaps and check the load state at the end
  task automatic send_coreset(coreset_t coreset, int gap_percent);
    int beats;
    int errors_before;
    beats         = (coreset.llr.size() + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
    errors_before = error_pulses;
    for (int beat = 0; beat < beats; beat++) begin
      while ($urandom_range(
          99
      ) < gap_percent) begin
        @(negedge clk);
        s_axis_tvalid = 1'b0;
      end
      @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tlast  = (beat == beats - 1);
      for (int slot = 0; slot < LLRS_PER_BEAT; slot++) begin
        int index;
        index = beat * LLRS_PER_BEAT + slot;
        s_axis_tdata[slot*LLR_IN_W+:LLR_IN_W] =
            LLR_IN_W'((index < coreset.llr.size()) ? coreset.llr[index] : 0);
      end
      #1;
      while (!s_axis_tready) begin
        @(negedge clk);
        #1;
      end
      if (beat == 0 && beats > 1) begin
        @(negedge clk);
        s_axis_tvalid = 1'b0;
        #1;
        check(stream.receiving && !stream.loaded, "RECEIVING not set by the first beat");
      end
    end
    // Checked after the monitor, which counts an error pulse of the last beat
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
    #2;
    check(stream.loaded && !stream.receiving, "LOADED not set by TLAST");
    check(int'(stream.cce_count) == coreset.cce_count, $sformatf(
          "CCE_COUNT %0d, expected %0d for %0d beats", stream.cce_count, coreset.cce_count, beats));
    check(error_pulses - errors_before == ((beats > MAX_BEATS) ? 1 : 0), $sformatf(
          "%0d stream_error pulses for %0d beats", error_pulses - errors_before, beats));
    if (beats > MAX_BEATS) overflow_streams++;
    if (beats <= MAX_BEATS && beats % 2 != 0) mid_row_streams++;
  endtask

  task automatic discard_coreset();
    @(negedge clk);
    stream.discard = 1'b1;
    @(negedge clk);
    stream.discard = 1'b0;
    #1;
    check(!stream.loaded && stream.cce_count == 0, "DISCARD left LOADED or CCE_COUNT");
    discards++;
  endtask

  task automatic take_buffer();
    @(negedge clk);
    stream.take = 1'b1;
    stream.hold = 1'b1;
    @(negedge clk);
    stream.take = 1'b0;
    #1;
    check(!stream.loaded && !s_axis_tready, "take left LOADED or TREADY");
  endtask

  task automatic end_job();
    @(negedge clk);
    stream.hold = 1'b0;
  endtask

  // ==========================================================================
  // Candidates
  // ==========================================================================

  function automatic int largest_payload(int agg_level);
    int limit;
    limit = LLRS_PER_CCE * agg_level - CRC_W;
    return (limit < A_MAX) ? limit : A_MAX;
  endfunction

  function automatic candidate_t pdcch_candidate(int agg_level, int cce_count, int a_len);
    candidate_t candidate;
    candidate.pbch      = 1'b0;
    candidate.agg_level = agg_level;
    candidate.first_cce = $urandom_range(cce_count - agg_level);
    candidate.a_len     = a_len;
    return candidate;
  endfunction

  function automatic candidate_t pbch_candidate();
    candidate_t candidate;
    candidate.pbch      = 1'b1;
    candidate.agg_level = PBCH_CCES;
    candidate.first_cce = 0;
    candidate.a_len     = PBCH_A;
    return candidate;
  endfunction

  // Payload sizes at the puncturing to shortening switch are drawn often
  function automatic candidate_t random_candidate(int cce_count);
    int levels[$];
    int agg_level;
    int a_len;
    if (cce_count >= PBCH_CCES && $urandom_range(9) == 0) return pbch_candidate();
    foreach (AGG_LEVELS[index])
    if (AGG_LEVELS[index] <= cce_count) levels.push_back(AGG_LEVELS[index]);
    agg_level = levels[$urandom_range(levels.size()-1)];
    a_len     = A_MIN + $urandom_range(largest_payload(agg_level) - A_MIN);
    if ($urandom_range(3) == 0) begin
      if (agg_level == 1) a_len = 23 + $urandom_range(1);
      if (agg_level == 2) a_len = 70 + $urandom_range(1);
    end
    return pdcch_candidate(agg_level, cce_count, a_len);
  endfunction

  function automatic hyp_t make_hyp(candidate_t candidate);
    hyp_t hyp;
    hyp.tag       = DESC_IDX_W'($urandom_range(QUEUE_DEPTH - 1));
    hyp.pbch      = candidate.pbch;
    hyp.list_size = LIST_SIZE_W'(1 + $urandom_range(L_LIMIT - 1));
    hyp.first_cce = 5'(candidate.first_cce);
    hyp.agg_level = 5'(candidate.agg_level);
    hyp.e_len     = E_W'(LLRS_PER_CCE * candidate.agg_level);
    hyp.a_len     = A_W'(candidate.a_len);
    hyp.k_len     = K_W'(candidate.a_len + CRC_W);
    hyp.rnti_set  = candidate.pbch ? 32'h1 : $urandom();
    return hyp;
  endfunction

  // ==========================================================================
  // Hypothesis issue and channel check
  // ==========================================================================

  task automatic issue_hyps(candidate_t candidates[$], int gap_limit);
    foreach (candidates[index]) begin
      repeat ($urandom_range(gap_limit)) @(negedge clk);
      @(negedge clk);
      hyp_rate.valid = 1'b1;
      hyp_rate.hyp   = make_hyp(candidates[index]);
      #1;
      while (!hyp_rate.ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      hyp_rate.valid = 1'b0;
    end
  endtask

  task automatic check_fill(coreset_t coreset, candidate_t candidate, int index, int hold_limit);
    int n_log2;
    int code_len;
    int e_len;
    int mode;
    int expected[];
    int rows[$];
    int mismatches;
    int waited;
    logic [CHAN_ROW_W-1:0] row_a;
    logic [CHAN_ROW_W-1:0] row_b;
    bit pending;
    string name;

    e_len = LLRS_PER_CCE * candidate.agg_level;
    name = $sformatf(
        "%s hypothesis %0d (first %0d, AL %0d, A %0d, %s)",
        coreset.profile,
        index,
        candidate.first_cce,
        candidate.agg_level,
        candidate.a_len,
        candidate.pbch ? "PBCH" : "PDCCH"
    );

    // Wait for the fill
    waited = 0;
    @(negedge clk);
    #1;
    while (!chan.full && waited < WAIT_LIMIT) begin
      @(negedge clk);
      #1;
      waited++;
    end
    if (!chan.full) begin
      check(1'b0, {name, ": channel buffer never filled"});
      return;
    end

    // Expected channel LLRs
    n_log2 = hfs_model_code(candidate.a_len, e_len, int'(candidate.pbch));
    mode   = hfs_model_code_rm_mode();
    hfs_model_rate(coreset.handle, candidate.first_cce, candidate.agg_level, candidate.a_len,
                   int'(candidate.pbch));
    code_len = 1 << n_log2;
    expected = new[code_len];
    foreach (expected[position]) expected[position] = hfs_model_rate_llr(position);

    agg_seen[candidate.pbch?0 : candidate.agg_level]++;
    code_seen[$sformatf("AL %0d A %0d", candidate.agg_level, candidate.a_len)]++;
    mode_seen[mode]++;
    if (!candidate.pbch && ((candidate.agg_level == 1 && candidate.a_len inside {23, 24})
        || (candidate.agg_level == 2 && candidate.a_len inside {70, 71}))) begin
      switch_seen[$sformatf("AL %0d A %0d", candidate.agg_level, candidate.a_len)]++;
    end
    if (e_len == E_LONGEST) long_fills++;

    // Read every row once, two a cycle, in random order
    for (int row = 0; row < code_len / ROW_LLRS; row++) rows.push_back(row);
    rows.shuffle();
    mismatches = 0;
    pending    = 1'b0;
    while (rows.size() != 0 || pending) begin
      @(negedge clk);
      if (pending) begin
        for (int lane = 0; lane < ROW_LLRS; lane++) begin
          int got_a;
          int got_b;
          int want_a;
          int want_b;
          got_a  = int'($signed(chan.rdata_a[lane]));
          got_b  = int'($signed(chan.rdata_b[lane]));
          want_a = expected[ROW_LLRS*row_a+lane];
          want_b = expected[ROW_LLRS*row_b+lane];
          if (got_a != want_a || got_b != want_b) begin
            if (mismatches < 4) begin
              $display("  %s: rows %0d/%0d lane %0d read %0d/%0d, expected %0d/%0d", name, row_a,
                       row_b, lane, got_a, got_b, want_a, want_b);
            end
            mismatches++;
          end
        end
      end
      pending = 1'b0;
      chan.re = 1'b0;
      if (rows.size() != 0 && $urandom_range(3) != 0) begin
        row_a        = CHAN_ROW_W'(rows.pop_front());
        row_b        = (rows.size() != 0) ? CHAN_ROW_W'(rows.pop_front()) : row_a;
        chan.re      = 1'b1;
        chan.raddr_a = row_a;
        chan.raddr_b = row_b;
        pending      = 1'b1;
      end
    end
    check(mismatches == 0, $sformatf("%s: %0d channel LLRs differ", name, mismatches));

    // Hand the buffer back
    repeat ($urandom_range(hold_limit)) @(negedge clk);
    chan.re          = 1'b0;
    chan.release_buf = 1'b1;
    @(negedge clk);
    chan.release_buf = 1'b0;
  endtask

  task automatic run_job(coreset_t coreset, candidate_t candidates[$], int gap_limit,
                         int hold_limit);
    fork
      issue_hyps(candidates, gap_limit);
      begin
        foreach (candidates[index]) check_fill(coreset, candidates[index], index, hold_limit);
      end
    join
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Every level, both switch points, PBCH and repetition beyond 3N on one
  // full CORESET, one hypothesis at a time so the fill time is clean
  function automatic void directed_candidates(output candidate_t candidates[$]);
    candidates.delete();
    candidates.push_back(pdcch_candidate(16, CCE_DEPTH, A_MAX));
    candidates.push_back(pdcch_candidate(16, CCE_DEPTH, A_MIN));
    candidates.push_back(pdcch_candidate(8, CCE_DEPTH, 77));
    candidates.push_back(pdcch_candidate(4, CCE_DEPTH, A_MAX));
    candidates.push_back(pdcch_candidate(4, CCE_DEPTH, A_MIN));
    candidates.push_back(pdcch_candidate(2, CCE_DEPTH, 70));
    candidates.push_back(pdcch_candidate(2, CCE_DEPTH, 71));
    candidates.push_back(pdcch_candidate(2, CCE_DEPTH, A_MAX));
    candidates.push_back(pdcch_candidate(1, CCE_DEPTH, 23));
    candidates.push_back(pdcch_candidate(1, CCE_DEPTH, 24));
    candidates.push_back(pdcch_candidate(1, CCE_DEPTH, largest_payload(1)));
    candidates.push_back(pbch_candidate());
    candidates[0].first_cce = CCE_DEPTH - 16;
    candidates[1].first_cce = 0;
  endfunction

  task automatic test_directed();
    string      profiles  [$] = '{"negative", "positive", "extreme", "uniform"};
    coreset_t   coresets  [$];
    candidate_t candidates[$];

    // One CORESET discarded, then full CORESETs, each offered while the one
    // before is still loaded or held
    foreach (profiles[index]) coresets.push_back(make_coreset(CORESET_LLRS, profiles[index]));
    send_coreset(coresets[0], 0);
    discard_coreset();
    send_coreset(coresets[0], 10);
    foreach (coresets[index]) begin
      core_read_percent  = (index % 2 != 0) ? 50 : 0;
      core_write_percent = (index % 2 != 0) ? 30 : 0;
      fork
        begin
          take_buffer();
          directed_candidates(candidates);
          foreach (candidates[number]) begin
            candidate_t single[$];
            single.push_back(candidates[number]);
            run_job(coresets[index], single, 0, 0);
          end
          end_job();
        end
        if (index + 1 < coresets.size()) send_coreset(coresets[index+1], 10);
      join
      hfs_model_free(coresets[index].handle);
    end

    // A short stream, one that ends in the middle of a store row, one whose
    // last beat is the first dropped one, and a long one
    begin
      coreset_t coreset;
      coreset = make_coreset(LLRS_PER_CCE - 1, "uniform");
      send_coreset(coreset, 30);
      take_buffer();
      end_job();
      hfs_model_free(coreset.handle);
      coreset = make_coreset(3 * LLRS_PER_CCE, "extreme");
      send_coreset(coreset, 30);
      take_buffer();
      candidates.delete();
      candidates.push_back(pdcch_candidate(2, 3, 40));
      candidates[0].first_cce = 1;
      run_job(coreset, candidates, 0, 0);
      end_job();
      hfs_model_free(coreset.handle);
      coreset = make_coreset(CORESET_LLRS + LLRS_PER_BEAT, "uniform");
      send_coreset(coreset, 30);
      take_buffer();
      end_job();
      hfs_model_free(coreset.handle);
      coreset = make_coreset(CORESET_LLRS + 100, "uniform");
      send_coreset(coreset, 30);
      take_buffer();
      candidates.delete();
      candidates.push_back(pdcch_candidate(16, CCE_DEPTH, 99));
      run_job(coreset, candidates, 0, 0);
      end_job();
      hfs_model_free(coreset.handle);
    end
  endtask

  task automatic test_random();
    coreset_t coreset;
    coreset_t next_coreset;
    bit preloaded;
    string profiles[$] = '{"uniform", "uniform", "negative", "positive", "extreme", "small"};

    preloaded = 1'b0;
    for (int number = 0; number < RANDOM_CORESETS; number++) begin
      candidate_t candidates[$];
      int         count;
      bit         overlap;

      if (preloaded) begin
        coreset = next_coreset;
      end else begin
        coreset = make_coreset(random_length(), profiles[$urandom_range(profiles.size()-1)]);
        send_coreset(coreset, $urandom_range(50));
      end
      if ($urandom_range(9) == 0) begin
        discard_coreset();
        send_coreset(coreset, $urandom_range(50));
      end

      core_read_percent  = CORE_LOADS[$urandom_range($size(CORE_LOADS)-1)];
      core_write_percent = $urandom_range(50);
      count              = 3 + $urandom_range(9);
      for (int index = 0; index < count; index++) begin
        candidates.push_back(random_candidate(coreset.cce_count));
      end
      if (coreset.cce_count >= 16) begin
        candidates.push_back(pdcch_candidate(
                             16, coreset.cce_count, A_MIN + $urandom_range(A_MAX - A_MIN)));
        candidates.shuffle();
      end

      // Only a candidate on the last CCE reads the last store row, so every
      // full CORESET gets one, or a seed can miss that read
      if (coreset.cce_count == CCE_DEPTH) begin
        candidate_t last;
        int         level;
        bit         on_last;
        on_last = 1'b0;
        foreach (candidates[index]) begin
          if (!candidates[index].pbch &&
              candidates[index].first_cce + candidates[index].agg_level == CCE_DEPTH)
            on_last = 1'b1;
        end
        if (!on_last) begin
          level = AGG_LEVELS[$urandom_range($size(AGG_LEVELS)-1)];
          last = pdcch_candidate(level, CCE_DEPTH,
                                 A_MIN + $urandom_range(largest_payload(level) - A_MIN));
          last.first_cce = CCE_DEPTH - level;
          candidates.insert($urandom_range(candidates.size()), last);
        end
      end

      // The next CORESET is offered while this one is loaded, and must wait
      // for the end of the job
      overlap = (number + 1 < RANDOM_CORESETS) && ($urandom_range(1) != 0);
      if (overlap) begin
        next_coreset = make_coreset(random_length(), profiles[$urandom_range(profiles.size()-1)]);
        overlapped_streams++;
      end
      fork
        begin
          repeat ($urandom_range(10)) @(negedge clk);
          take_buffer();
          run_job(coreset, candidates, 30, 20);
          repeat ($urandom_range(5)) @(negedge clk);
          end_job();
        end
        if (overlap) send_coreset(next_coreset, $urandom_range(30));
      join
      preloaded = overlap;
      hfs_model_free(coreset.handle);
    end
  endtask

  // Reset in mid-stream, in mid-fill and with the channel buffer full, each
  // followed by a beat in the first cycle after reset
  task automatic test_reset();
    coreset_t   coreset;
    candidate_t candidates[$];

    core_read_percent  = 50;
    core_write_percent = 30;
    for (int round = 0; round < 3; round++) begin
      coreset = make_coreset(CORESET_LLRS, "uniform");
      if (round == 0) begin
        fork
          send_coreset(coreset, 20);
          begin
            repeat (100 + $urandom_range(100)) @(negedge clk);
          end
        join_any
        disable fork;
      end else begin
        send_coreset(coreset, 0);
        take_buffer();
        candidates.delete();
        candidates.push_back(pdcch_candidate(16, CCE_DEPTH, A_MAX));
        fork
          issue_hyps(candidates, 0);
        join_none
        if (round == 1) repeat (20 + $urandom_range(60)) @(negedge clk);
        else begin
          while (!chan.full) @(negedge clk);
        end
        disable fork;
      end
      hfs_model_free(coreset.handle);

      // Reset with a beat waiting
      @(negedge clk);
      rst_n = 1'b0;
      idle_inputs();
      s_axis_tvalid = 1'b1;
      s_axis_tlast  = 1'b0;
      repeat (3) begin
        @(negedge clk);
        #1;
        check(!s_axis_tready, "s_axis_tready high in reset");
      end
      @(negedge clk);
      rst_n = 1'b1;
      #1;
      check(s_axis_tready && hyp_rate.ready && !chan.full,
            "not ready in the first cycle after reset");
      check(!stream.loaded && !stream.receiving && stream.cce_count == 0,
            "load state survived reset");

      // That beat opens a fresh CORESET
      coreset = make_coreset(CORESET_LLRS, "uniform");
      for (int slot = 0; slot < LLRS_PER_BEAT; slot++) begin
        s_axis_tdata[slot*LLR_IN_W+:LLR_IN_W] = LLR_IN_W'(coreset.llr[slot]);
      end
      @(negedge clk);
      s_axis_tvalid = 1'b0;
      #1;
      check(stream.receiving, "beat in the first cycle after reset not taken");
      send_coreset_tail(coreset.llr[LLRS_PER_BEAT:$]);
      take_buffer();
      candidates.delete();
      candidates.push_back(pdcch_candidate(16, CCE_DEPTH, A_MAX));
      candidates.push_back(pdcch_candidate(2, CCE_DEPTH, 71));
      candidates.push_back(pdcch_candidate(1, CCE_DEPTH, 23));
      run_job(coreset, candidates, 5, 5);
      end_job();
      hfs_model_free(coreset.handle);
    end
  endtask

  // The rest of a CORESET whose first beat has gone already
  task automatic send_coreset_tail(int llr[$]);
    int beats;
    beats = (llr.size() + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      s_axis_tvalid = 1'b1;
      s_axis_tlast  = (beat == beats - 1);
      for (int slot = 0; slot < LLRS_PER_BEAT; slot++) begin
        s_axis_tdata[slot*LLR_IN_W+:LLR_IN_W] = LLR_IN_W'(llr[beat*LLRS_PER_BEAT+slot]);
      end
      #1;
      while (!s_axis_tready) begin
        @(negedge clk);
        #1;
      end
    end
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
    #1;
    check(stream.loaded && int'(stream.cce_count) == CCE_DEPTH, "CORESET after reset not loaded");
  endtask

  // Every payload size at levels 1 and 2 at every first CCE, under bursts of
  // core reads
  task automatic test_small_codes();
    string      profiles   [$] = '{"uniform", "extreme", "uniform", "small"};
    candidate_t pool       [$];
    bit         modulating;

    // Candidates, with N and the mode cross-checked against the rate rule
    for (int agg_level = 1; agg_level <= 2; agg_level++) begin
      for (int a_len = A_MIN; a_len <= largest_payload(agg_level); a_len++) begin
        int e_len;
        int k_len;
        int n_log2;
        int mode;
        int rule_mode;
        e_len     = LLRS_PER_CCE * agg_level;
        k_len     = a_len + CRC_W;
        rule_mode = (16 * k_len <= 7 * e_len) ? int'(RM_PUNCTURING) : int'(RM_SHORTENING);
        n_log2    = hfs_model_code(a_len, e_len, 0);
        mode      = hfs_model_code_rm_mode();
        check(n_log2 == 6 + agg_level, $sformatf(
              "model gives N = %0d for AL %0d A %0d", 1 << n_log2, agg_level, a_len));
        check(mode == rule_mode, $sformatf(
              "model gives %s for AL %0d A %0d", MODE_NAMES[mode], agg_level, a_len));
        for (int first_cce = 0; first_cce <= CCE_DEPTH - agg_level; first_cce++) begin
          candidate_t candidate;
          candidate           = pdcch_candidate(agg_level, CCE_DEPTH, a_len);
          candidate.first_cce = first_cce;
          pool.push_back(candidate);
        end
      end
    end
    pool.shuffle();

    // Core read load changes in bursts, from idle to fully blocked
    modulating = 1'b1;
    fork
      while (modulating) begin
        int choice;
        int length;
        choice = $urandom_range(9);
        length = 1 + $urandom_range(30);
        if (choice < 2) core_read_percent = 0;
        else if (choice < 4) begin
          core_read_percent = 100;
          length            = 2 + $urandom_range(10);
        end else core_read_percent = 50 + $urandom_range(45);
        core_write_percent = $urandom_range(50);
        repeat (length) @(negedge clk);
      end

      // Jobs of about 50 candidates, with a few N = 512 ones mixed in
      begin
        for (int job = 0; pool.size() != 0; job++) begin
          coreset_t   coreset;
          candidate_t candidates[$];
          coreset = make_coreset(CORESET_LLRS, profiles[job%profiles.size()]);
          send_coreset(coreset, $urandom_range(20));
          while (pool.size() != 0 && candidates.size() < SMALL_JOB_SIZE) begin
            if ($urandom_range(9) == 0) begin
              int agg_level;
              int a_len;
              agg_level = AGG_LEVELS[2+$urandom_range(2)];
              a_len     = A_MIN + $urandom_range(A_MAX - A_MIN);
              candidates.push_back(pdcch_candidate(agg_level, CCE_DEPTH, a_len));
            end
            candidates.push_back(pool.pop_front());
          end
          take_buffer();
          run_job(coreset, candidates, 2, 3);
          end_job();
          hfs_model_free(coreset.handle);
        end
        modulating = 1'b0;
      end
    join
    core_read_percent  = 0;
    core_write_percent = 0;
  endtask

  // ==========================================================================
  // Summary
  // ==========================================================================

  task automatic report_coverage(string test);
    int shortest;
    int longest;

    foreach (fill_cycles[e_len]) begin
      shortest = fill_cycles[e_len].min() [0];
      longest  = fill_cycles[e_len].max() [0];
      $display("fill time, E = %4d: %3d fills, %0d to %0d cycles", e_len,
               fill_cycles[e_len].size(), shortest, longest);
    end
    if (fill_cycles.exists(E_LONGEST)) begin
      foreach (fill_cycles[E_LONGEST][index]) begin
        check(fill_cycles[E_LONGEST][index] <= FILL_LIMIT, $sformatf(
              "fill of E = %0d took %0d cycles", E_LONGEST, fill_cycles[E_LONGEST][index]));
      end
    end

    foreach (agg_seen[level]) begin
      $display("hypotheses of %s: %0d", (level == 0) ? "PBCH" : $sformatf("level %0d", level),
               agg_seen[level]);
    end
    foreach (mode_seen[mode]) begin
      $display("hypotheses in %s: %0d", MODE_NAMES[mode], mode_seen[mode]);
    end
    foreach (switch_seen[point]) $display("switch point %s: %0d", point, switch_seen[point]);
    foreach (profile_seen[profile]) begin
      $display("CORESETs of %s LLRs: %0d", profile, profile_seen[profile]);
    end
    $display("streams past 32 CCEs %0d, ending in a row %0d, discards %0d, overlapped streams %0d",
             overflow_streams, mid_row_streams, discards, overlapped_streams);
    $display("store reads granted %0d, denied %0d, reaching the last row %0d", granted_reads,
             denied_reads, last_row_reads);
    $display("steps granted after a refusal %0d, after three or more %0d, longest wait %0d",
             waited_steps, long_waits, longest_refusal);
    $display("two-cycle steps %0d, granted after a refusal %0d", double_steps, waited_double_steps);
    foreach (second_writes[n_log2]) begin
      $display("second write cycles at N = %0d: %0d", 1 << n_log2, second_writes[n_log2]);
    end

    if (test == "reset") return;
    if (test == "small_codes") begin
      for (int agg_level = 1; agg_level <= 2; agg_level++) begin
        for (int a_len = A_MIN; a_len <= largest_payload(agg_level); a_len++) begin
          string code;
          int    fills;
          code  = $sformatf("AL %0d A %0d", agg_level, a_len);
          fills = code_seen.exists(code) ? code_seen[code] : 0;
          check(fills == CCE_DEPTH - agg_level + 1, $sformatf(
                "%s filled %0d times, expected %0d", code, fills, CCE_DEPTH - agg_level + 1));
        end
      end
      check(mode_seen.exists(int'(RM_PUNCTURING)) && mode_seen.exists(int'(RM_SHORTENING)),
            "puncturing or shortening unused");
      check(second_writes.exists(7) && second_writes.exists(8),
            "no two-cycle step at N = 128 or N = 256");
      check(denied_reads != 0, "no store read denied");
      check(long_waits != 0, "no step refused three cycles in a row");
      check(waited_double_steps != 0, "no two-cycle step waited for its grant");
      check(last_row_reads != 0, "no read of the last store row");
      return;
    end
    foreach (AGG_LEVELS[index]) begin
      check(agg_seen.exists(AGG_LEVELS[index]), $sformatf(
            "no hypothesis of level %0d", AGG_LEVELS[index]));
    end
    check(agg_seen.exists(0), "no PBCH hypothesis");
    for (int mode = 0; mode < 3; mode++)
      check(mode_seen.exists(mode), $sformatf("mode %0d unused", mode));
    check(switch_seen.exists("AL 1 A 23") && switch_seen.exists("AL 1 A 24") && switch_seen.exists(
          "AL 2 A 70") && switch_seen.exists("AL 2 A 71"), "switch points not all reached");
    check(long_fills != 0 && fill_cycles.exists(E_LONGEST), "no fill beyond 3N");
    check(profile_seen.exists("negative") && profile_seen.exists("positive"),
          "no full-scale CORESET");
    check(overflow_streams != 0, "no stream past 32 CCEs");
    check(mid_row_streams != 0, "no stream ending in the middle of a row");
    check(denied_reads != 0, "no store read denied");
    check(last_row_reads != 0, "no read of the last store row");
  endtask

  initial begin
    string test;
    int    seed;

    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_rate: test %s, seed %0d", test, seed);

    rst_n = 1'b0;
    idle_inputs();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "directed":    test_directed();
      "random":      test_random();
      "reset":       test_reset();
      "small_codes": test_small_codes();
      default:       check(1'b0, {"unknown test ", test});
    endcase

    repeat (4) @(negedge clk);
    report_coverage(test);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (2_000_000) @(posedge clk);
    check(1'b0, "watchdog expired");
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1);
  end

endmodule
