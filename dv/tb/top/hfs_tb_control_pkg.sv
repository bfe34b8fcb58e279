// ----------------------------------------------------------------------------
// hfs_tb_control_pkg.sv : interrupt, job-boundary, stream and shared-key tests
// ----------------------------------------------------------------------------

package hfs_tb_control_pkg;

  import hfs_pkg::*;
  import hfs_model_dpi_pkg::*;
  import hfs_tb_pkg::*;
  import hfs_tb_directed_pkg::*;
  import hfs_tb_corner_pkg::*;

  localparam int COUNTERS = 5;
  localparam int SWEEP_READS = 24;

  typedef logic [31:0] word_list_t[$];

  // ==========================================================================
  // Control tests
  // ==========================================================================

  class tb_control extends tb_corner;
    // Distinct delays seen from an event to its IRQ_STATUS bit
    bit stream_delays[longint unsigned];
    bit empty_delays[longint unsigned];
    bit end_delays[longint unsigned];

    function new(tb_env environment);
      super.new(environment);
    endfunction

    task automatic run(string name, string job_path);
      env.apply_pins();
      case (name)
        "irq_cross", "job_boundary", "stream_status", "shared_key": begin
          watch_tlast();
          if (name == "irq_cross") test_irq_cross();
          else if (name == "job_boundary") test_job_boundary();
          else if (name == "stream_status") test_stream_status();
          else test_shared_key();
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

    // Edge of the first rise of irq from low, or 0 within the limit
    task automatic first_rise(output longint unsigned rise_at, input int limit);
      bit was_low = 1'b0;
      rise_at = 0;
      for (int count = 0; count < limit && rise_at == 0; count++) begin
        @(posedge env.vif.clk);
        if (env.vif.irq && was_low) rise_at = env.vif.cycle;
        if (!env.vif.irq) was_low = 1'b1;
      end
    endtask

    // Waits so that a transfer issued next has its access phase in the
    // cycle before the given edge
    task automatic wait_for_access(longint unsigned access_edge);
      while (env.vif.cycle + 2 < access_edge) @(posedge env.vif.clk);
    endtask

    // CONFIG_ERR from a START refused for LIST_SIZE 0, leaving JOB_CFG valid
    task automatic raise_config_err();
      env.apb.write(REG_JOB_CFG, job_cfg_word(0, 0, QUEUE_DEPTH));
      env.apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, "START with LIST_SIZE 0",
                    1'b1);
      env.apb.write(REG_JOB_CFG, job_cfg_word(0, 1, QUEUE_DEPTH));
    endtask

    // JOB_DONE from an empty PDCCH job
    task automatic raise_job_done();
      env.apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b0, "START of an empty job",
                    1'b1);
      env.wait_cycles(int'(BOUND_END) + 2);
    endtask

    task automatic read_counters(output logic [31:0] value[COUNTERS]);
      for (int which = 0; which < COUNTERS; which++)
        env.apb.read_value(counter_addr(which), value[which]);
    endtask

    task automatic counters_kept(logic [31:0] saved[COUNTERS], string what);
      logic [31:0] value       [COUNTERS];
      bit          same = 1'b1;
      read_counters(value);
      foreach (value[which]) if (value[which] != saved[which]) same = 1'b0;
      check(same, $sformatf(
            "%s: counters %0d %0d %0d %0d %0d kept (were %0d %0d %0d %0d %0d)",
            what,
            value[0],
            value[1],
            value[2],
            value[3],
            value[4],
            saved[0],
            saved[1],
            saved[2],
            saved[3],
            saved[4]
            ));
    endtask

    // Random LLRs for the beats of a stream that overflows by one beat
    function tb_job overflow_stream(string name);
      tb_job job = new(name);
      for (int i = 0; i < LLRS_PER_BEAT * (MAX_BEATS + 1); i++) begin
        job.llr.push_back(env.rng.range(-32, 31));
      end
      return job;
    endfunction

    // ------------------------------------------------------------------------
    // irq_cross
    // ------------------------------------------------------------------------

    // W1C writes of several causes at once, swept across the cycle in which
    // one cause is set by its event. The written bits of the other causes
    // must clear in any cycle, and the event's own bit stays set when the
    // write meets the event. Last, an empty job's JOB_DONE and a stream's
    // STREAM_ERR are set in one cycle with a W1C of every cause in it.
    task automatic test_irq_cross();
      tb_job base = library_job("blind_l1");
      tb_job stream = overflow_stream("overflow stream");
      logic [2:0] masks[$] = '{3'b111, 3'b101, 3'b001, 3'b100, 3'b011};
      logic [2:0] end_masks[$] = '{3'b111, 3'b110, 3'b011};
      longint unsigned end_delay;

      if (base == null) return;
      base.release_model();
      env.apb.idle_percent   = 0;
      env.source.gap_percent = 0;
      env.sink.ready_percent = 100;

      // Other causes cleared in the cycle STREAM_ERR is set
      foreach (masks[m]) begin
        for (int offset = -2; offset <= 4; offset++) w1c_at_overflow(stream, masks[m], offset);
      end
      check(stream_delays.size() == 1, $sformatf(
            "STREAM_ERR set a fixed number of cycles after the first dropped beat (%0d distinct)",
            stream_delays.size()
            ));
      foreach (masks[m]) expect_hit($sformatf("W1C %03b in the cycle STREAM_ERR is set", masks[m]));

      // Other causes cleared in the cycle JOB_DONE is set; the first pass
      // finds the end relative to the record's release.
      w1c_at_job_end(base, 3'b111, 60);
      check(end_delays.size() == 1, "job end found behind the released record");
      if (end_delays.size() != 1) return;
      void'(end_delays.first(end_delay));
      foreach (end_masks[m]) begin
        for (int offset = -2; offset <= 1; offset++)
        w1c_at_job_end(base, end_masks[m], int'(end_delay) - 1 + offset);
      end
      check(end_delays.size() == 1, $sformatf(
            "the job ends a fixed number of cycles after its record is released (%0d distinct)",
            end_delays.size()
            ));
      foreach (end_masks[m])
        expect_hit($sformatf("W1C %03b in the cycle JOB_DONE is set", end_masks[m]));

      // JOB_DONE and STREAM_ERR in one cycle
      for (int pass = 0; pass < 3; pass++) empty_job_delay();
      check(
          empty_delays.size() == 1 && stream_delays.size() == 1, $sformatf(
          "empty job ends a fixed number of cycles after START (%0d distinct)", empty_delays.size()
          ));
      if (empty_delays.size() == 1 && stream_delays.size() == 1)
        for (int shift = -2; shift <= 0; shift++) both_events(stream, shift);
      expect_hit("JOB_DONE and STREAM_ERR set in one cycle with a W1C of every cause");
      stream.release_model();
    endtask

    // The 433rd beat is paused, then taken on a known edge, and the W1C has
    // its access phase offset cycles from that beat. JOB_DONE and CONFIG_ERR
    // are set first, and irq is enabled for STREAM_ERR alone, so its first
    // rise marks the cycle in which STREAM_ERR is set.
    task automatic w1c_at_overflow(tb_job stream, logic [2:0] mask, int offset);
      string what = $sformatf("W1C %03b at the overflow beat, offset %0d", mask, offset);
      logic [31:0] rdata;
      logic [31:0] value;
      logic [2:0] expected;
      bit err;
      bit done;
      bit aborted;
      longint unsigned event_at;
      longint unsigned rise_at;
      longint unsigned set_at;

      clear_loaded();
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      raise_config_err();
      raise_job_done();
      env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_STREAM_ERR_BIT));
      env.apb.read(REG_IRQ_STATUS, 32'h5, '1, 1'b0, {what, ": JOB_DONE and CONFIG_ERR set first"},
                   1'b1);

      // Beat and write placed
      env.source.pause_before = MAX_BEATS;
      env.source.resume_at    = '1;
      fork
        env.source.send(stream.llr, aborted);
      join_none
      while (!env.source.paused) @(posedge env.vif.clk);
      event_at = env.vif.cycle + 4;
      env.source.resume_at = event_at;
      fork
        begin
          wait_for_access(event_at + 1 + longint'(offset));
          env.apb.transfer(1'b1, REG_IRQ_STATUS, 32'(mask), 4'b1111, rdata, err, done);
        end
        first_rise(rise_at, 40);
      join
      while (env.source.active) @(posedge env.vif.clk);
      env.source.pause_before = -1;
      check(
          done && !err && !aborted && rise_at != 0 && env.source.last_edge == event_at + 1
            && env.apb.last_edge == event_at + 1 + longint'(offset),
          $sformatf(
          "%s: beat and write taken as placed, irq rises (beat edge %0d, write edge %0d, rise %0d)",
          what,
          env.source.last_edge,
          env.apb.last_edge,
          rise_at
          ), 1'b1);
      if (rise_at == 0) return;

      // The write takes effect on its last edge, STREAM_ERR is seen from
      // the edge two before the rise of irq
      set_at = rise_at - 2;
      stream_delays[set_at-env.source.last_edge] = 1;
      expected = ~mask;
      if (env.apb.last_edge <= set_at) expected[IRQ_STREAM_ERR_BIT] = 1'b1;
      if (env.apb.last_edge == set_at)
        hit($sformatf("W1C %03b in the cycle STREAM_ERR is set", mask));
      env.apb.read_value(REG_IRQ_STATUS, value);
      check(value == 32'(expected), $sformatf(
            "%s: IRQ_STATUS %03b, expected %03b (write edge %0d, STREAM_ERR from edge %0d)",
            what,
            value[2:0],
            expected,
            env.apb.last_edge,
            set_at
            ));

      // irq follows every enabled cause one cycle after the register
      env.apb.write(REG_IRQ_ENABLE, 32'h7);
      @(posedge env.vif.clk);
      @(posedge env.vif.clk);
      check(env.vif.irq == |expected, $sformatf(
            "%s: irq %0d with all causes enabled", what, env.vif.irq));
      env.status(value);
      check(!value[STATUS_BUSY] && value[STATUS_LOADED] && cce_count_of(value) == CCE_DEPTH,
            $sformatf("%s: idle, 32 CCEs loaded (STATUS %08h)", what, value), 1'b1);
      env.apb.write(REG_IRQ_ENABLE, 0);
      env.apb.write(REG_IRQ_STATUS, 32'h7);
    endtask

    // A job of one descriptor over a CORESET that overflowed, so STREAM_ERR
    // is set, and CONFIG_ERR from a refused START. The record is held and
    // released on a known edge, and the W1C has its access phase offset
    // cycles after that edge. irq is enabled for JOB_DONE alone.
    task automatic w1c_at_job_end(tb_job base, logic [2:0] mask, int offset);
      string                  what = $sformatf("W1C %03b at the job end, offset %0d", mask, offset);
      tb_job                  job = compose(what, base, '{base.desc[0]}, 1, QUEUE_DEPTH);
      logic            [31:0] rdata;
      logic            [31:0] value;
      logic            [ 2:0] expected;
      bit                     err;
      bit                     done;
      int                     beats;
      longint unsigned        release_at;
      longint unsigned        rise_at;
      longint unsigned        set_at;

      while (job.llr.size() < LLRS_PER_BEAT * (MAX_BEATS + 1))
        job.llr.push_back(env.rng.range(-32, 31));
      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);

      // STREAM_ERR and CONFIG_ERR set, then the job
      clear_loaded();
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      env.send_stream(job);
      raise_config_err();
      env.configure(job);
      env.apb.read(REG_IRQ_STATUS, 32'h6, '1, 1'b0, {what, ": STREAM_ERR and CONFIG_ERR set first"},
                   1'b1);
      env.sink.hold_until = '1;
      env.sink_mark = env.sink.data.size();
      env.start(job, 1'b0);
      while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
      release_at = env.vif.cycle + 4;
      env.sink.hold_until = release_at;
      fork
        begin
          wait_for_access(release_at + 1 + longint'(offset));
          env.apb.transfer(1'b1, REG_IRQ_STATUS, 32'(mask), 4'b1111, rdata, err, done);
        end
        first_rise(rise_at, 400);
      join
      env.sink.hold_until = 0;
      check(done && !err && rise_at != 0 && env.apb.last_edge == release_at + 1 + longint'(offset),
            $sformatf(
            "%s: write taken as placed, irq rises (write edge %0d, rise %0d)",
            what,
            env.apb.last_edge,
            rise_at
            ), 1'b1);
      if (rise_at == 0) begin
        job.release_model();
        return;
      end

      set_at = rise_at - 2;
      end_delays[set_at-release_at] = 1;
      expected = ~mask;
      if (env.apb.last_edge <= set_at) expected[IRQ_JOB_DONE_BIT] = 1'b1;
      if (env.apb.last_edge == set_at)
        hit($sformatf("W1C %03b in the cycle JOB_DONE is set", mask));
      env.apb.read_value(REG_IRQ_STATUS, value);
      check(value == 32'(expected), $sformatf(
            "%s: IRQ_STATUS %03b, expected %03b (write edge %0d, JOB_DONE from edge %0d)",
            what,
            value[2:0],
            expected,
            env.apb.last_edge,
            set_at
            ));
      records_match(job, beats, what);
      env.status(value);
      check(!value[STATUS_BUSY] && queue_count_of(value) == 0 && !value[STATUS_LOADED], $sformatf(
            "%s: idle, queue empty, nothing loaded (STATUS %08h)", what, value), 1'b1);
      @(posedge env.vif.clk);
      check(env.vif.irq == expected[IRQ_JOB_DONE_BIT], $sformatf(
            "%s: irq %0d follows JOB_DONE", what, env.vif.irq), 1'b1);
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      job.release_model();
    endtask

    // Cycles from the START of an empty job to JOB_DONE
    task automatic empty_job_delay();
      longint unsigned rise_at;
      longint unsigned start_at;
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      env.apb.write(REG_JOB_CFG, job_cfg_word(0, 1, QUEUE_DEPTH));
      env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_JOB_DONE_BIT));
      env.apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b0, "START of an empty job",
                    1'b1);
      start_at = env.apb.last_edge;
      first_rise(rise_at, 40);
      check(rise_at != 0 && rise_at - 2 - start_at <= BOUND_END, $sformatf(
            "empty job: JOB_DONE %0d cycles after START (at most %0d)",
            rise_at - 2 - start_at,
            BOUND_END
            ));
      if (rise_at != 0) empty_delays[rise_at-2-start_at] = 1;
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      env.apb.write(REG_IRQ_ENABLE, 0);
    endtask

    // The START of an empty job placed so that JOB_DONE is set shift cycles
    // after STREAM_ERR, and a W1C of every cause in the cycle of the dropped
    // beat. STREAM_ERR must stay set, and JOB_DONE too unless it was set
    // before the write. irq is enabled for JOB_DONE alone.
    task automatic both_events(tb_job stream, int shift);
      string                  what = $sformatf("JOB_DONE %0d cycles after STREAM_ERR", shift);
      longint unsigned        stream_delay;
      longint unsigned        empty_delay;
      logic            [31:0] rdata;
      logic            [31:0] value;
      logic            [ 2:0] expected;
      bit                     start_err;
      bit                     start_done;
      bit                     err;
      bit                     done;
      bit                     aborted;
      longint unsigned        event_at;
      longint unsigned        start_at;
      longint unsigned        clear_at;
      longint unsigned        stream_set;
      longint unsigned        done_set;
      longint unsigned        rise_at;

      void'(stream_delays.first(stream_delay));
      void'(empty_delays.first(empty_delay));

      // The W1C must follow the START by a whole transfer
      if (longint'(empty_delay) - longint'(shift) < 2) begin
        info($sformatf(
             "%s: not placed, the empty job ends %0d cycles after START", what, empty_delay));
        return;
      end

      clear_loaded();
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      raise_config_err();
      env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_JOB_DONE_BIT));
      env.source.pause_before = MAX_BEATS;
      env.source.resume_at    = '1;
      fork
        env.source.send(stream.llr, aborted);
      join_none
      while (!env.source.paused) @(posedge env.vif.clk);
      event_at = env.vif.cycle + 12;
      env.source.resume_at = event_at;

      // STREAM_ERR from edge stream_set, JOB_DONE from stream_set + shift
      stream_set = event_at + 1 + stream_delay;
      start_at = stream_set + longint'(shift) - empty_delay;
      clear_at = stream_set;
      fork
        begin
          wait_for_access(start_at);
          env.apb.transfer(1'b1, REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, rdata, start_err,
                           start_done);
          check(env.apb.last_edge == start_at, $sformatf(
                "%s: START at edge %0d as placed (%0d)", what, start_at, env.apb.last_edge), 1'b1);
          wait_for_access(clear_at);
          env.apb.transfer(1'b1, REG_IRQ_STATUS, 32'h7, 4'b1111, rdata, err, done);
        end
        first_rise(rise_at, 60);
      join
      while (env.source.active) @(posedge env.vif.clk);
      env.source.pause_before = -1;
      check(
          start_done && !start_err && done && !err && !aborted && rise_at != 0
            && env.source.last_edge == event_at + 1 && env.apb.last_edge == clear_at,
          $sformatf(
          "%s: START, beat and W1C taken as placed (beat %0d, W1C %0d, rise %0d)",
          what,
          env.source.last_edge,
          env.apb.last_edge,
          rise_at
          ));
      if (rise_at == 0) return;

      done_set = rise_at - 2;
      expected = 3'b000;
      expected[IRQ_STREAM_ERR_BIT] = env.apb.last_edge <= stream_set;
      expected[IRQ_JOB_DONE_BIT] = env.apb.last_edge <= done_set;
      if (done_set == stream_set && env.apb.last_edge == stream_set)
        hit("JOB_DONE and STREAM_ERR set in one cycle with a W1C of every cause");
      env.apb.read_value(REG_IRQ_STATUS, value);
      check(value == 32'(expected), $sformatf(
            "%s: IRQ_STATUS %03b, expected %03b (W1C edge %0d, STREAM_ERR from %0d, JOB_DONE from %0d)",
            what,
            value[2:0],
            expected,
            env.apb.last_edge,
            stream_set,
            done_set
            ));
      env.status(value);
      check(!value[STATUS_BUSY] && value[STATUS_LOADED] && cce_count_of(value
            ) == CCE_DEPTH && !env.vif.m_axis_tvalid, $sformatf(
            "%s: empty job over, stream loaded, no record (STATUS %08h)", what, value));
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      env.apb.write(REG_IRQ_ENABLE, 0);
    endtask

    // ------------------------------------------------------------------------
    // job_boundary
    // ------------------------------------------------------------------------

    // Counters survive refused STARTs and idle commands. A job refuses
    // locked writes from its second cycle, and CNT_CYCLES counts every
    // busy cycle. Back-to-back reads swept across the end of a job show
    // BUSY, QUEUE_COUNT and JOB_DONE change in one cycle, with the counters
    // final in that cycle.
    task automatic test_job_boundary();
      tb_job        base = library_job("blind_l1");
      tb_job        job;
      tb_job        loaded;
      int           words                          [       $];
      logic  [31:0] saved                          [COUNTERS];
      int           errors;

      if (base == null) return;
      base.release_model();
      env.apb.idle_percent = 0;
      env.source.gap_percent = 0;
      env.sink.ready_percent = 100;

      // A job with every counter above zero
      words = base.desc;
      words.push_back((base.desc[0] & int'(DESC_KEY_MASK)) | (1 << 24));
      words.push_back(desc_word(3, 3, 40, 0));
      job = compose("counted job", base, words, small_list(2), QUEUE_DEPTH);
      void'(scan_records(job, QUEUE_DEPTH));
      job.budget = scan_counts[0] - 1;
      run_scanned(job, ORDER_BEFORE);
      read_counters(saved);
      check(saved[0] != 0 && saved[1] != 0 && saved[2] != 0 && saved[3] != 0 && saved[4] != 0,
            $sformatf(
            "counted job: every counter above zero (%0d %0d %0d %0d %0d)",
            saved[0],
            saved[1],
            saved[2],
            saved[3],
            saved[4]
            ));
      job.release_model();

      // Refused STARTs and idle commands
      errors = checks_failed;
      env.apb.write(REG_JOB_CFG, job_cfg_word(0, 0, QUEUE_DEPTH));
      env.apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, "START with LIST_SIZE 0");
      counters_kept(saved, "START refused for LIST_SIZE 0");
      env.apb.write(REG_JOB_CFG, job_cfg_word(3, 1, QUEUE_DEPTH));
      env.apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, "START with MODE 3");
      counters_kept(saved, "START refused for MODE 3");
      if (env.l_max_param < 15) begin
        env.apb.write(REG_JOB_CFG, job_cfg_word(0, env.l_max_param + 1, QUEUE_DEPTH));
        env.apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1,
                      "START with LIST_SIZE above L_MAX");
        counters_kept(saved, "START refused for LIST_SIZE above L_MAX");
      end
      env.apb.write(REG_DESC_PUSH, desc_word(0, 8, 32, 0));
      env.apb.write(REG_JOB_CFG, job_cfg_word(1, 1, QUEUE_DEPTH));
      env.apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1,
                    "PBCH START with a descriptor queued");
      counters_kept(saved, "PBCH START refused with a descriptor queued");
      env.apb.write(REG_JOB_CFG, job_cfg_word(0, 1, QUEUE_DEPTH));
      env.apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT) | 32'(1 << CTRL_CLEAR_QUEUE_BIT), 4'b1111,
                    1'b1, "START and CLEAR_QUEUE together");
      env.apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b0111, 1'b1, "START with strb 0111");
      counters_kept(saved, "START refused for two commands and for its strobes");
      env.apb.write(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT));
      loaded = new("stream of 4 CCEs");
      env.random_llrs(loaded, LLRS_PER_CCE * 4);
      env.load_stream(loaded);
      env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT));
      env.apb.write(rnti_addr(9), 32'h0001_2345);
      env.apb.write(REG_IRQ_ENABLE, 32'h7);
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      env.apb.write(REG_IRQ_ENABLE, 32'h0);
      env.apb.write(rnti_addr(9), 32'h0);
      counters_kept(saved, "CLEAR_QUEUE, a stream, DISCARD and register writes");
      env.apb.read(REG_IRQ_STATUS, 0, '1, 1'b0, "", 1'b1);
      if (checks_failed == errors) hit("counters kept over refused STARTs and idle commands");
      expect_hit("counters kept over refused STARTs and idle commands");

      // START window and job end, each read landing on every phase
      for (int offset = 0; offset < 8; offset++) boundary_job(base, offset);
      expect_hit("locked write in the second cycle of a job");
      expect_hit("STATUS read in the last busy cycle");
      expect_hit("STATUS read in the first idle cycle");
      expect_hit("IRQ_STATUS read in the last busy cycle");
      expect_hit("IRQ_STATUS read in the first idle cycle");
      expect_hit("CNT_CYCLES read in the first idle cycle");
      expect_hit("CNT_DECODED read in the first idle cycle");
    endtask

    // One hypothesis of two members and an invalid descriptor, so all
    // records follow one decode and the job ends a fixed number of cycles
    // after their release. Even offsets load the CORESET before START, odd
    // ones after it, so the job waits.
    task automatic boundary_job(tb_job base, int offset);
      string what = $sformatf("job boundary, offset %0d", offset);
      int key = base.desc[0];
      tb_job job;
      logic [31:0] rdata;
      bit err;
      bit done;
      bit waits = offset % 2 != 0;
      int beats;
      int count;
      int decoded;
      longint unsigned release_at;
      longint unsigned rise_at;
      longint unsigned set_at;
      logic [APB_ADDR_W-1:0] sweep[4] = '{
          REG_STATUS,
          REG_CNT_CYCLES,
          REG_IRQ_STATUS,
          REG_CNT_DECODED
      };
      logic [APB_ADDR_W-1:0] read_addr[$];
      longint unsigned read_at[$];
      word_list_t read_value;
      int words[$];

      words.push_back(key);
      words.push_back((key & int'(DESC_KEY_MASK)) | ((((key >> 24) ^ 1) & 3) << 24));
      words.push_back(desc_word(0, 0, 40, 0));
      job = compose(what, base, words, small_list(2), QUEUE_DEPTH);
      job.build_model();
      beats   = hfs_model_run(job.handle, env.l_max);
      count   = job.desc.size();
      decoded = hfs_model_cnt(job.handle, 0);
      env.configure(job);
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      if (!waits) env.load_stream(job);
      env.sink.hold_until = '1;
      env.sink_mark = env.sink.data.size();
      env.start(job, 1'b0);
      start_window(job, waits, decoded);
      if (waits) begin
        env.send_stream(job);
        env.take_edge = env.source.last_edge;
      end else begin
        env.take_edge = env.start_edge;
      end

      // Reads back to back from a chosen edge after the record's release
      while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
      release_at = env.vif.cycle + 4;
      env.sink.hold_until = release_at;
      fork
        begin
          wait_for_access(release_at + longint'(offset));
          for (int n = 0; n < SWEEP_READS; n++) begin
            env.apb.transfer(1'b0, sweep[n%4], '0, 4'b0000, rdata, err, done);
            check(done && !err, $sformatf("%s: read 0x%03h without pslverr", what, sweep[n%4]),
                  1'b1);
            // Reads leave apb.last_edge alone, and with no idle cycles a
            // transfer returns on its own last edge.
            read_addr.push_back(sweep[n%4]);
            read_at.push_back(env.vif.cycle - 1);
            read_value.push_back(rdata);
          end
        end
        first_rise(rise_at, 400);
      join
      env.sink.hold_until = 0;
      check(rise_at != 0, {what, ": irq rises at the end of the job"});
      if (rise_at == 0) begin
        env.wait_done(job);
        job.release_model();
        return;
      end

      // JOB_DONE is set in cycle set_at, which must be the first idle cycle
      set_at = rise_at - 2;
      begin
        int bad = 0;
        int busy_offset = -1;
        string detail = "";
        foreach (read_at[n]) begin
          longint unsigned at = read_at[n];
          logic [31:0] value = read_value[n];
          bit idle = at >= set_at;
          bit ok = 1'b1;
          string name = "";
          case (read_addr[n])
            REG_STATUS: begin
              name = "STATUS";
              if (idle) ok = !value[STATUS_BUSY] && queue_count_of(value) == 0;
              else ok = value[STATUS_BUSY] && queue_count_of(value) == count;
            end
            REG_IRQ_STATUS: begin
              name = "IRQ_STATUS";
              ok   = value == 32'(idle);
            end
            REG_CNT_CYCLES: begin
              longint unsigned elapsed = at - env.start_edge;
              name = "CNT_CYCLES";
              if (idle) ok = longint'(value) == set_at - env.start_edge;
              else begin
                int counted = int'(longint'(value) - longint'(elapsed));
                if (busy_offset < 0) busy_offset = counted;
                ok = (counted == 0 || counted == 1) && counted == busy_offset;
              end
            end
            default: begin
              name = "CNT_DECODED";
              ok   = idle ? value == 32'(decoded) : value <= 32'(decoded);
            end
          endcase
          if (at + 1 == set_at) hit({name, " read in the last busy cycle"});
          if (at == set_at) hit({name, " read in the first idle cycle"});
          if (!ok) begin
            if (bad == 0)
              detail = $sformatf(
                  ", first: %s %08h read in cycle %0d, job ends in cycle %0d, START edge %0d",
                  name,
                  value,
                  at,
                  set_at,
                  env.start_edge
              );
            bad++;
          end
        end
        check(
            bad == 0, $sformatf(
            "%s: %0d reads across the end agree with one end cycle%s", what, read_at.size(), detail
            ));
      end

      // Records and the idle block
      records_match(job, beats, what);
      env.apb.read(desc_addr(0), 0, '1, 1'b0, {what, ": DESC[0] zero after the job"}, 1'b1);
      env.apb.read(REG_CNT_CYCLES, 32'(set_at - env.start_edge), '1, 1'b0, {
                   what, ": CNT_CYCLES holds after the job"}, 1'b1);
      env.apb.write(REG_IRQ_STATUS, 32'h7);
      job.release_model();
    endtask

    // Locked writes from the first transfer after START, STATUS and the
    // counters, and CNT_CYCLES counting one a cycle
    task automatic start_window(tb_job job, bit waits, int decoded);
      string                  what = $sformatf("%s, START window", job.name);
      longint unsigned        start_at = env.start_edge;
      logic            [31:0] value;
      logic            [31:0] first_cycles;
      logic            [31:0] second_cycles;
      longint unsigned        first_at;
      longint unsigned        second_at;
      int                     errors = checks_failed;

      write_refused(REG_DESC_PUSH, desc_word(1, 1, 40, 0), 4'b1111, {what, ": DESC_PUSH"});
      if (env.apb.last_edge == start_at + 2) hit("locked write in the second cycle of a job");
      write_refused(REG_JOB_CFG, job_cfg_word(1, 1, 0), 4'b1111, {what, ": JOB_CFG"});
      write_refused(rnti_addr(2), 32'h0001_7777, 4'b1111, {what, ": RNTI"});
      write_refused(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT), 4'b1111, {what, ": CLEAR_QUEUE"});
      env.status(value);
      check(value[STATUS_BUSY] && !value[STATUS_LOADED] && queue_count_of(value) == job.desc.size(),
            $sformatf("%s: BUSY, queue kept (STATUS %08h)", what, value), 1'b1);
      env.apb.read(desc_addr(job.desc.size()), 0, '1, 1'b0, {what, ": no descriptor added"}, 1'b1);
      env.apb.read(REG_JOB_CFG, job_cfg_word(job.mode, job.list_size, job.budget), '1, 1'b0, {
                   what, ": JOB_CFG kept"}, 1'b1);

      // Counters cleared by START; a waiting job has issued nothing
      for (int which = 0; which < 4; which++) begin
        env.apb.read_value(counter_addr(which), value);
        check(waits ? value == 0 : value <= 32'(which == 0 ? decoded : QUEUE_DEPTH), $sformatf(
              "%s: counter %0d is %0d", what, which, value), 1'b1);
      end
      env.apb.read_value(REG_CNT_CYCLES, first_cycles);
      first_at = env.vif.cycle - 1;
      env.wait_cycles(env.rng.range(0, 7));
      env.apb.read_value(REG_CNT_CYCLES, second_cycles);
      second_at = env.vif.cycle - 1;
      check(
          longint'(second_cycles) - longint'(first_cycles) == longint'(second_at - first_at)
            && longint'(first_cycles) - longint'(first_at - start_at) inside {0, 1},
          $sformatf(
          "%s: CNT_CYCLES %0d in cycle %0d and %0d in cycle %0d, START edge %0d",
          what,
          first_cycles,
          first_at,
          second_cycles,
          second_at,
          start_at
          ), 1'b1);
      check(checks_failed == errors, $sformatf(
            "%s: locked writes refused from the first transfer, counters cleared and counting", what
            ));
    endtask

    // ------------------------------------------------------------------------
    // stream_status
    // ------------------------------------------------------------------------

    // STATUS read back to back, on both phases, across streams of 1 to 3
    // beats, around a whole CCE and around the last stored beat, each
    // flowing without gaps from a known edge
    task automatic test_stream_status();
      int lengths[$] = '{1, 2, 3, 13, 14, 27, 432, 433};
      env.apb.idle_percent   = 0;
      env.source.gap_percent = 0;
      foreach (lengths[n]) begin
        for (int phase = 0; phase < 2; phase++) stream_status(lengths[n], phase);
      end
      expect_hit("STATUS read in the cycle after a one-beat stream");
      expect_hit("STATUS read in the cycle after a first beat");
      expect_hit("STATUS read in the last cycle before LOADED");
      expect_hit("STATUS read in the first cycle of LOADED");
    endtask

    task automatic stream_status(int beats, int phase);
      string                  what = $sformatf("stream of %0d beats, phase %0d", beats, phase);
      tb_job                  job = new(what);
      logic            [31:0] rdata;
      bit                     err;
      bit                     done;
      bit                     aborted;
      int                     extra = 0;
      int                     bad = 0;
      int                     cce_count;
      string                  detail = "";
      longint unsigned        start_at;
      longint unsigned        first_at;
      longint unsigned        loaded_at;
      longint unsigned        read_at                                                          [$];
      word_list_t             read_value;

      for (int i = 0; i < LLRS_PER_BEAT * beats; i++) job.llr.push_back(env.rng.range(-32, 31));
      cce_count = job.cce_count();
      clear_loaded();
      env.apb.write(REG_IRQ_STATUS, 32'h7);

      // First beat released on a known edge, reads from two cycles before it
      env.source.pause_before = 0;
      env.source.resume_at    = '1;
      fork
        env.source.send(job.llr, aborted);
      join_none
      while (!env.source.paused) @(posedge env.vif.clk);
      start_at = env.vif.cycle + 6;
      env.source.resume_at = start_at;
      fork
        count_stalls();
      join_none
      wait_for_access(start_at - 1 + longint'(phase));
      while (extra < 4) begin
        env.apb.transfer(1'b0, REG_STATUS, '0, 4'b0000, rdata, err, done);
        check(done && !err, {what, ": STATUS read without pslverr"}, 1'b1);
        read_at.push_back(env.vif.cycle - 1);
        read_value.push_back(rdata);
        if (!env.source.active) extra++;
      end
      watching = 1'b0;
      env.source.pause_before = -1;
      first_at = env.source.first_edge;
      loaded_at = env.source.last_edge;
      check(!aborted && env.source.taken == beats && stalls == 0 && first_at == start_at + 1,
            $sformatf(
            "%s: %0d beats taken from edge %0d without a stall (%0d stalls)",
            what,
            env.source.taken,
            first_at,
            stalls
            ), 1'b1);

      // The first beat is seen from edge first_at and TLAST from loaded_at.
      // RECEIVING may follow the first beat one cycle late. LOADED may not,
      // because a DISCARD in the TLAST cycle has no effect and one in the
      // next cycle drops the CORESET.
      foreach (read_at[n]) begin
        longint unsigned at = read_at[n];
        logic [31:0] value = read_value[n];
        bit loaded = at >= loaded_at;
        bit ok = value[STATUS_LOADED] == loaded && !value[STATUS_BUSY] && queue_count_of(
            value
        ) == 0 && cce_count_of(
            value
        ) == (loaded ? cce_count : 0);
        if (at < first_at || loaded) ok = ok && !value[STATUS_RECEIVING];
        else if (at > first_at) ok = ok && value[STATUS_RECEIVING];
        if (beats == 1 && at == loaded_at) hit("STATUS read in the cycle after a one-beat stream");
        if (beats > 1 && at == first_at) hit("STATUS read in the cycle after a first beat");
        if (beats > 1 && at + 1 == loaded_at) hit("STATUS read in the last cycle before LOADED");
        if (at == loaded_at) hit("STATUS read in the first cycle of LOADED");
        if (!ok && bad == 0)
          detail = $sformatf(
              ", first: %08h in cycle %0d, first beat seen from %0d, TLAST from %0d",
              value,
              at,
              first_at,
              loaded_at
          );
        if (!ok) bad++;
      end
      check(bad == 0, $sformatf(
            "%s: %0d STATUS reads show RECEIVING, LOADED and CCE_COUNT %0d in step with the beats%s",
            what,
            read_at.size(),
            cce_count,
            detail
            ));
      check(!env.vif.s_axis_tready, {what, ": s_axis_tready low once the stream is loaded"});
    endtask

    // ------------------------------------------------------------------------
    // shared_key
    // ------------------------------------------------------------------------

    // Full queues of one hypothesis key over lists with and without the DCI's
    // RNTI and a list with no enabled entry, with budgets 0 and 1 and a
    // second key, between PBCH jobs at other list sizes.
    task automatic test_shared_key();
      tb_job base = library_job("blind_lN");
      tb_job pbch = library_job("pbch_l8");
      tb_job job;
      int    key = -1;
      int    other = -1;
      int    lists                          [4] = '{3, 0, 1, 2};
      int    words                          [$];
      int    map                            [$];

      if (base == null || pbch == null) return;
      env.source.gap_percent = 10;
      env.sink.ready_percent = 100;

      // The clean DCI with the largest payload, and one of another key
      foreach (base.desc[i]) begin
        if (hfs_model_truth_kind(base.handle, i) != 1) continue;
        if (key < 0 || (base.desc[i] >> 16 & 'hFF) > (base.desc[key] >> 16 & 'hFF)) key = i;
      end
      if (key >= 0) begin
        foreach (base.desc[i]) begin
          bit same_key = ((base.desc[i] ^ base.desc[key]) & int'(DESC_KEY_MASK)) == 0;
          if (other < 0 && !same_key && hfs_model_truth_kind(base.handle, i) == 1) other = i;
        end
      end
      check(key >= 0 && other >= 0, "blind_lN holds two clean DCIs of different keys");
      if (key < 0 || other < 0) return;
      for (int k = 0; k < RNTI_PER_LIST; k++) base.rnti[RNTI_PER_LIST*3+k] &= 'hFFFF;

      // PBCH at L = 1 ahead of the full queues
      pbch_job("PBCH at L = 1 before the full queue", pbch, 1, QUEUE_DEPTH);

      // 48 members of one key, list 3 invalid, under backpressure
      words.delete();
      for (int i = 0; i < QUEUE_DEPTH; i++) words.push_back(with_list(base.desc[key], lists[i%4]));
      map = truth_map(base, words, key);
      job = compose("48 descriptors of one key", base, words, env.l_max, QUEUE_DEPTH);
      env.sink.ready_percent = 40;
      env.sink.holdoff_percent = 1;
      env.sink.holdoff_min = 20;
      env.sink.holdoff_max = 200;
      run_scanned(job, ORDER_DURING);
      check_truth_map(job, base, map);
      if (scan_counts[0] == 1 && scan_counts[1] == 35 && scan_counts[3] == 12)
        hit("36 records of one decode and 12 INVALID records in one job");
      job.release_model();
      env.sink.ready_percent   = 100;
      env.sink.holdoff_percent = 0;

      // PBCH at L_MAX right behind it, with a budget of 0
      pbch_job("PBCH at L_MAX after the full queue", pbch, env.l_max, 0);

      // The same queue with budget 0
      job = compose("48 descriptors of one key, budget 0", base, words, 1, 0);
      run_scanned(job, ORDER_BEFORE);
      job.release_model();

      // Two members at 20 and 47 among invalid descriptors
      for (int i = 0; i < QUEUE_DEPTH; i++) words[i] = with_list(base.desc[key], 3);
      words[20] = with_list(base.desc[key], 0);
      words[47] = with_list(base.desc[key], 2);
      map = truth_map(base, words, key);
      job = compose("members at 20 and 47", base, words, small_list(2), QUEUE_DEPTH);
      run_scanned(job, ORDER_AFTER);
      check_truth_map(job, base, map);
      if (scan_counts[0] == 1 && scan_counts[1] == 1 && scan_counts[3] == 46)
        hit("records of index 47 placed ahead of INVALID records 21 to 46");
      job.release_model();

      // Budget 1 with a second key, whose members are all SKIPPED
      for (int i = 0; i < QUEUE_DEPTH; i++)
        words[i] = with_list(i % 3 == 2 ? base.desc[other] : base.desc[key], lists[i%4]);
      map = truth_map(base, words, key);
      job = compose("two keys, budget 1", base, words, small_list(3), 1);
      run_scanned(job, order_e'(env.rng.range(0, 2)));
      check_truth_map(job, base, map);
      if (scan_counts[2] != 0 && scan_counts[0] == 1)
        hit("second key SKIPPED at every member behind a budget of 1");
      job.release_model();

      // PDCCH at L = 1 after the list sizes above, then PBCH again
      job = compose("one descriptor at L = 1", base, '{base.desc[key]}, 1, QUEUE_DEPTH);
      run_scanned(job, ORDER_DURING);
      job.release_model();
      pbch_job("PBCH at L = 2 last", pbch, small_list(2), 5);

      expect_hit("36 records of one decode and 12 INVALID records in one job");
      expect_hit("records of index 47 placed ahead of INVALID records 21 to 46");
      expect_hit("second key SKIPPED at every member behind a budget of 1");
      base.release_model();
      pbch.release_model();
    endtask

    function int with_list(int word, int list);
      return (word & int'(DESC_KEY_MASK)) | (list << 24);
    endfunction

    // Truth line of the key for each descriptor of that key whose list
    // holds the DCI's RNTI, else -1
    function int_list_t truth_map(tb_job base, int words[$], int key);
      int_list_t map;
      int        rnti = hfs_model_truth_rnti(base.handle, key);
      foreach (words[i]) begin
        int list = (words[i] >> 24) & 3;
        int source = -1;
        for (int k = 0; k < RNTI_PER_LIST; k++) begin
          int entry = base.rnti[RNTI_PER_LIST*list+k];
          if ((entry >> RNTI_ENABLE_BIT & 1) != 0 && (entry & 'hFFFF) == rnti) source = key;
        end
        if (((words[i] ^ base.desc[key]) & int'(DESC_KEY_MASK)) != 0) source = -1;
        map.push_back(source);
      end
      return map;
    endfunction

    task automatic pbch_job(string name, tb_job pbch, int list_size, int budget);
      tb_job          job = new(name);
      record_expect_t wanted          [$];
      job.mode      = 1;
      job.list_size = list_size;
      job.budget    = budget;
      job.llr       = pbch.llr;
      env.run_job(job, order_e'(env.rng.range(0, 2)));
      wanted.push_back(rec(0, ANY_DECODED, 0, 0));
      expect_records(job.name, wanted);
      expect_counters(job.name, 1, 0, 0, 0);
      job.release_model();
    endtask
  endclass

endpackage
