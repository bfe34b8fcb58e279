// ----------------------------------------------------------------------------
// hfs_tb_corner_pkg.sv : payload-size, job-end and overflow corner tests
// ----------------------------------------------------------------------------

package hfs_tb_corner_pkg;

  import hfs_pkg::*;
  import hfs_model_dpi_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_tb_directed_pkg::*;

  // ==========================================================================
  // Bench-side DCI encoder
  // ==========================================================================

  // verilog_format: off
  localparam int SUBBLOCK_PATTERN[SUBBLOCKS] = '{
      0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
      12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31
  };
  // verilog_format: on

  // Soft-bit profiles of an encoded candidate
  localparam int PROFILE_FULL = 0;
  localparam int PROFILE_SMALL = 2;
  localparam int PROFILE_FLIPS = 3;

  // Rate-matched code bits of one DCI under an RNTI. The frozen set, the
  // interleaver pattern and the CRC rows come from the model, which the
  // code-tables check holds against py3gpp. The polar transform, the RNTI
  // mask, the sub-block interleaver and the bit selection are the bench's own.
  function automatic int_list_t encode_dci(int payload, int level, int rnti, int bits[$]);
    int        e = LLRS_PER_CCE * level;
    int        n = 1 << hfs_model_code(payload, e, 0);
    int        mode = hfs_model_code_rm_mode();
    int        crc = hfs_model_code_crc_init();
    int        block                                  [K_MAX];
    int        word                                   [N_MAX];
    int        placed = 0;
    int_list_t code_bits;

    // CRC, with the RNTI on its last 16 bits
    for (int i = 0; i < payload; i++) begin
      block[i] = bits[i];
      if (bits[i] != 0) crc ^= hfs_model_crc_row(payload + CRC_W - 1 - i);
    end
    for (int j = 0; j < CRC_W; j++) begin
      int mask = j >= 8 ? (rnti >> (RNTI_W - 1 - (j - 8))) & 1 : 0;
      block[payload+j] = ((crc >> (CRC_W - 1 - j)) & 1) ^ mask;
    end

    // Information positions in ascending order
    for (int p = 0; p < n; p++) begin
      word[p] = 0;
      if (hfs_model_code_frozen(p) == 0) begin
        if (placed < payload + CRC_W) word[p] = block[hfs_model_code_pi(placed)];
        placed++;
      end
    end
    if (placed != payload + CRC_W) return code_bits;

    // Polar transform
    for (int span = 1; span < n; span *= 2) begin
      for (int i = 0; i < n; i += 2 * span) begin
        for (int j = i; j < i + span; j++) word[j] ^= word[j+span];
      end
    end

    // Sub-block interleaver and bit selection
    for (int k = 0; k < e; k++) begin
      int m = mode == int'(RM_REPETITION) ? k % n : mode == int'(RM_PUNCTURING) ? k + n - e : k;
      int width = n / SUBBLOCKS;
      code_bits.push_back(word[SUBBLOCK_PATTERN[m/width]*width+m%width]);
    end
    return code_bits;
  endfunction

  // ==========================================================================
  // Corner tests
  // ==========================================================================

  class tb_candidate;
    int first;
    int level;
    int payload;
    int rnti;
    int profile;
    int bits[$];
  endclass

  typedef tb_candidate candidate_list_t[$];

  class tb_corner extends tb_directed;
    int points[string];
    int latencies[longint];

    // Encoded candidates of the job in flight, and the truth of each descriptor
    candidate_list_t plan;
    int expect_found[$];
    int expect_rnti[$];
    int owner[$];
    int tlast_errors;
    bit tlast_watch;

    function new(tb_env environment);
      super.new(environment);
    endfunction

    task automatic run(string name, string job_path);
      env.apply_pins();
      case (name)
        "clean_sizes", "end_restart", "overflow_race", "tlast_start", "reset_end": begin
          watch_tlast();
          if (name == "clean_sizes") test_clean_sizes();
          else if (name == "end_restart") test_end_restart();
          else if (name == "tlast_start") test_tlast_start();
          else if (name == "reset_end") test_reset_end();
          else test_overflow_race();
          tlast_watch = 1'b0;
          check(tlast_errors == 0, $sformatf(
                "m_axis_tlast low whenever m_axis_tvalid is low (%0d cycles high)", tlast_errors));
        end
        default: super.run(name, job_path);
      endcase
    endtask

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------

    task automatic watch_tlast();
      tlast_watch  = 1'b1;
      tlast_errors = 0;
      fork
        while (tlast_watch) begin
          @(posedge env.vif.clk);
          if (env.vif.rst_n && !env.vif.m_axis_tvalid && env.vif.m_axis_tlast) tlast_errors++;
        end
      join_none
    endtask

    function void hit(string point);
      points[point] = points.exists(point) ? points[point] + 1 : 1;
    endfunction

    function void expect_hit(string point);
      check(points.exists(point), $sformatf(
            "cover %s (%0d)", point, points.exists(point) ? points[point] : 0));
    endfunction

    // Beats of the last job against the model, without the job-end checks
    function void records_match(tb_job job, int beats, string what);
      int got = env.sink.data.size() - env.sink_mark;
      int bad = 0;
      for (int j = 0; j < beats && j < got; j++) begin
        logic [63:0] expected = hfs_model_beat(job.handle, j);
        bit          last = hfs_model_beat_last(job.handle, j) != 0;
        if (env.sink.data[env.sink_mark+j] != expected || env.sink.last[env.sink_mark+j] != last)
          bad++;
      end
      check(got == beats && bad == 0, $sformatf(
            "%s: %0d beats, model %0d, %0d differ", what, got, beats, bad));
    endfunction

    // ------------------------------------------------------------------------
    // clean_sizes
    // ------------------------------------------------------------------------

    // CORESETs of DCIs encoded in the bench at the payload sizes of each
    // level that the committed cases leave out: K = E at level 1, the
    // largest shortened sizes of level 2, the smallest payload at every
    // level. Every candidate has the right sign on every soft bit, except
    // the FLIPS profile, so a clean one is FOUND at any list size.
    task automatic test_clean_sizes();
      int jobs = 6;
      void'($value$plusargs("jobs=%d", jobs));
      for (int n = 0; n < jobs; n++) clean_job(n);

      expect_hit("FOUND level 1 puncturing");
      expect_hit("FOUND level 1 shortening");
      expect_hit("FOUND level 2 puncturing");
      expect_hit("FOUND level 2 shortening");
      expect_hit("FOUND level 4 puncturing");
      expect_hit("FOUND level 8 repetition");
      expect_hit("FOUND level 16 repetition");
      expect_hit("FOUND K = E");
      expect_hit("FOUND level 2 A = 140");
      expect_hit("FOUND level 1 A = 12");
      expect_hit("FOUND level 16 A = 12");
      expect_hit("FOUND at L = 1");
      expect_hit($sformatf("FOUND at L = %0d", env.l_max));
      expect_hit("FOUND with sign errors");
      expect_hit("NOT_FOUND for a member of another list");
    endtask

    // Candidate CCEs and payload sizes of job n. Jobs 0 and 1 hold the fixed
    // corners, later jobs draw from the edges and the whole range.
    function candidate_list_t plan_candidates(int n);
      candidate_list_t layout_plan;
      int layouts[3][$] = '{
          '{1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 4, 4, 8},
          '{16, 8, 4, 2, 1, 1},
          '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2, 2, 2}
      };
      int sizes[2][$] = '{
          '{12, 13, 23, 24, 25, 60, 83, 84, 12, 70, 71, 140, 12, 140, 140},
          '{12, 12, 101, 139, 84, 12}
      };
      int edges[5][$] = '{
          '{12, 23, 24, 83, 84},
          '{12, 70, 71, 139, 140},
          '{12, 140},
          '{12, 140},
          '{12, 140}
      };
      int layout = n < 2 ? n : env.rng.range(0, 2);
      int first = 0;
      foreach (layouts[layout][i]) begin
        tb_candidate item = new();
        int level = layouts[layout][i];
        int slot = level == 1 ? 0 : level == 2 ? 1 : level == 4 ? 2 : level == 8 ? 3 : 4;
        int top = LLRS_PER_CCE * level - CRC_W < A_MAX ? LLRS_PER_CCE * level - CRC_W : A_MAX;
        item.first = first;
        item.level = level;
        if (n < 2) item.payload = sizes[n][i];
        else if (env.rng.chance(50))
          item.payload = edges[slot][env.rng.range(0, edges[slot].size()-1)];
        else item.payload = env.rng.range(A_MIN, top);
        item.profile = n < 2 ? i % 3 : env.rng.range(0, 3);

        // The level-8 candidate of job 1 (A = 12, a rate of 36/512) always
        // has sign errors, because the drawn ones alone can all fail to
        // decode and leave FOUND with sign errors unseen
        if (n == 1 && i == 1) item.profile = PROFILE_FLIPS;
        layout_plan.push_back(item);
        first += level;
      end

      // At least one clean candidate, so the truth check has something to hold
      if (layout_plan[0].profile == PROFILE_FLIPS) layout_plan[0].profile = PROFILE_FULL;
      return layout_plan;
    endfunction

    task automatic clean_job(int n);
      tb_job job = new($sformatf("clean sizes %0d", n));
      int list_sizes[4] = '{env.l_max, 1, small_list(3), small_list(2)};

      job.list_size = n < 4 ? list_sizes[n] : env.rng.range(1, env.l_max);
      job.budget    = QUEUE_DEPTH;
      random_rnti_table(job);

      // CORESET: the candidates over noise
      plan = plan_candidates(n);
      expect_found.delete();
      expect_rnti.delete();
      owner.delete();
      for (int i = 0; i < CORESET_LLRS; i++) job.llr.push_back(env.rng.range(-32, 31));
      foreach (plan[c]) begin
        int list = place_candidate(job, plan[c]);

        // The candidate's own list, and now and then a second list as a member
        push_expected(job, c, list, plan[c].profile == PROFILE_FLIPS ? -1 : 1);
        if (job.desc.size() < QUEUE_DEPTH && env.rng.chance(30)) begin
          int other = (list + env.rng.range(1, RNTI_LISTS - 1)) % RNTI_LISTS;
          push_expected(job, c, other, plan[c].profile == PROFILE_FLIPS ? -1 : 0);
        end
      end

      info($sformatf(
           "%s: L %0d, %0d candidates, %0d descriptors",
           job.name,
           job.list_size,
           plan.size(),
           job.desc.size()
           ));
      env.sink.ready_percent = n % 2 == 0 ? 100 : 60;
      env.source.gap_percent = 10;
      env.run_job(job, order_e'(n % 3));
      clean_truth(job);
      job.release_model();
    endtask

    // Distinct RNTI values, one to eight entries enabled in each list
    function void random_rnti_table(tb_job job);
      for (int list = 0; list < RNTI_LISTS; list++) begin
        int enabled = env.rng.range(1, RNTI_PER_LIST);
        for (int k = 0; k < RNTI_PER_LIST; k++) begin
          int entry = RNTI_PER_LIST * list + k;
          job.rnti[entry] = ((entry << 11) ^ int'(env.rng.next() & 'h7FF))
              | (k < enabled ? 'h10000 : 0);
        end
      end
    endfunction

    // A random DCI under an enabled entry of a random list, written over the
    // candidate's soft bits. Returns the list.
    function int place_candidate(tb_job job, tb_candidate item);
      int_list_t code_bits;
      int        list = env.rng.range(0, RNTI_LISTS - 1);
      int        entry = RNTI_PER_LIST * list;
      for (int k = 1; k < RNTI_PER_LIST; k++) begin
        if (((job.rnti[entry+1] >> 16) & 1) == 0 || env.rng.chance(50)) break;
        entry++;
      end
      item.rnti = job.rnti[entry] & 'hFFFF;
      item.bits.delete();
      for (int i = 0; i < item.payload; i++) item.bits.push_back(env.rng.range(0, 1));
      code_bits = encode_dci(item.payload, item.level, item.rnti, item.bits);
      check(code_bits.size() == LLRS_PER_CCE * item.level, $sformatf(
            "%s: candidate at CCE %0d (level %0d, A %0d) encoded",
            job.name,
            item.first,
            item.level,
            item.payload
            ), 1'b1);
      foreach (code_bits[k]) begin
        int magnitude;
        int value;
        case (item.profile)
          PROFILE_FULL:  magnitude = 31;
          PROFILE_SMALL: magnitude = env.rng.range(1, 3);
          default:       magnitude = env.rng.range(1, 31);
        endcase
        value = code_bits[k] != 0 ? -magnitude : magnitude;
        if (item.profile == PROFILE_FULL && code_bits[k] != 0 && env.rng.chance(50)) value = -32;
        if (item.profile == PROFILE_FLIPS && env.rng.chance(4)) value = -value;
        job.llr[LLRS_PER_CCE*item.first+k] = value;
      end
      return list;
    endfunction

    // Descriptor of candidate c through a list. Truth 1 is FOUND, 0 not
    // FOUND, -1 the model alone.
    function void push_expected(tb_job job, int c, int list, int truth);
      job.desc.push_back(desc_word(plan[c].first, plan[c].level, plan[c].payload, list));
      expect_found.push_back(truth);
      expect_rnti.push_back(plan[c].rnti);
      owner.push_back(c);
    endfunction

    // A clean candidate is FOUND with its payload and RNTI in its own list and
    // not FOUND in a list that lacks its RNTI. Candidates with sign errors
    // are held to the model alone.
    function void clean_truth(tb_job job);
      int j = env.sink_mark;
      int bad = 0;
      int checked = 0;
      string rm_names[3] = '{"repetition", "puncturing", "shortening"};
      while (j < env.sink.data.size()) begin
        logic        [63:0] header = env.sink.data[j];
        int                 length = record_beats(header);
        int                 index = int'(header[5:0]);
        tb_candidate        item;
        bit                 ok = 1'b1;
        int                 mode;
        if (index >= expect_found.size()) begin
          bad++;
          break;
        end
        item = plan[owner[index]];
        mode = hfs_model_code(item.payload, LLRS_PER_CCE * item.level, 0) >= 0 ?
            hfs_model_code_rm_mode() : -1;
        if (expect_found[index] == 1) begin
          int entry = RNTI_PER_LIST * int'(header[15:14]) + int'(header[18:16]);
          ok = header[7:6] == 2'd0 && j + length <= env.sink.data.size()
              && (job.rnti[entry] & 'hFFFF) == expect_rnti[index];
          for (int i = 0; ok && i < item.payload; i++)
          if (int'(env.sink.data[j+1+i/64][i%64]) != item.bits[i]) ok = 1'b0;
          checked++;
        end else if (expect_found[index] == 0) begin
          ok = header[7:6] != 2'd0;
          if (ok) hit("NOT_FOUND for a member of another list");
          checked++;
        end
        if (!ok) begin
          bad++;
          check(1'b0, $sformatf(
                "%s: descriptor %0d (level %0d, A %0d, %s) expected %s under %04h, record %s",
                job.name,
                index,
                item.level,
                item.payload,
                mode >= 0 ? rm_names[mode] : "none",
                expect_found[index] == 1 ? "FOUND" : "not FOUND",
                expect_rnti[index],
                header_text(
                    header
                )
                ));
        end else if (header[7:6] == 2'd0 && mode >= 0) begin
          if (expect_found[index] < 0) hit("FOUND with sign errors");
          else begin
            hit($sformatf("FOUND level %0d %s", item.level, rm_names[mode]));
            hit($sformatf("FOUND level %0d A = %0d", item.level, item.payload));
            hit($sformatf("FOUND at L = %0d", job.list_size));
            if (item.payload + CRC_W == LLRS_PER_CCE * item.level) hit("FOUND K = E");
          end
        end
        j += length;
      end
      check(bad == 0 && checked > 0, $sformatf(
            "%s: truth of %0d encoded descriptors", job.name, checked));
    endfunction

    // ------------------------------------------------------------------------
    // end_restart
    // ------------------------------------------------------------------------

    // START swept across the cycle in which a job ends, with the next CORESET
    // offered during the job. A START whose access phase sees BUSY is refused
    // without CONFIG_ERR, one in the first idle cycle starts a job, and the
    // next stream flows from that cycle either way. Behind a PBCH job the new
    // job is a PBCH decode that must wait for the stream's TLAST. Behind a
    // PDCCH job the queue has just been emptied, so the new job is empty.
    task automatic test_end_restart();
      tb_job first_pbch = library_job("pbch_l1");
      tb_job next_pbch = library_job("pbch_l8");
      tb_job base = library_job("blind_l1");
      if (first_pbch == null || next_pbch == null || base == null) return;
      env.apb.idle_percent   = 0;
      env.source.gap_percent = 0;
      for (int pass = 0; pass < 2; pass++)
        for (int offset = -2; offset <= 12; offset++)
          restart_at_end(pass == 0, offset, first_pbch, next_pbch, base);
      expect_hit("PBCH START refused in the job's last busy cycle");
      expect_hit("PBCH START taken in the first idle cycle");
      expect_hit("PDCCH START refused in the job's last busy cycle");
      expect_hit("PDCCH START taken in the first idle cycle");
      first_pbch.release_model();
      next_pbch.release_model();
      base.release_model();
    endtask

    task automatic restart_at_end(bit pbch, int offset, tb_job first_pbch, tb_job next_pbch,
                                  tb_job base);
      string                  kind = pbch ? "PBCH" : "PDCCH";
      string                  what = $sformatf("%s restart, offset %0d", kind, offset);
      int                     list_size = env.rng.range(1, env.l_max);
      tb_job                  first;
      tb_job                  next;
      int                     beats;
      int                     next_beats;
      bit                     aborted;
      bit                     err;
      bit                     done;
      bit                     refused;
      logic            [31:0] rdata;
      logic            [31:0] value;
      longint unsigned        release_at;
      longint unsigned        access_at;
      longint unsigned        irq_at = 0;
      longint unsigned        last_busy;

      // The job that ends, and the CORESET offered behind it
      if (pbch) begin
        first      = new({what, ", first job"});
        first.mode = 1;
        first.llr  = first_pbch.llr;
        next       = new({what, ", next job"});
        next.mode  = 1;
        next.llr   = next_pbch.llr;
      end else begin
        first = compose({what, ", first job"}, base, '{base.desc[0]}, 1, 48);
        next = compose({what, ", next job"}, base, '{}, 1, 48);
        next.llr = rotate(base.llr, CORESET_LLRS / 2);
      end
      first.list_size = list_size;
      next.list_size  = list_size;
      first.build_model();
      beats = hfs_model_run(first.handle, env.l_max);
      env.configure(first);
      env.load_stream(first);
      env.sink.hold_until = '1;
      env.sink_mark = env.sink.data.size();
      env.start(first, 1'b0);
      fork
        env.source.send(next.llr, aborted);
      join_none

      // Record released on a known edge, START placed around the end
      while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
      release_at = env.vif.cycle + 4;
      env.sink.hold_until = release_at;
      fork
        begin
          while (env.vif.cycle + 1 < release_at + longint'(offset)) @(posedge env.vif.clk);
          env.apb.transfer(1'b1, REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, rdata, err, done);
          access_at = env.apb.last_edge;
        end
        begin
          for (int wait_count = 0; wait_count < 400 && irq_at == 0; wait_count++) begin
            @(posedge env.vif.clk);
            if (env.vif.irq) irq_at = env.vif.cycle;
          end
        end
      join
      env.sink.hold_until = 0;
      check(irq_at != 0, {what, ": the first job ends"});
      if (irq_at == 0) begin
        env.wait_done(first);
        return;
      end
      records_match(first, beats, {what, ", first job"});
      first.release_model();

      // Access phase in cycle access_at - 1, BUSY clear from cycle irq_at - 2
      last_busy = irq_at - 3;
      refused   = access_at - 1 <= last_busy;
      check(done && err == refused, $sformatf(
            "%s: START access phase in cycle %0d, job ends in cycle %0d, pslverr %0d expected %0d",
            what,
            access_at - 1,
            irq_at - 2,
            err,
            refused
            ));
      if (err && access_at - 1 == last_busy)
        hit({kind, " START refused in the job's last busy cycle"});
      if (!err && access_at - 1 == last_busy + 1)
        hit({kind, " START taken in the first idle cycle"});
      while (env.source.taken == 0 && env.vif.cycle < irq_at + 20) @(posedge env.vif.clk);
      check(env.source.taken > 0 && env.source.first_edge == irq_at - 1, $sformatf(
            "%s: next stream's first beat taken in the first idle cycle (edge %0d, irq seen %0d)",
            what,
            env.source.first_edge,
            irq_at
            ));
      env.apb.read(REG_IRQ_STATUS, 32'(1 << IRQ_JOB_DONE_BIT), '1, 1'b0, {
                   what, ": JOB_DONE alone, no CONFIG_ERR"}, 1'b1);

      // A START that was taken
      if (!err && pbch) begin
        env.status(value);
        check(value[STATUS_BUSY] && !value[STATUS_LOADED], $sformatf(
              "%s: PBCH job waits for the stream (STATUS %08h)", what, value));
        env.clear_irq(3'(1 << IRQ_JOB_DONE_BIT));
        next.build_model();
        next_beats = hfs_model_run(next.handle, env.l_max);
        env.sink_mark = env.sink.data.size();
        env.start_edge = access_at;
        while (env.source.active) @(posedge env.vif.clk);
        env.take_edge = env.source.last_edge;
        env.wait_done(next);
        env.check_job(next, next_beats);
        check(
            env.sink.data.size() == env.sink_mark || env.sink.when[env.sink_mark]
              > env.source.last_edge,
            {what, ": no record before the stream's TLAST"});
        next.release_model();
        return;
      end
      if (!err) begin
        while (env.vif.cycle < access_at + BOUND_END + 1) @(posedge env.vif.clk);
        env.status(value);
        check(!value[STATUS_BUSY] && !value[STATUS_LOADED] && value[STATUS_RECEIVING], $sformatf(
              "%s: empty job over within %0d cycles, the stream still coming in (STATUS %08h)",
              what,
              BOUND_END,
              value
              ));
        env.apb.read_value(REG_CNT_CYCLES, value);
        check(value >= 1 && longint'(value) <= BOUND_END, $sformatf(
              "%s: CNT_CYCLES %0d of the empty job", what, value));
        expect_counters({what, ", empty job"}, 0, 0, 0, 0);
      end

      // Otherwise the next CORESET is loaded and a job takes it
      while (env.source.active) @(posedge env.vif.clk);
      env.clear_irq(3'h7);
      check(!aborted && env.source.taken == next.beats(), {what, ": next stream taken whole"},
            1'b1);
      env.status(value);
      check(value[STATUS_LOADED] && !value[STATUS_BUSY] && cce_count_of(value) == next.cce_count(),
            $sformatf("%s: next CORESET loaded (STATUS %08h)", what, value));
      if (!pbch) next.desc = '{base.desc[2], base.desc[3], base.desc[0]};
      start_loaded(next, next_beats);
      env.wait_done(next);
      env.check_job(next, next_beats);
      next.release_model();
    endtask

    // ------------------------------------------------------------------------
    // tlast_start
    // ------------------------------------------------------------------------

    // START placed from three cycles before to two cycles after the TLAST
    // beat of a stream whose last candidate ends in that beat and comes first
    // in the queue, so its rate recovery reads the last store row right after
    // the take. Streams of 1, 9, 31 and 32 CCEs end in the middle of a beat,
    // in the middle of a store row and on a row boundary.
    task automatic test_tlast_start();
      int counts[4] = '{1, 9, 31, 32};
      env.apb.idle_percent   = 0;
      env.source.gap_percent = 0;
      env.sink.ready_percent = 100;
      foreach (counts[n])
        for (int offset = -3; offset <= 2; offset++) tlast_start_job(counts[n], offset);
      expect_hit("START two cycles before the TLAST cycle");
      expect_hit("START in the TLAST cycle");
      expect_hit("START in the cycle after TLAST");
      expect_hit("last CCE FOUND behind a START in the TLAST cycle");
    endtask

    task automatic tlast_start_job(int cce_count, int offset);
      tb_job job = new($sformatf("%0d CCEs, START at TLAST %0d", cce_count, offset));
      int levels[3] = '{1, 2, 4};
      int last = cce_count;
      int beats;
      bit aborted;
      longint unsigned tlast_at;

      job.list_size = env.rng.range(1, env.l_max);
      job.budget    = QUEUE_DEPTH;
      random_rnti_table(job);
      for (int i = 0; i < LLRS_PER_CCE * cce_count; i++) job.llr.push_back(env.rng.range(-32, 31));

      // Level 1 on the last CCE, then levels 2 and 4 below it, where they fit
      plan.delete();
      expect_found.delete();
      expect_rnti.delete();
      owner.delete();
      foreach (levels[k]) begin
        tb_candidate item = new();
        int          top = LLRS_PER_CCE * levels[k] - CRC_W;
        if (last < levels[k]) break;
        item.level   = levels[k];
        item.first   = last - levels[k];
        item.payload = env.rng.range(A_MIN, top < A_MAX ? top : A_MAX);
        item.profile = env.rng.chance(50) ? PROFILE_FULL : PROFILE_SMALL;
        plan.push_back(item);
        push_expected(job, plan.size() - 1, place_candidate(job, item), 1);
        last = item.first;
      end

      // A level-2 candidate past the loaded count
      push_expected(job, 0, 0, -1);
      job.desc[job.desc.size()-1] = desc_word(cce_count - 1, 2, plan[0].payload, 0);

      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);
      env.configure(job);
      env.sink_mark = env.sink.data.size();
      env.source.pause_before = job.beats() - 1;
      env.source.resume_at    = '1;
      fork
        env.source.send(job.llr, aborted);
      join_none
      while (!env.source.paused) @(posedge env.vif.clk);
      tlast_at = env.vif.cycle + 4;
      env.source.resume_at = tlast_at;
      while (env.vif.cycle + 1 < tlast_at + longint'(offset)) @(posedge env.vif.clk);
      env.start(job, 1'b0);
      while (env.source.active) @(posedge env.vif.clk);
      env.source.pause_before = -1;
      check(
          !aborted && env.source.last_edge == tlast_at + 1
            && env.start_edge == tlast_at + 1 + longint'(offset),
          $sformatf(
          "%s: START and TLAST taken as placed (TLAST edge %0d, START edge %0d)",
          job.name,
          env.source.last_edge,
          env.start_edge
          ));
      if (offset == -2) hit("START two cycles before the TLAST cycle");
      if (offset == 0) hit("START in the TLAST cycle");
      if (offset == 1) hit("START in the cycle after TLAST");

      env.take_edge = env.source.last_edge > env.start_edge ? env.source.last_edge : env.start_edge;
      env.wait_done(job);
      env.check_job(job, beats);
      clean_truth(job);
      if (offset == 0 && env.sink.data.size() > env.sink_mark
          && env.sink.data[env.sink_mark][7:6] == 2'd0)
        hit("last CCE FOUND behind a START in the TLAST cycle");
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // reset_end
    // ------------------------------------------------------------------------

    // Reset swept across the end of a job, from before its record leaves to
    // after JOB_DONE. The beats seen before the reset must be a prefix of the
    // model's record and none may follow it. An APB write and the first beat
    // of a new stream complete in the first cycle after the reset, and a
    // job over that stream follows.
    task automatic test_reset_end();
      tb_job base = library_job("blind_l1");
      if (base == null) return;
      base.release_model();
      env.apb.idle_percent   = 0;
      env.source.gap_percent = 0;
      for (int offset = -3; offset <= 9; offset++) reset_at_end(base, offset);
      expect_hit("reset with the record partly out");
      expect_hit("reset after the last beat, before JOB_DONE was seen");
      expect_hit("reset after JOB_DONE");
    endtask

    task automatic reset_at_end(tb_job base, int offset);
      string what = $sformatf("reset at the job end, offset %0d", offset);
      tb_job first = compose(
          {what, ", cut job"}, base, '{base.desc[0]}, env.rng.range(1, env.l_max), 48
      );
      tb_job next = compose(
          {what, ", next job"}, base, '{base.desc[1], base.desc[2], base.desc[0]}, 1, 48
      );
      int cycles = env.rng.range(2, 4);
      int beats;
      int mark;
      int bad = 0;
      bit aborted;
      bit err;
      bit done;
      logic [31:0] rdata;
      logic [31:0] value;
      longint unsigned release_at;
      longint unsigned reset_edge;
      longint unsigned access_edge;
      longint unsigned release_edge;
      longint unsigned irq_at = 0;

      next.llr = rotate(base.llr, CORESET_LLRS / 2);
      first.build_model();
      beats = hfs_model_run(first.handle, env.l_max);
      env.configure(first);
      env.load_stream(first);
      env.sink.hold_until = '1;
      env.sink_mark = env.sink.data.size();
      env.start(first, 1'b0);
      while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
      release_at = env.vif.cycle + 4;
      env.sink.hold_until = release_at;

      // Reset from cycle release_at + offset, with the new stream's first
      // beat and an RNTI write set up in its last cycle
      while (env.vif.cycle + 1 < release_at + longint'(offset)) begin
        @(posedge env.vif.clk);
        if (env.vif.irq && irq_at == 0) irq_at = env.vif.cycle;
      end
      reset_edge = env.vif.cycle;
      fork
        env.reset(cycles);
        begin
          @(posedge env.vif.clk);
          if (env.vif.irq && irq_at == 0) irq_at = env.vif.cycle;
          mark = env.sink.data.size();
          fork
            begin
              env.source.hold_through_reset = 1'b1;
              env.source.send(next.llr, aborted);
              env.source.hold_through_reset = 1'b0;
            end
          join_none
          while (env.vif.cycle < reset_edge + longint'(cycles) - 1) @(posedge env.vif.clk);
          env.apb.transfer(1'b1, rnti_addr(5), 32'h0001_0042, 4'b1111, rdata, err, done, 1'b1);
          access_edge = env.vif.cycle;
        end
      join
      env.sink.hold_until = 0;
      release_edge = reset_edge + longint'(cycles);

      // What left before the reset
      for (int j = env.sink_mark; j < mark; j++)
        if (j - env.sink_mark >= beats || env.sink.data[j] != hfs_model_beat(
                first.handle, j - env.sink_mark
            ))
          bad++;
      check(bad == 0, $sformatf(
            "%s: %0d of %0d record beats out before the reset, all as the model",
            what,
            mark - env.sink_mark,
            beats
            ));
      if (mark - env.sink_mark < beats) hit("reset with the record partly out");
      else if (irq_at == 0) hit("reset after the last beat, before JOB_DONE was seen");
      else hit("reset after JOB_DONE");
      first.release_model();

      // First cycle after the reset
      while (env.source.taken == 0) @(posedge env.vif.clk);
      check(done && !err && access_edge == release_edge + 1, $sformatf(
            "%s: RNTI write completes in the first cycle after reset (edge %0d, release %0d)",
            what,
            access_edge,
            release_edge
            ));
      check(env.source.first_edge == release_edge + 1, $sformatf(
            "%s: input beat taken in the first cycle after reset (edge %0d, release %0d)",
            what,
            env.source.first_edge,
            release_edge
            ));
      env.wait_cycles(12);
      check(env.sink.data.size() == mark && !env.vif.m_axis_tvalid, $sformatf(
            "%s: no record beat after the reset (%0d)", what, env.sink.data.size() - mark));

      // Registers at reset values but for the write and the new stream
      while (env.source.active) @(posedge env.vif.clk);
      check(!aborted && env.source.taken == next.beats(), {what, ": new stream taken whole"}, 1'b1);
      begin
        int errors = checks_failed;
        env.status(value);
        check(value == ((32'(next.cce_count()) << 8) | 32'(1 << STATUS_LOADED)), $sformatf(
              "STATUS after the reset holds only the new stream (%08h)", value), 1'b1);
        env.apb.read(REG_JOB_CFG, JOB_CFG_RESET, '1, 1'b0, "", 1'b1);
        env.apb.read(REG_IRQ_STATUS, 0, '1, 1'b0, "", 1'b1);
        env.apb.read(REG_IRQ_ENABLE, 0, '1, 1'b0, "", 1'b1);
        for (int which = 0; which < 5; which++)
        env.apb.read(counter_addr(which), 0, '1, 1'b0, "", 1'b1);
        for (int e = 0; e < RNTI_ENTRIES; e++)
        env.apb.read(rnti_addr(e), e == 5 ? 32'h0001_0042 : 0, '1, 1'b0, "", 1'b1);
        env.apb.read(desc_addr(0), 0, '1, 1'b0, "", 1'b1);
        check(checks_failed == errors, {what, ": registers at reset values but for the write"});
      end

      // A job over the new stream
      start_loaded(next, beats);
      env.wait_done(next);
      env.check_job(next, beats);
      next.release_model();
    endtask

    // ------------------------------------------------------------------------
    // overflow_race
    // ------------------------------------------------------------------------

    // A W1C write of STREAM_ERR swept across the cycle in which the 433rd
    // beat of a stream sets it, where the event must win, and across the
    // 434th beat, which must not set it again.
    task automatic test_overflow_race();
      tb_job job = new("overflow race");
      env.apb.idle_percent   = 0;
      env.source.gap_percent = 0;
      latencies.delete();
      for (int beat = MAX_BEATS; beat <= MAX_BEATS + 1; beat++)
        for (int offset = -2; offset <= 4; offset++) overflow_w1c(job, beat, offset);
      check(latencies.size() == 1, $sformatf(
            "STREAM_ERR set a fixed number of cycles after the first dropped beat (%0d distinct)",
            latencies.size()
            ));
      expect_hit("W1C in the cycle STREAM_ERR is set");
      expect_hit("W1C in the cycle after STREAM_ERR is set");
      expect_hit("W1C across the second dropped beat");
      job.release_model();
    endtask

    // The stream ends with beat last_beat (0-based), which is paused and then
    // taken on a chosen edge
    task automatic overflow_w1c(tb_job job, int last_beat, int offset);
      string what = $sformatf("W1C at beat %0d, offset %0d", last_beat + 1, offset);
      logic [31:0] rdata;
      logic [31:0] value;
      bit err;
      bit done;
      bit aborted;
      bit expected;
      longint unsigned event_at;
      longint unsigned irq_at = 0;
      int beats;

      job.llr.delete();
      for (int i = 0; i < LLRS_PER_BEAT * (last_beat + 1); i++)
        job.llr.push_back(env.rng.range(-32, 31));
      clear_loaded();
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_STREAM_ERR_BIT));
      env.source.pause_before = last_beat;
      env.source.resume_at    = '1;
      fork
        env.source.send(job.llr, aborted);
      join_none
      while (!env.source.paused) @(posedge env.vif.clk);
      env.apb.read_value(REG_IRQ_STATUS, value);
      check(value[IRQ_STREAM_ERR_BIT] == (last_beat > MAX_BEATS), $sformatf(
            "%s: STREAM_ERR %0d before the paused beat", what, value[IRQ_STREAM_ERR_BIT]));
      event_at = env.vif.cycle + 4;
      env.source.resume_at = event_at;
      fork
        begin
          while (env.vif.cycle + 1 < event_at + longint'(offset)) @(posedge env.vif.clk);
          env.apb.transfer(1'b1, REG_IRQ_STATUS, 32'(1 << IRQ_STREAM_ERR_BIT), 4'b1111, rdata, err,
                           done);
        end
        begin
          // First rise of irq from low, which follows the bit by one cycle
          bit was_low = 1'b0;
          for (int wait_count = 0; wait_count < 40 && irq_at == 0; wait_count++) begin
            @(posedge env.vif.clk);
            if (env.vif.irq && was_low) irq_at = env.vif.cycle;
            if (!env.vif.irq) was_low = 1'b1;
          end
        end
      join
      while (env.source.active) @(posedge env.vif.clk);
      env.source.pause_before = -1;
      check(
          done && !err && !aborted && env.source.last_edge == event_at + 1
            && env.apb.last_edge == event_at + 1 + longint'(offset),
          $sformatf(
          "%s: W1C and the last beat taken as placed (beat edge %0d, write edge %0d)",
          what,
          env.source.last_edge,
          env.apb.last_edge
          ));

      // The first dropped beat sets the bit, seen as a rise of irq, and the
      // bit stays set unless the write takes effect after it. The second
      // dropped beat sets nothing, so the write always clears it and irq
      // never rises again.
      if (last_beat == MAX_BEATS) begin
        check(irq_at != 0, {what, ": irq rises after the first dropped beat"});
        if (irq_at != 0) latencies[irq_at-2-env.source.last_edge] = 1;
        expected = irq_at != 0 && env.apb.last_edge <= irq_at - 2;
        if (env.apb.last_edge == irq_at - 2) hit("W1C in the cycle STREAM_ERR is set");
        if (env.apb.last_edge == irq_at - 1) hit("W1C in the cycle after STREAM_ERR is set");
      end else begin
        check(irq_at == 0, $sformatf("%s: irq does not rise again (seen at %0d)", what, irq_at));
        expected = 1'b0;
        if (offset == 0) hit("W1C across the second dropped beat");
      end
      env.apb.read_value(REG_IRQ_STATUS, value);
      check(value[IRQ_STREAM_ERR_BIT] == expected, $sformatf(
            "%s: STREAM_ERR %0d, expected %0d", what, value[IRQ_STREAM_ERR_BIT], expected));
      @(posedge env.vif.clk);
      check(env.vif.irq == expected, $sformatf("%s: irq %0d follows STREAM_ERR", what, env.vif.irq
            ));
      env.status(value);
      check(value[STATUS_LOADED] && cce_count_of(value) == CCE_DEPTH, $sformatf(
            "%s: LOADED with 32 CCEs (STATUS %08h)", what, value), 1'b1);
      env.apb.write(REG_IRQ_STATUS, 32'h7);

      // A job over the overflowed CORESET on the last pass
      if (offset == 4 && last_beat > MAX_BEATS) begin
        job.desc = '{desc_word(0, 16, 140, 0), desc_word(16, 8, 12, 1), desc_word(31, 1, 84, 0)};
        job.rnti[0] = 'h1_1234;
        job.rnti[8] = 'h1_5678;
        job.list_size = small_list(4);
        start_loaded(job, beats);
        env.wait_done(job);
        env.check_job(job, beats);
      end
    endtask
  endclass

endpackage
