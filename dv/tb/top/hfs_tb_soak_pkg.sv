// ----------------------------------------------------------------------------
// hfs_tb_soak_pkg.sv : long random traffic against the model
// ----------------------------------------------------------------------------

package hfs_tb_soak_pkg;

  import hfs_pkg::*;
  import hfs_model_dpi_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_tb_directed_pkg::*;
  import hfs_tb_corner_pkg::*;
  import hfs_tb_control_pkg::*;
  import hfs_tb_edge_pkg::*;
  import hfs_tb_columns_pkg::*;

  // ==========================================================================
  // Steps and samples
  // ==========================================================================

  typedef enum int {
    STEP_RANDOM,
    STEP_ENCODED,
    STEP_PBCH,
    STEP_BACK_TO_BACK,
    STEP_DISCARD,
    STEP_COMMANDS,
    STEP_RESET
  } step_e;

  localparam int STEP_KINDS = 7;

  // Relative weights of the step kinds after the first round
  localparam int STEP_WEIGHTS[STEP_KINDS] = '{26, 26, 7, 13, 10, 9, 9};

  // One register read of the prober, with what the prober knew when it read
  typedef struct packed {
    logic [APB_ADDR_W-1:0] addr;
    logic [63:0]           at;
    logic [31:0]           value;
    logic                  err;
    logic                  config_err;
    logic                  stream_known;
    logic                  stream_err;
    logic [2:0]            enable;
  } sample_t;

  // ==========================================================================
  // Soak test
  // ==========================================================================

  class tb_soak extends tb_columns;
    // Block state between steps, as the traffic has left it
    logic        [            2:0] irq_shadow;
    logic        [           31:0] counter_shadow  [COUNTERS];
    bit                            loaded_shadow;
    int                            cce_shadow;

    // Prober of the job in flight
    tb_job                         probe_job;
    int                            probe_beats;
    bit                            probe_stop;
    bit                            probe_running;
    bit                            probe_overflow;
    bit                            probe_overflow_cleared;
    bit                            probe_config_err;
    bit                            probe_stream_known;
    bit                            probe_stream_err;
    logic        [            2:0] probe_enable;
    int                            probe_window_percent;
    sample_t                       samples         [$];

    // Totals
    int                            step_count      [STEP_KINDS];
    int                            windows;
    int                            sweeps;
    int                            samples_checked;
    int                            resets;
    int                            jobs_checked;
    int                            refused_jobs;
    int                            status_count    [4];

    function new(tb_env environment);
      super.new(environment);
    endfunction

    task automatic run(string name, string job_path);
      env.apply_pins();
      case (name)
        "soak": begin
          watch_tlast();
          test_soak();
          tlast_watch = 1'b0;
          check(tlast_errors == 0, $sformatf(
                "m_axis_tlast low whenever m_axis_tvalid is low (%0d cycles high)", tlast_errors));
        end
        default: super.run(name, job_path);
      endcase
    endtask

    // ------------------------------------------------------------------------
    // soak
    // ------------------------------------------------------------------------

    // Steps drawn at random after one round of every kind, each followed by
    // an audit of the idle block against what the traffic has left.
    task automatic test_soak();
      int    steps = 200;
      string names[STEP_KINDS] = '{
          "random job",
          "encoded job",
          "PBCH job",
          "back to back",
          "DISCARD",
          "commands",
          "reset"
      };

      void'($value$plusargs("steps=%d", steps));
      env.load_library();
      irq_shadow = '0;
      foreach (counter_shadow[which]) counter_shadow[which] = '0;
      loaded_shadow = 1'b0;
      cce_shadow = 0;

      for (int n = 0; n < steps; n++) begin
        step_e kind = n < STEP_KINDS ? step_e'(n) : pick_step();
        string what = $sformatf("step %0d (%s)", n, names[kind]);
        soak_flow();
        info(what);
        step_count[kind]++;
        case (kind)
          STEP_RANDOM:       step_random(what);
          STEP_ENCODED:      step_encoded(what);
          STEP_PBCH:         step_pbch(what);
          STEP_BACK_TO_BACK: step_back_to_back(what);
          STEP_DISCARD:      step_discard(what);
          STEP_COMMANDS:     step_commands(what);
          default:           step_reset(what);
        endcase
        idle_audit(what);
      end

      // Totals
      foreach (step_count[kind])
        check(step_count[kind] > 0 || steps < STEP_KINDS, $sformatf(
              "%s steps run: %0d", names[kind], step_count[kind]));
      check(jobs_checked > 0 && samples_checked > 0 && windows > 0, $sformatf(
            "%0d jobs checked against the model, %0d refused, %0d reads during jobs, %0d locked windows",
            jobs_checked,
            refused_jobs,
            samples_checked,
            windows
            ));
      info($sformatf(
           "soak: %0d steps, %0d resets, %0d lock sweeps, records FOUND %0d NOT_FOUND %0d SKIPPED %0d INVALID %0d",
           steps,
           resets,
           sweeps,
           status_count[0],
           status_count[1],
           status_count[2],
           status_count[3]
           ));
    endtask

    function step_e pick_step();
      int total = 0;
      int draw;
      foreach (STEP_WEIGHTS[kind]) total += STEP_WEIGHTS[kind];
      draw = env.rng.range(0, total - 1);
      foreach (STEP_WEIGHTS[kind]) begin
        if (draw < STEP_WEIGHTS[kind]) return step_e'(kind);
        draw -= STEP_WEIGHTS[kind];
      end
      return STEP_RANDOM;
    endfunction

    // Flow of one step. The APB driver adds no idle cycles of its own, so a
    // transfer returns on its own last edge and a read's cycle is known. The
    // prober puts its own gaps between reads.
    function void soak_flow();
      env.randomize_flow();
      env.apb.idle_percent = 0;
      if (env.rng.chance(15)) begin
        env.sink.holdoff_percent = 1;
        env.sink.holdoff_min     = 1000;
        env.sink.holdoff_max     = 8000;
      end
      if (env.rng.chance(10)) env.sink.ready_percent = 100;
      env.apply_pins();
      probe_window_percent = env.rng.range(0, 100);
    endfunction

    // ------------------------------------------------------------------------
    // Job sources
    // ------------------------------------------------------------------------

    // A random job, now and then with a configuration that START refuses
    function tb_job soak_random_job(string name);
      tb_job job = env.random_job(name, 1'b1);
      if (env.rng.chance(5)) begin
        case (env.rng.range(0, 3))
          0: job.list_size = 0;
          1: job.list_size = env.rng.range(env.l_max + 1, 15);
          2: job.mode = env.rng.range(2, 3);
          default: begin
            job.mode = 1;
            if (job.desc.size() == 0) job.desc.push_back(desc_word(0, 8, 32, 0));
          end
        endcase
      end
      return job;
    endfunction

    // A job that START accepts and that takes the buffer
    function tb_job taking_job(string name);
      tb_job job = env.random_job(name, 1'b1);
      if (job.list_size < 1 || job.list_size > env.l_max) job.list_size = env.rng.range(1, env.l_max);
      if (job.mode > 1) job.mode = 0;
      if (job.mode == 1) job.desc.delete();
      if (job.mode == 0 && job.desc.size() == 0)
        job.desc.push_back(env.random_descriptor(job, job.cce_count(), null));
      return job;
    endfunction

    // A CORESET of DCIs encoded in the bench over noise or a committed
    // CORESET. Each candidate gets a descriptor through its own list, and
    // now and then one through another list, a duplicate, an overlapping
    // candidate of the next level up or down with the same size, and
    // random descriptors, all in a shuffled queue. Truth 1 is FOUND, 0 not
    // FOUND and -1 the model alone.
    function tb_job encoded_job(string name);
      tb_job job = new(name);
      tb_job base = null;
      bit    used        [CCE_DEPTH];
      int    words       [$];
      int    truths      [$];
      int    rntis       [$];
      int    owners      [$];
      int    levels      [5] = '{1, 2, 4, 8, 16};
      int    cce_count;
      int    tries;

      job.list_size = env.rng.range(1, env.l_max);
      job.budget    = QUEUE_DEPTH;
      random_rnti_table(job);

      // One value in two enabled entries of a list, so the lower one is reported
      if (env.rng.chance(30)) begin
        int entry = env.rng.range(0, RNTI_ENTRIES - 2);
        if (entry % RNTI_PER_LIST != RNTI_PER_LIST - 1)
          job.rnti[entry+1] = (job.rnti[entry] & 'hFFFF) | (job.rnti[entry+1] & 'h10000);
      end

      // CORESET
      if (env.committed.size() != 0 && env.rng.chance(40)) begin
        tb_job pick = env.committed[env.rng.range(0, env.committed.size() - 1)];
        if (pick.mode == 0) base = pick;
      end
      if (env.rng.chance(70)) begin
        int count = CORESET_LLRS;
        if (env.rng.chance(8)) count += LLRS_PER_BEAT * env.rng.range(1, 40);
        env.random_llrs(job, count);
      end else begin
        env.random_llrs(job, LLRS_PER_CCE * env.rng.range(1, CCE_DEPTH - 1) + env.rng.range(-7, 7));
      end
      if (base != null) for (int i = 0; i < job.llr.size() && i < base.llr.size(); i++) job.llr[i] = base.llr[i];
      cce_count = job.cce_count();

      // Candidates on free CCEs
      plan.delete();
      tries = env.rng.range(1, 14);
      for (int t = 0; t < tries; t++) begin
        tb_candidate item = new();
        int          level = levels[env.rng.range(0, 4)];
        int          top = top_payload(level);
        int          edges[$] = '{A_MIN, A_MIN + 1, top - 1, top};
        bit          free = 1'b1;
        if (level > cce_count) continue;
        item.level = level;
        item.first = level * env.rng.range(0, cce_count / level - 1);
        for (int c = item.first; c < item.first + level; c++) if (used[c]) free = 1'b0;
        if (!free) continue;
        if (level == 1 && env.rng.chance(30)) item.payload = env.rng.chance(50) ? 23 : 24;
        else if (level == 2 && env.rng.chance(30)) item.payload = env.rng.chance(50) ? 70 : 71;
        else if (env.rng.chance(40)) item.payload = edges[env.rng.range(0, 3)];
        else item.payload = env.rng.range(A_MIN, top);
        item.profile = env.rng.range(0, 3);
        for (int c = item.first; c < item.first + level; c++) used[c] = 1'b1;
        plan.push_back(item);
      end

      // Descriptors of each candidate
      foreach (plan[c]) begin
        tb_candidate item = plan[c];
        int          list = place_candidate(job, item);
        bit          clean = item.profile != PROFILE_FLIPS;
        words.push_back(desc_word(item.first, item.level, item.payload, list));
        truths.push_back(clean ? 1 : -1);
        rntis.push_back(item.rnti);
        owners.push_back(c);
        if (env.rng.chance(30)) begin
          int other = (list + env.rng.range(1, RNTI_LISTS - 1)) % RNTI_LISTS;
          words.push_back(desc_word(item.first, item.level, item.payload, other));
          truths.push_back(clean ? 0 : -1);
          rntis.push_back(item.rnti);
          owners.push_back(c);
        end
        if (env.rng.chance(20)) begin
          words.push_back(desc_word(item.first, item.level, item.payload, list));
          truths.push_back(clean ? 1 : -1);
          rntis.push_back(item.rnti);
          owners.push_back(c);
        end
        if (env.rng.chance(40)) begin
          int level = env.rng.chance(50) && item.level < 16 ? 2 * item.level : item.level / 2;
          int first;
          if (level == 0) level = 2;
          first = level > item.level ? (item.first / level) * level
              : item.first + (env.rng.chance(50) ? 0 : level);
          words.push_back(desc_word(first, level, item.payload, env.rng.range(0, RNTI_LISTS - 1)));
          truths.push_back(-1);
          rntis.push_back(item.rnti);
          owners.push_back(c);
        end
      end
      for (int k = env.rng.range(0, 6); k > 0 || words.size() == 0; k--) begin
        job.desc = words;
        words.push_back(env.random_descriptor(job, cce_count, base));
        truths.push_back(-1);
        rntis.push_back(0);
        owners.push_back(0);
        if (plan.size() == 0) begin
          tb_candidate item = new();
          item.first   = 0;
          item.level   = 1;
          item.payload = A_MIN;
          plan.push_back(item);
        end
      end

      // Shuffled into a queue of at most 48
      job.desc.delete();
      expect_found.delete();
      expect_rnti.delete();
      owner.delete();
      while (words.size() > 0 && job.desc.size() < QUEUE_DEPTH) begin
        int pick = env.rng.range(0, words.size() - 1);
        job.desc.push_back(words[pick]);
        expect_found.push_back(truths[pick]);
        expect_rnti.push_back(rntis[pick]);
        owner.push_back(owners[pick]);
        words.delete(pick);
        truths.delete(pick);
        rntis.delete(pick);
        owners.delete(pick);
      end

      // A budget below the hypothesis count leaves SKIPPED records, which the
      // truth then leaves to the model
      if (env.rng.chance(25)) begin
        record_list_t scanned;
        job.budget = env.rng.range(0, 63);
        scanned = scan_records(job, job.budget);
        foreach (scanned[n])
        if (scanned[n].status == ST_SKIPPED) expect_found[scanned[n].index] = -1;
      end
      return job;
    endfunction

    // Descriptors of the encoded job whose record the truth decides
    function int judged_truths();
      int count = 0;
      foreach (expect_found[i]) if (expect_found[i] >= 0) count++;
      return count;
    endfunction

    // A MIB encoded in the bench in the first 8 CCEs, over noise
    function tb_job pbch_job(string name, output int bits[$], output bit clean);
      tb_job     job = new(name);
      int_list_t code_bits;
      int        profile = env.rng.range(0, 3);
      int        count;

      job.mode      = 1;
      job.list_size = env.rng.range(1, env.l_max);
      job.budget    = env.rng.range(0, 63);
      for (int e = 0; e < RNTI_ENTRIES; e++) job.rnti[e] = int'(env.rng.next() & RNTI_MASK);
      bits.delete();
      for (int i = 0; i < PBCH_A; i++) bits.push_back(env.rng.range(0, 1));
      code_bits = encode_block(PBCH_A, PBCH_E, 1'b1, 0, bits);
      check(code_bits.size() == PBCH_E, $sformatf("%s: MIB encoded", name), 1'b1);

      if (env.rng.chance(12)) count = LLRS_PER_CCE * env.rng.range(1, PBCH_CCES - 1) + env.rng.range(-7, 7);
      else count = LLRS_PER_CCE * env.rng.range(PBCH_CCES, CCE_DEPTH) + env.rng.range(0, 7);
      if (env.rng.chance(6)) count = CORESET_LLRS + LLRS_PER_BEAT * env.rng.range(1, 30);
      env.random_llrs(job, count);
      foreach (code_bits[k]) begin
        int magnitude;
        int value;
        if (k >= job.llr.size()) break;
        case (profile)
          PROFILE_FULL:  magnitude = 31;
          PROFILE_SMALL: magnitude = env.rng.range(1, 3);
          default:       magnitude = env.rng.range(1, 31);
        endcase
        value = code_bits[k] != 0 ? -magnitude : magnitude;
        if (profile == PROFILE_FLIPS && env.rng.chance(4)) value = -value;
        job.llr[k] = value;
      end
      clean = profile != PROFILE_FLIPS;
      return job;
    endfunction

    // The ORDER_DURING thread of run_job waits for half the beats while the
    // stream is still active, and a stream of a few beats can end before it
    // looks, so such a stream goes in before or after START instead.
    function order_e soak_order(tb_job job);
      order_e order = env.random_order();
      if (order == ORDER_DURING && job.beats() < 4) order = ORDER_AFTER;
      return order;
    endfunction

    // ------------------------------------------------------------------------
    // Steps
    // ------------------------------------------------------------------------

    task automatic step_random(string what);
      tb_job  job = soak_random_job(what);
      order_e order;

      // Now and then a stream twice as long as the store, so a START
      // during it lands among the dropped beats
      if (env.rng.chance(6)) begin
        int length = LLRS_PER_BEAT * env.rng.range(2 * MAX_BEATS, 2 * MAX_BEATS + 40);
        while (job.llr.size() < length) job.llr.push_back(env.rng.range(-32, 31));
      end
      order = soak_order(job);
      discard_if_loaded();
      soak_job(job, order);
      job.release_model();
    endtask

    task automatic step_encoded(string what);
      tb_job job = encoded_job(what);
      discard_if_loaded();
      info($sformatf(
           "%s: L %0d budget %0d, %0d candidates, %0d descriptors, %0d CCEs",
           what,
           job.list_size,
           job.budget,
           plan.size(),
           job.desc.size(),
           job.cce_count()
           ));
      soak_job(job, soak_order(job));
      if (judged_truths() > 0) clean_truth(job);
      job.release_model();
    endtask

    task automatic step_pbch(string what);
      int    bits[$];
      bit    clean;
      tb_job job;

      // A committed block now and then, else one encoded here
      if (env.committed.size() != 0 && env.rng.chance(25)) begin
        tb_job pick = env.committed[env.rng.range(0, env.committed.size() - 1)];
        job = new(what);
        job.mode      = 1;
        job.list_size = env.rng.range(1, env.l_max);
        job.budget    = env.rng.range(0, 63);
        job.rnti      = pick.rnti;
        job.llr       = pick.llr;
        clean         = 1'b0;
      end else begin
        job = pbch_job(what, bits, clean);
      end
      discard_if_loaded();
      soak_job(job, soak_order(job));
      check_pbch(job, bits, clean);
      job.release_model();
    endtask

    // A short CORESET gives INVALID, and a clean MIB is FOUND with its payload
    function void check_pbch(tb_job job, int bits[$], bit clean);
      int          j = env.sink_mark;
      logic [63:0] header = j < env.sink.data.size() ? env.sink.data[j] : '0;
      bit          ok = j < env.sink.data.size() && header[19];
      check_pbch_header(job.name, job.cce_count() < PBCH_CCES ? ST_INVALID : int'(header[7:6]));
      if (job.cce_count() < PBCH_CCES) ok = ok && header[7:6] == 2'd3;
      else if (clean) begin
        ok = ok && header[7:6] == 2'd0 && j + 1 < env.sink.data.size();
        for (int i = 0; ok && i < PBCH_A; i++) if (int'(env.sink.data[j+1][i]) != bits[i]) ok = 1'b0;
      end
      check(ok, $sformatf(
            "%s: PBCH over %0d CCEs%s gives %s",
            job.name,
            job.cce_count(),
            clean ? " with a clean MIB" : "",
            header_text(
                header
            )
            ));
    endfunction

    // The next CORESET offered while a job runs is held until the job ends,
    // flows from the first idle cycle, and the next job takes it loaded.
    task automatic step_back_to_back(string what);
      bit     first_encoded = env.rng.chance(40);
      tb_job  first = first_encoded ? encoded_job({what, ", first"}) : taking_job({what, ", first"});
      tb_job  second = taking_job({what, ", second"});
      order_e order = env.rng.chance(50) ? ORDER_BEFORE : ORDER_AFTER;
      int     beats;
      bit     aborted;
      logic   [31:0] value;

      discard_if_loaded();
      first.build_model();
      beats = hfs_model_run(first.handle, env.l_max);
      check(beats > 0, $sformatf("%s: first job has records in the model (%0d beats)", what, beats));
      probe_begin(first, beats);
      env.configure(first);
      env.sink_mark = env.sink.data.size();
      if (order == ORDER_BEFORE) begin
        env.load_stream(first);
        env.start(first, 1'b0);
        env.take_edge = env.start_edge;
      end else begin
        env.start(first, 1'b0);
        env.wait_cycles(env.rng.range(0, 30));
        env.send_stream(first);
        env.take_edge = env.source.last_edge;
      end
      fork
        env.source.send(second.llr, aborted);
      join_none
      env.wait_done(first);
      env.check_job(first, beats);
      probe_end(first, beats);
      if (first_encoded && judged_truths() > 0) clean_truth(first);
      loaded_shadow = 1'b0;
      cce_shadow    = first.cce_count();
      count_records(first, beats);
      first.release_model();

      // The held stream
      while (env.source.active) @(posedge env.vif.clk);
      check(!aborted && env.source.taken == second.beats(), $sformatf(
            "%s: next CORESET of %0d beats taken whole after the job", what, second.beats()));
      check(env.source.first_edge == env.done_edge - 1, $sformatf(
            "%s: next CORESET held during the job, first beat in the first idle cycle (edge %0d, JOB_DONE seen %0d)",
            what,
            env.source.first_edge,
            env.done_edge
            ));
      stream_done(second);
      env.status(value);
      check(value[STATUS_LOADED] && !value[STATUS_RECEIVING] && cce_count_of(value) == cce_shadow,
            $sformatf("%s: next CORESET loaded, CCE_COUNT %0d (STATUS %08h)", what, cce_shadow, value));
      run_loaded(second);
      second.release_model();
    endtask

    // DISCARD with nothing loaded, of a loaded CORESET, during a stream, and
    // of a CORESET that holds a second one off
    task automatic step_discard(string what);
      tb_job       first = taking_job({what, ", first"});
      tb_job       second;
      logic [31:0] value;
      bit          aborted;

      discard_if_loaded();
      env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, {what, ": DISCARD with nothing loaded"}, 1'b1);
      expect_status(what, "nothing loaded");

      case (env.rng.range(0, 2))
        0: begin
          // Loaded, then dropped
          env.load_stream(first);
          stream_done(first);
          env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, {what, ": DISCARD"}, 1'b1);
          loaded_shadow = 1'b0;
          cce_shadow    = 0;
          expect_status(what, "DISCARD of a loaded CORESET");
        end
        1: begin
          // No effect on a stream in progress, then a job over it. A
          // DISCARD whose access phase falls after the TLAST cycle drops it.
          int target = env.rng.range(0, first.beats() - 1);
          bit dropped;
          fork
            env.source.send(first.llr, aborted);
            begin
              while (env.source.active && env.source.taken < target) @(posedge env.vif.clk);
              env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, {
                            what, ": DISCARD during a stream"}, 1'b1);
            end
          join
          check(!aborted && env.source.taken == first.beats(), {what, ": stream taken whole"}, 1'b1);
          dropped = env.apb.last_edge > env.source.last_edge;
          stream_done(first);
          if (dropped) begin
            loaded_shadow = 1'b0;
            cce_shadow    = 0;
          end
          expect_status(what, dropped ? "DISCARD after the TLAST beat" : "DISCARD during a stream");
          if (!dropped) run_loaded(first);
        end
        default: begin
          // A second CORESET held off, let in by DISCARD
          longint unsigned discard_edge;
          second = taking_job({what, ", second"});
          env.load_stream(first);
          stream_done(first);
          fork
            env.source.send(second.llr, aborted);
          join_none
          env.wait_cycles(env.rng.range(20, 300));
          check(env.source.taken == 0 && !env.vif.s_axis_tready, {
                what, ": second CORESET held while the first is loaded"});
          env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, {what, ": DISCARD"}, 1'b1);
          discard_edge = env.apb.last_edge;
          while (env.source.active) @(posedge env.vif.clk);
          check(!aborted && env.source.taken == second.beats() && env.source.first_edge == discard_edge + 1,
                $sformatf(
                "%s: second CORESET flows from the cycle DISCARD takes effect (first beat edge %0d, DISCARD %0d)",
                what,
                env.source.first_edge,
                discard_edge
                ));
          stream_done(second);
          expect_status(what, "second CORESET after DISCARD");
          if (env.rng.chance(50)) run_loaded(second);
          second.release_model();
        end
      endcase
      first.release_model();
    endtask

    // Idle commands: pushes read back, a full queue, CLEAR_QUEUE, refused
    // STARTs and multi-bit commands, RNTI and JOB_CFG writes, each judged
    // against the specification while the counters stay as they are
    task automatic step_commands(string what);
      apb_driver   apb = env.apb;
      int          count = env.rng.chance(15) ? QUEUE_DEPTH : env.rng.range(0, 12);
      int          words[$];
      logic [31:0] cfg;
      int          errors = checks_failed;
      int          entry;
      logic [31:0] rnti_word;

      discard_if_loaded();
      for (int i = 0; i < count; i++) begin
        words.push_back(int'(env.rng.next()));
        apb.write(REG_DESC_PUSH, 32'(words[i]), 4'b1111, 1'b0, "", 1'b1);
      end
      if (count == QUEUE_DEPTH)
        write_refused(REG_DESC_PUSH, env.rng.next(), 4'b1111, {what, ": push into a full queue"});
      apb.read(REG_STATUS, 32'(count) << 16, 32'h003F_0000, 1'b0, "", 1'b1);
      for (int i = 0; i < count; i += env.rng.range(1, 5))
        apb.read(desc_addr(i), 32'(words[i]) & DESC_MASK, '1, 1'b0, "", 1'b1);
      if (count < QUEUE_DEPTH) apb.read(desc_addr(count), 0, '1, 1'b0, "", 1'b1);

      // Refused and void commands
      for (int k = env.rng.range(1, 4); k > 0; k--) begin
        case (env.rng.range(0, 4))
          0: begin
            apb.write(REG_JOB_CFG, job_cfg_word(0, 0, env.rng.range(0, 63)));
            apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, "", 1'b1);
            irq_shadow[IRQ_CONFIG_ERR_BIT] = 1'b1;
          end
          1: begin
            apb.write(REG_JOB_CFG, job_cfg_word(env.rng.range(2, 3), 1, 48));
            apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, "", 1'b1);
            irq_shadow[IRQ_CONFIG_ERR_BIT] = 1'b1;
          end
          2: begin
            if (count > 0) begin
              apb.write(REG_JOB_CFG, job_cfg_word(1, env.rng.range(1, env.l_max), 48));
              apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, "", 1'b1);
              irq_shadow[IRQ_CONFIG_ERR_BIT] = 1'b1;
            end
          end
          3: begin
            int multiple[4] = '{3, 5, 6, 7};
            write_refused(REG_CTRL, 32'(multiple[env.rng.range(0, 3)]) | (env.rng.next() & 32'hFFFF_FFF8),
                          4'b1111, {what, ": several command bits"});
          end
          default: begin
            write_refused(REG_CTRL, 32'(1 << env.rng.range(0, 2)), 4'(env.rng.range(0, 14)), {
                          what, ": command with partial strobes"});
          end
        endcase
      end
      apb.write(REG_CTRL, env.rng.next() & 32'hFFFF_FFF8, 4'b1111, 1'b0, "", 1'b1);
      apb.read(REG_STATUS, 32'(count) << 16, 32'h003F_0007, 1'b0, "", 1'b1);
      apb.read(REG_IRQ_STATUS, 32'(irq_shadow), '1, 1'b0, "", 1'b1);

      // Registers written and read back
      entry = env.rng.range(0, RNTI_ENTRIES - 1);
      rnti_word = env.rng.next();
      apb.write(rnti_addr(entry), rnti_word, 4'b1111, 1'b0, "", 1'b1);
      apb.read(rnti_addr(entry), rnti_word & RNTI_MASK, '1, 1'b0, "", 1'b1);
      cfg = env.rng.next();
      apb.write(REG_JOB_CFG, cfg, 4'b1111, 1'b0, "", 1'b1);
      apb.read(REG_JOB_CFG, cfg & JOB_CFG_MASK, '1, 1'b0, "", 1'b1);

      // Empty queue again
      apb.write(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT), 4'b1111, 1'b0, "", 1'b1);
      apb.read(REG_STATUS, 0, 32'h003F_0007, 1'b0, "", 1'b1);
      apb.read(desc_addr(0), 0, '1, 1'b0, "", 1'b1);
      check(checks_failed == errors, $sformatf(
            "%s: %0d pushes, refused and void commands, writes and reads as specified", what, count));
    endtask

    // A reset in mid-traffic. Half of them cut a random job at a random
    // point and start the next one with an APB write and a stream beat in
    // the first cycle after the reset. The others are the bench's reset with
    // traffic on all ports over a committed case, each with one kind of
    // first access.
    task automatic step_reset(string what);
      resets++;
      if (env.rng.chance(50)) begin
        string next_cases[4] = '{"blind_l1", "blind_l4", "blind_lN", "pbch_l1"};
        tb_job base = library_job("blind_lN");
        int    phase = env.rng.range(0, 3);
        if (base == null) return;
        base.release_model();
        discard_if_loaded();
        info($sformatf("%s: reset with traffic over blind_lN, phase %0d", what, phase));
        // A phase-3 reset comes at least two cycles after the take, because
        // the held stream's thread only starts once the bench first waits.
        reset_with_traffic(base, phase, env.rng.range(0, 2), next_cases[env.rng.range(0, 3)], 2,
                           env.rng.range(2, 3000));
        env.apb.idle_percent = 0;
        adopt_state(what);
      end else begin
        cut_job(what);
      end
    endtask

    task automatic cut_job(string what);
      tb_job job = taking_job({what, ", cut job"});
      tb_job next = taking_job({what, ", job after the reset"});
      tb_job copy;
      int    beats;
      int    point = env.rng.range(0, 3);
      int    counts[4];
      bit    aborted;
      logic  [31:0] value;

      discard_if_loaded();
      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);
      env.configure(job);
      env.sink_mark = env.sink.data.size();
      if (point == 0 && job.beats() < 3) point = 1;
      if (point == 2 && beats < 2) point = 1;
      info($sformatf("%s: cut point %0d, %0d record beats in the model", what, point, beats));
      case (point)
        0: begin
          // In the job's own stream, after START
          int target = env.rng.range(1, job.beats() - 2);
          env.start(job, 1'b0);
          fork
            env.source.send(job.llr, aborted);
          join_none
          while (env.source.taken < target && env.source.active) @(posedge env.vif.clk);
          env.status(value);
          check(value[STATUS_BUSY] && (value[STATUS_RECEIVING] || !env.source.active), $sformatf(
                "%s: BUSY and RECEIVING before the reset (STATUS %08h)", what, value));
        end
        1: begin
          // In the decode
          env.load_stream(job);
          env.start(job, 1'b0);
          env.wait_cycles(env.rng.range(0, 3000));
        end
        2: begin
          // In the record stream
          int target = env.sink_mark + env.rng.range(1, beats - 1);
          env.load_stream(job);
          env.start(job, 1'b0);
          while (env.sink.data.size() < target && !env.vif.irq) @(posedge env.vif.clk);
        end
        default: begin
          // With records held
          env.sink.hold = 1'b1;
          env.load_stream(job);
          env.start(job, 1'b0);
          while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
          env.wait_cycles(env.rng.range(1, 1000));
          env.sink.hold = 1'b0;
        end
      endcase

      // STATUS polling runs into the reset, and stops as it begins
      polling = 1'b1;
      fork
        poll_status();
      join_none
      env.wait_cycles(env.rng.range(1, 20));
      polling = 1'b0;

      // The model's counts of the next job, whose handle the reset task frees
      copy = new("counts");
      copy.mode      = next.mode;
      copy.list_size = next.list_size;
      copy.budget    = next.budget;
      copy.rnti      = next.rnti;
      copy.desc      = next.desc;
      copy.llr       = next.llr;
      copy.build_model();
      void'(hfs_model_run(copy.handle, env.l_max));
      foreach (counts[which]) counts[which] = hfs_model_cnt(copy.handle, which);
      copy.release_model();

      // A beat taken in the cycle before the reset is logged on the edge
      // after it, so the mark moves one edge later.
      fork
        begin
          @(posedge env.vif.clk);
          env.sink_mark = env.sink.data.size();
        end
      join_none
      first_cycle_reset(next);
      env.apb.idle_percent = 0;
      jobs_checked++;

      // What the next job left
      irq_shadow = '0;
      if (next.beats() > MAX_BEATS) irq_shadow[IRQ_STREAM_ERR_BIT] = 1'b1;
      foreach (counts[which]) counter_shadow[which] = 32'(counts[which]);
      counter_shadow[4] = 32'(env.done_edge - env.start_edge - 2);
      loaded_shadow = !next.takes_buffer();
      cce_shadow    = next.cce_count();
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // Job runs
    // ------------------------------------------------------------------------

    // One job through the bench's own flow, with the prober beside it
    task automatic soak_job(tb_job job, order_e order);
      int beats;
      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);
      info($sformatf(
           "%s: mode %0d L %0d budget %0d, %0d descriptors, %0d LLRs (%0d CCEs), order %s, %0d beats",
           job.name,
           job.mode,
           job.list_size,
           job.budget,
           job.desc.size(),
           job.llr.size(),
           job.cce_count(),
           order.name(),
           beats
           ));
      probe_begin(job, beats);
      env.run_job(job, order);
      probe_end(job, beats);
      if (beats < 0) begin
        // run_job clears every cause and the queue after a refused START
        irq_shadow = '0;
        refused_jobs++;
      end else if (job.takes_buffer()) begin
        loaded_shadow = 1'b0;
        cce_shadow    = job.cce_count();
      end
      count_records(job, beats);
    endtask

    // A job over the CORESET that is loaded now
    task automatic run_loaded(tb_job job);
      int beats;
      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);
      check(beats >= 0, $sformatf("%s: START accepted by the model", job.name), 1'b1);
      probe_begin(job, beats);
      start_loaded(job, beats);
      env.wait_done(job);
      env.check_job(job, beats);
      probe_end(job, beats);
      if (job.takes_buffer()) loaded_shadow = 1'b0;
      count_records(job, beats);
    endtask

    // ------------------------------------------------------------------------
    // Prober
    // ------------------------------------------------------------------------

    task automatic probe_begin(tb_job job, int beats);
      probe_job              = job;
      probe_beats            = beats;
      probe_stop             = 1'b0;
      probe_overflow         = beats >= 0 && job.takes_buffer() && job.beats() > MAX_BEATS;
      probe_overflow_cleared = 1'b0;
      probe_config_err       = irq_shadow[IRQ_CONFIG_ERR_BIT];
      probe_stream_err       = irq_shadow[IRQ_STREAM_ERR_BIT];
      probe_stream_known     = !probe_overflow;
      probe_enable           = 3'(1 << IRQ_JOB_DONE_BIT);
      samples.delete();
      probe_running = 1'b1;
      fork
        prober();
      join_none
    endtask

    // Stops the prober, judges its reads and keeps what the job left
    task automatic probe_end(tb_job job, int beats);
      longint unsigned clear_edge = env.apb.last_edge;
      probe_stop = 1'b1;
      while (probe_running) @(posedge env.vif.clk);
      judge_samples(job, beats, clear_edge);
      if (beats >= 0) begin
        jobs_checked++;
        irq_shadow[IRQ_CONFIG_ERR_BIT] = probe_config_err;
        irq_shadow[IRQ_STREAM_ERR_BIT] = probe_overflow ? !probe_overflow_cleared : probe_stream_err;
        for (int which = 0; which < 4; which++)
          counter_shadow[which] = 32'(hfs_model_cnt(job.handle, which));
        counter_shadow[4] = 32'(env.done_edge - env.start_edge - 2);
      end
    endtask

    // Reads of STATUS, the counters, IRQ_STATUS, IRQ_ENABLE, JOB_CFG, the
    // queue and the RNTI table at random gaps, and once a job a window of
    // locked writes while the output is held
    task automatic prober();
      bit                    window_used = 1'b0;
      int                    gap_max = env.rng.chance(30) ? 4 : env.rng.range(10, 200);
      logic [APB_ADDR_W-1:0] addr;
      logic [31:0]           rdata;
      bit                    err;
      bit                    done;
      sample_t               item;

      while (!probe_stop) begin
        int pick = env.rng.range(0, 99);
        if (pick < 30) addr = REG_STATUS;
        else if (pick < 55) addr = counter_addr(env.rng.range(0, COUNTERS - 1));
        else if (pick < 68) addr = REG_IRQ_STATUS;
        else if (pick < 74) addr = REG_IRQ_ENABLE;
        else if (pick < 80) addr = REG_JOB_CFG;
        else if (pick < 92) addr = desc_addr(env.rng.range(0, QUEUE_DEPTH - 1));
        else addr = rnti_addr(env.rng.range(0, RNTI_ENTRIES - 1));
        env.apb.transfer(1'b0, addr, '0, 4'b0000, rdata, err, done);
        item.addr         = addr;
        item.at           = env.vif.cycle - 1;
        item.value        = rdata;
        item.err          = err || !done;
        item.config_err   = probe_config_err;
        item.stream_known = probe_stream_known;
        item.stream_err   = probe_stream_err;
        item.enable       = probe_enable;
        samples.push_back(item);

        if (addr == REG_STATUS && rdata[STATUS_BUSY] && !window_used && probe_beats > 0
            && env.rng.range(0, 99) < probe_window_percent) begin
          window_used = 1'b1;
          window();
        end
        env.wait_cycles(env.rng.range(0, gap_max));
      end
      probe_running = 1'b0;
    endtask

    // Locked writes while the job's last record beat is held back, so the
    // job cannot end under them. Each must end with pslverr and prdata zero
    // and change nothing. The interrupt registers stay writable. A W1C of
    // STREAM_ERR is made only once its stream is over, and enables other
    // than JOB_DONE only while no cause can be set, because the bench
    // waits for the job's end on irq.
    task automatic window();
      tb_job       job = probe_job;
      string       what = $sformatf("%s, locked window", job.name);
      int          errors = checks_failed;
      bit          stream_over;
      bit          stream_safe;
      logic [2:0]  clear;
      logic [31:0] value;
      logic [31:0] cfg = job_cfg_word(job.mode, job.list_size, job.budget);
      int          touched[$];
      int          stall;

      env.sink.hold = 1'b1;
      env.wait_cycles(2);
      if (env.sink.data.size() - env.sink_mark >= probe_beats) begin
        env.sink.hold = 1'b0;
        return;
      end
      windows++;
      stream_over = env.sink.data.size() > env.sink_mark;
      stream_safe = stream_over || !probe_overflow;

      // W1C of the causes that cannot be set now
      clear = 3'(1 << IRQ_CONFIG_ERR_BIT);
      if (stream_safe && env.rng.chance(70)) clear[IRQ_STREAM_ERR_BIT] = 1'b1;
      if (env.rng.chance(20)) clear = 3'(1 << IRQ_CONFIG_ERR_BIT);
      env.apb.write(REG_IRQ_STATUS, 32'(clear), 4'b1111, 1'b0, "", 1'b1);
      probe_config_err = 1'b0;
      if (clear[IRQ_STREAM_ERR_BIT]) begin
        probe_stream_err   = 1'b0;
        probe_stream_known = 1'b1;
        if (probe_overflow) probe_overflow_cleared = 1'b1;
      end
      env.apb.read_value(REG_IRQ_STATUS, value);
      check(value[IRQ_JOB_DONE_BIT] == 0 && value[IRQ_CONFIG_ERR_BIT] == 0
            && (!probe_stream_known || value[IRQ_STREAM_ERR_BIT] == probe_stream_err), $sformatf(
            "%s: IRQ_STATUS %03b after W1C %03b", what, value[2:0], clear), 1'b1);

      // Locked writes
      for (int k = env.rng.range(2, 16); k > 0; k--) begin
        case (env.rng.range(0, 4))
          0: write_refused(REG_JOB_CFG, env.rng.next(), 4'b1111, what);
          1: begin
            int entry = env.rng.range(0, RNTI_ENTRIES - 1);
            write_refused(rnti_addr(entry), env.rng.next(), 4'b1111, what);
            touched.push_back(entry);
          end
          2: write_refused(REG_DESC_PUSH, env.rng.next(), 4'b1111, what);
          3: write_refused(REG_CTRL, 32'(env.rng.range(0, 7)), 4'b1111, what);
          default: write_refused(REG_CTRL, env.rng.next(), 4'b1111, what);
        endcase
      end
      env.apb.read(REG_JOB_CFG, cfg, '1, 1'b0, "", 1'b1);
      foreach (touched[k])
        env.apb.read(rnti_addr(touched[k]), 32'(job.rnti[touched[k]]) & RNTI_MASK, '1, 1'b0, "", 1'b1);
      if (job.desc.size() < QUEUE_DEPTH) env.apb.read(desc_addr(job.desc.size()), 0, '1, 1'b0, "", 1'b1);
      if (job.desc.size() > 0) begin
        int i = env.rng.range(0, job.desc.size() - 1);
        env.apb.read(desc_addr(i), 32'(job.desc[i]) & DESC_MASK, '1, 1'b0, "", 1'b1);
      end
      env.status(value);
      check(value[STATUS_BUSY] && queue_count_of(value) == job.desc.size(), $sformatf(
            "%s: BUSY with the queue kept (STATUS %08h)", what, value), 1'b1);
      env.apb.read(REG_IRQ_STATUS, 0, 32'(1 << IRQ_CONFIG_ERR_BIT), 1'b0, "", 1'b1);

      // Enables, and the whole sweep now and then
      if (stream_safe && clear[IRQ_STREAM_ERR_BIT]) begin
        logic [2:0] enable = 3'(env.rng.range(0, 7));
        bit         level;
        env.apb.write(REG_IRQ_ENABLE, 32'(enable), 4'b1111, 1'b0, "", 1'b1);
        probe_enable = enable;
        @(posedge env.vif.clk);
        @(posedge env.vif.clk);
        level = env.vif.irq;
        env.apb.read(REG_IRQ_ENABLE, 32'(enable), '1, 1'b0, "", 1'b1);
        check(!level, $sformatf("%s: irq low with enables %03b and no cause", what, enable), 1'b1);
        if (job.desc.size() < QUEUE_DEPTH && env.rng.chance(25)) begin
          lock_sweep(job, what);
          sweeps++;
        end
        env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_JOB_DONE_BIT), 4'b1111, 1'b0, "", 1'b1);
        probe_enable = 3'(1 << IRQ_JOB_DONE_BIT);
      end
      check(checks_failed == errors, $sformatf(
            "%s: locked writes refused with no effect, interrupt registers writable", what));

      // Stall, now and then a long one
      stall = env.rng.chance(20) ? env.rng.range(1000, 6000) : env.rng.range(0, 300);
      env.wait_cycles(stall);
      env.sink.hold = 1'b0;
    endtask

    // Reads before START see the state the last step left, reads while
    // BUSY the running job, and reads after JOB_DONE its final state. The
    // job ends in cycle done_edge - 2 (BUSY clear, JOB_DONE set, queue
    // empty), and CNT_CYCLES counts from the START edge.
    function void judge_samples(tb_job job, int beats, longint unsigned clear_edge);
      longint unsigned start = env.start_edge;
      longint unsigned set_at = env.done_edge - 2;
      bit              accepted = beats >= 0;
      logic [31:0]     last_count[COUNTERS];
      int              cycle_offset = -1;
      int              phases[3] = '{0, 0, 0};
      int              bad = 0;
      string           detail = "";
      logic [31:0]     cfg = job_cfg_word(job.mode, job.list_size, job.budget);

      foreach (last_count[which]) last_count[which] = '0;
      foreach (samples[n]) begin
        sample_t         item = samples[n];
        longint unsigned at = item.at;
        int              phase = !accepted || at < start ? 0 : at < set_at ? 1 : 2;
        bit              ok = !item.err;
        int              which = (int'(item.addr) - int'(REG_CNT_DECODED)) / 4;
        logic [31:0]     value = item.value;
        string           name = $sformatf("0x%03h", item.addr);
        phases[phase]++;

        // Phase 2 only lasts until the bench's W1C of JOB_DONE
        if (item.addr == REG_STATUS) begin
          name = "STATUS";
          if (phase == 0) ok = ok && !value[STATUS_BUSY];
          else if (phase == 1) begin
            ok = ok && value[STATUS_BUSY] && queue_count_of(value) == job.desc.size();
            if (job.takes_buffer() && at >= env.take_edge + 2)
              ok = ok && !value[STATUS_LOADED] && !value[STATUS_RECEIVING]
                  && cce_count_of(value) == job.cce_count();
          end else ok = ok && !value[STATUS_BUSY] && queue_count_of(value) == 0;
        end else if (item.addr >= REG_CNT_DECODED && item.addr <= REG_CNT_CYCLES) begin
          name = $sformatf("counter %0d", which);
          if (phase == 0) ok = ok && value == counter_shadow[which];
          else if (which == 4) begin
            if (phase == 2) ok = ok && longint'(value) == set_at - start;
            else begin
              int counted = int'(longint'(value) - longint'(at - start));
              if (cycle_offset < 0) cycle_offset = counted;
              ok = ok && (counted == 0 || counted == 1) && counted == cycle_offset;
            end
          end else begin
            logic [31:0] final_count = 32'(hfs_model_cnt(job.handle, which));
            if (phase == 2) ok = ok && value == final_count;
            else ok = ok && value <= final_count && value >= last_count[which];
            last_count[which] = value;
          end
        end else if (item.addr == REG_IRQ_STATUS) begin
          // A refused START sets CONFIG_ERR and run_job then clears every cause
          bit judged = accepted || at < start;
          name = "IRQ_STATUS";
          ok = ok && value[31:3] == 0;
          if (judged) ok = ok && value[IRQ_CONFIG_ERR_BIT] == item.config_err;
          if (judged && item.stream_known && phase < 2)
            ok = ok && value[IRQ_STREAM_ERR_BIT] == item.stream_err;
          if (phase < 2 && judged) ok = ok && !value[IRQ_JOB_DONE_BIT];
          if (phase == 2 && at + 1 < clear_edge) ok = ok && value[IRQ_JOB_DONE_BIT];
        end else if (item.addr == REG_IRQ_ENABLE) begin
          name = "IRQ_ENABLE";
          if (phase == 1) ok = ok && value == 32'(item.enable);
        end else if (item.addr == REG_JOB_CFG) begin
          name = "JOB_CFG";
          if (phase > 0) ok = ok && value == cfg;
        end else if (int'(item.addr) >= int'(REG_DESC_BASE)
                     && int'(item.addr) < int'(REG_DESC_BASE) + 4 * QUEUE_DEPTH) begin
          int index = (int'(item.addr) - int'(REG_DESC_BASE)) / 4;
          name = $sformatf("DESC[%0d]", index);
          if (phase == 1)
            ok = ok && value == (index < job.desc.size() ? 32'(job.desc[index]) & DESC_MASK : 0);
          else if (phase == 2) ok = ok && value == 0;
        end else begin
          int entry = (int'(item.addr) - int'(REG_RNTI_BASE)) / 4;
          name = $sformatf("RNTI[%0d]", entry);
          if (phase > 0) ok = ok && value == (32'(job.rnti[entry]) & RNTI_MASK);
        end
        if (!ok) begin
          if (bad == 0)
            detail = $sformatf(
                ", first: %s = %08h (pslverr %0d) read in cycle %0d, START edge %0d, end cycle %0d, take edge %0d",
                name,
                value,
                item.err,
                at,
                start,
                accepted ? set_at : 0,
                env.take_edge
            );
          bad++;
        end
      end
      samples_checked += samples.size();
      check(bad == 0, $sformatf(
            "%s: %0d reads before, %0d during and %0d after the job agree with it%s",
            job.name,
            phases[0],
            phases[1],
            phases[2],
            detail
            ), 1'b0);
    endfunction

    // ------------------------------------------------------------------------
    // State kept between steps
    // ------------------------------------------------------------------------

    // A stream taken whole loads its CORESET and sets STREAM_ERR past 432 beats
    function void stream_done(tb_job job);
      loaded_shadow = 1'b1;
      cce_shadow    = job.cce_count();
      if (job.beats() > MAX_BEATS) irq_shadow[IRQ_STREAM_ERR_BIT] = 1'b1;
    endfunction

    task automatic discard_if_loaded();
      if (!loaded_shadow) return;
      env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, "", 1'b1);
      loaded_shadow = 1'b0;
      cce_shadow    = 0;
    endtask

    task automatic expect_status(string what, string phase);
      logic [31:0] value;
      logic [31:0] wanted = (32'(cce_shadow) << 8) | (32'(loaded_shadow) << STATUS_LOADED);
      env.status(value);
      check(value == wanted, $sformatf(
            "%s: %s, STATUS %08h, expected %08h", what, phase, value, wanted), 1'b1);
    endtask

    // After a step whose job ran inside a reset task, the state is read back
    // once. That task has checked its records and counters against the model.
    task automatic adopt_state(string what);
      logic [31:0] value;
      env.status(value);
      loaded_shadow = value[STATUS_LOADED];
      cce_shadow    = cce_count_of(value);
      env.apb.read_value(REG_IRQ_STATUS, value);
      irq_shadow = value[2:0];
      for (int which = 0; which < COUNTERS; which++)
        env.apb.read_value(counter_addr(which), counter_shadow[which]);
      jobs_checked++;
    endtask

    function void count_records(tb_job job, int beats);
      for (int j = 0; j < beats;) begin
        logic [63:0] header = hfs_model_beat(job.handle, j);
        status_count[header[7:6]]++;
        j += record_beats(header);
      end
    endfunction

    // The idle block against the state the step has left, then random W1C
    // and enable writes with irq checked in the two cycles after each
    task automatic idle_audit(string what);
      logic [31:0] value;
      logic [31:0] counters[COUNTERS];
      bit          same = 1'b1;

      expect_status(what, "idle after the step");
      env.apb.read(REG_IRQ_STATUS, 32'(irq_shadow), '1, 1'b0, {what, ": IRQ_STATUS after the step"}, 1'b1);
      read_counters(counters);
      foreach (counters[which]) if (counters[which] != counter_shadow[which]) same = 1'b0;
      check(same, $sformatf(
            "%s: counters %0d %0d %0d %0d %0d, expected %0d %0d %0d %0d %0d",
            what,
            counters[0],
            counters[1],
            counters[2],
            counters[3],
            counters[4],
            counter_shadow[0],
            counter_shadow[1],
            counter_shadow[2],
            counter_shadow[3],
            counter_shadow[4]
            ), 1'b1);

      // Interrupt traffic
      for (int k = env.rng.range(0, 3); k > 0; k--) begin
        logic [2:0] enable = 3'(env.rng.range(0, 7));
        if (env.rng.chance(50)) begin
          logic [2:0] clear = 3'(env.rng.range(1, 7));
          irq_shadow = irq_shadow & ~clear;
          irq_step(32'(clear) | (env.rng.next() & 32'hFFFF_FFF8), 32'(enable), irq_shadow);
        end else begin
          irq_step(32'h0, 32'(enable), irq_shadow);
        end
      end
      env.apb.read(REG_IRQ_STATUS, 32'(irq_shadow), '1, 1'b0, {what, ": IRQ_STATUS after W1C"}, 1'b1);
      env.apb.write(REG_IRQ_ENABLE, 0, 4'b1111, 1'b0, "", 1'b1);
    endtask
  endclass

endpackage
