// ----------------------------------------------------------------------------
// hfs_demod_tb_corner_pkg.sv : review cases, cycle targets and corner tests
// ----------------------------------------------------------------------------

package hfs_demod_tb_corner_pkg;

  import hfs_demod_pkg::*;
  import hfs_demod_dpi_pkg::*;
  import hfs_demod_tb_pkg::*;
  import hfs_demod_tb_outcome_pkg::*;

  class tb_corner extends tb_outcome;

    function new(tb_env environment);
      super.new(environment);
    endfunction

    virtual task automatic run(string name);
      case (name)
        "handler":         test_handler();
        "shift":           test_shift();
        "timing":          test_timing();
        "corner_maps":     test_corner_maps();
        "corner_regions":  test_corner_regions();
        "corner_mappings": test_corner_mappings();
        "corner_sizes":    test_corner_sizes();
        "corner_scale":    test_corner_scale();
        "soak":            test_soak();
        default:           super.run(name);
      endcase
    endtask

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------

    // One image of every level with a whole candidate
    task automatic every_level(tb_load load);
      bit dropped;
      for (int level = 1; level <= 16; level *= 2) begin
        if (load.cfg.n_cce() / level != 0)
          env.queue_image(load, level, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      end
      env.wait_images(load.name);
    endtask

    task automatic load_every_level(string name, demod_cfg cfg);
      tb_load load;
      if (!cfg.legal()) return;
      load = env.random_load(name, cfg);
      info({name, ": ", cfg.text(), ", ", load.stimulus});
      env.random_flow();
      env.run_load(load);
      every_level(load);
    endtask

    // Random fields around a fixed size and mapping
    function demod_cfg shaped_cfg(logic [MAX_GROUPS-1:0] groups, int duration, int interleaved,
                                  int bundle_size, int interleaver_size);
      demod_cfg cfg = new();
      cfg.random_legal(env.rng);
      cfg.groups = groups;
      cfg.duration = duration;
      cfg.first_symbol = env.rng.range(0, (cfg.extended_cp != 0 ? 12 : 14) - duration);
      cfg.interleaved = interleaved;
      cfg.bundle_size = bundle_size;
      cfg.interleaver_size = interleaver_size;
      if (interleaved != 0 && cfg.shift > MAX_SHIFT) cfg.shift = env.rng.range(0, MAX_SHIFT);
      if (cfg.llr_scale == 0) cfg.llr_scale = 16;
      check(cfg.legal(), {"shaped configuration is legal: ", cfg.text()}, 1'b1);
      return cfg;
    endfunction

    function logic [MAX_GROUPS-1:0] contiguous(int count, int first = 0);
      logic [MAX_GROUPS-1:0] groups = '0;
      for (int g = first; g < first + count; g++) groups[g] = 1'b1;
      return groups;
    endfunction

    // ------------------------------------------------------------------------
    // handler
    // ------------------------------------------------------------------------

    // An interrupt handler clears every status bit at LOAD_DONE and then
    // queues levels 1, 2, 4 and 8. Commands queued during the load run
    // first, and READY survives the clear.
    task automatic test_handler();
      for (int round = 0; round < 3; round++) begin
        tb_load        load = env.random_load($sformatf("handler load %0d", round), sized_cfg(8));
        logic   [31:0] value;
        bit            dropped;

        env.random_flow();
        env.sink.holdoff_percent = 0;
        env.set_irq_enable(7'(BIT_LOAD_DONE));
        env.begin_load(load, env.rng.chance(50));
        for (int i = 0; i < 2; i++)
        env.queue_image(load, 1 << env.rng.range(0, 3), env.rng.range(0, 65535), env.rng.range(
                        0, 65535), dropped);
        env.waiting_for = {load.name, ": LOAD_DONE interrupt"};
        while (!env.vif.irq) @(posedge env.vif.clk);

        // Handler
        env.irq_status(value);
        check(value[IRQ_LOAD_DONE], $sformatf(
              "%s: irq with LOAD_DONE (IRQ_STATUS %02h)", load.name, value));
        env.clear_irq(IRQ_ALL);
        env.wait_cycles(2);
        check(!env.vif.irq, {load.name, ": irq low after the handler's clear"});
        expect_status(32'h0000_0003, 32'h0000_0002, {load.name, ": READY kept after the clear"});
        for (int level = 1; level <= 8; level *= 2)
        env.queue_image(load, level, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);

        env.wait_source(load.name);
        env.close_input(env.source.last_edge);
        env.check_measurements(load);
        env.wait_images(load.name);
        check(env.board.finished.size() == 6 * (round + 1), $sformatf(
              "%s: six packets, the two queued during the load first", load.name));
        env.set_irq_enable(7'h00);
      end
    endtask

    // ------------------------------------------------------------------------
    // shift
    // ------------------------------------------------------------------------

    // n_shift of 0, N_B - 1, N_B, 274 and 1007 over interleaved CORESETs
    task automatic test_shift();
      demod_cfg shapes[$];
      shapes.push_back(shaped_cfg(contiguous(8), 1, 1, 6, 2));
      shapes.push_back(shaped_cfg(contiguous(6, 3), 2, 1, 2, 3));
      shapes.push_back(shaped_cfg(contiguous(10, 30), 3, 1, 3, 6));
      shapes.push_back(shaped_cfg(contiguous(1, 44), 1, 1, 2, 3));
      shapes.push_back(shaped_cfg(45'h1_0842_1084, 2, 1, 6, 2));
      foreach (shapes[i]) begin
        int bundles = shapes[i].n_bundles();
        int shifts[5] = '{0, bundles - 1, bundles, 274, MAX_SHIFT};
        foreach (shifts[j]) begin
          demod_cfg cfg = shapes[i].copy();
          cfg.shift = shifts[j];
          cfg.antennas = env.rng.range(1, 2);
          load_every_level($sformatf("N_B %0d shift %0d", bundles, shifts[j]), cfg);
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // timing
    // ------------------------------------------------------------------------

    // Cycle targets with the input always valid and the output always ready
    task automatic test_timing();
      demod_cfg cfg;
      tb_load   load;

      env.full_flow();
      env.apb.idle_percent = 0;
      env.set_irq_enable(7'(BIT_LOAD_DONE));

      // One symbol, one antenna, 32 CCEs, and an image after READY
      cfg = shaped_cfg(contiguous(32, 5), 1, 0, 6, 2);
      cfg.antennas = 1;
      timed_load("d1_a1", cfg, 1'b0, load);
      timed_image("image_32cce_command", load, 1);

      // Three symbols, four antennas, the largest N_CCE that fits
      cfg = shaped_cfg(contiguous(10, 20), 3, 1, 3, 2);
      cfg.antennas = 4;
      timed_load("d3_a4", cfg, 1'b0, load);
      timed_image("image_30cce_command", load, 2);

      // 32 CCEs over two symbols with the command queued before READY
      cfg = shaped_cfg(45'h0_FFF0_000F, 2, 1, 6, 2);
      cfg.antennas = 2;
      timed_load("d2_a2", cfg, 1'b1, load);
      timed_image("image_32cce_interleaved", load, 4);
      env.set_irq_enable(7'h00);
    endtask

    // Load with TVALID high from before START; with queued set, a level-16
    // command waits for READY and its image is timed from READY.
    task automatic timed_load(string name, demod_cfg cfg, bit queued, output tb_load load);
      longint unsigned ready_edge;
      longint unsigned load_cycles;
      longint unsigned ready_cycles;
      int              rises = env.irq_rises.size();
      bit              dropped;

      load = env.random_load(name, cfg);
      info({name, ": ", cfg.text()});
      env.begin_load(load, 1'b1);
      if (queued)
        env.queue_image(load, 16, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.waiting_for = {name, ": LOAD_DONE interrupt"};
      while (env.irq_rises.size() == rises) @(posedge env.vif.clk);
      ready_edge = env.irq_rises[rises] - IRQ_DELAY;
      env.wait_source(name);
      load_cycles  = env.source.last_edge - env.start_edge;
      ready_cycles = ready_edge - env.source.last_edge;
      figure({"load_", name}, load_cycles, longint'(cfg.beats()) + LOAD_SLACK);
      figure({"ready_", name}, ready_cycles, READY_LIMIT);
      check(load_cycles <= longint'(cfg.beats()) + LOAD_SLACK, $sformatf(
            "%s: last beat %0d cycles after START, B %0d + %0d",
            name,
            load_cycles,
            cfg.beats(),
            LOAD_SLACK
            ));
      check(ready_cycles <= READY_LIMIT, $sformatf(
            "%s: READY %0d cycles after the last beat, at most %0d", name, ready_cycles, READY_LIMIT
            ));
      env.end_load(load);
      if (queued) begin
        longint unsigned image_cycles;
        env.wait_images(name);
        image_cycles = env.board.finished[env.board.finished.size()-1].done_edge - ready_edge;
        figure({"image_ready_", name}, image_cycles, IMAGE_LIMIT);
        check(image_cycles <= IMAGE_LIMIT, $sformatf(
              "%s: last beat of the queued %0d-CCE image %0d cycles after READY, at most %0d",
              name,
              cfg.n_cce(),
              image_cycles,
              IMAGE_LIMIT
              ));
      end
    endtask

    task automatic timed_image(string name, tb_load load, int level);
      longint unsigned image_cycles;
      bit              dropped;
      env.queue_image(load, level, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.wait_images(name);
      image_cycles = env.board.finished[env.board.finished.size()-1].done_edge - env.command_edge;
      figure(name, image_cycles, IMAGE_LIMIT);
      check(image_cycles <= IMAGE_LIMIT, $sformatf(
            "%s: last beat of the %0d-CCE image %0d cycles after its command, at most %0d",
            name,
            load.cfg.n_cce(),
            image_cycles,
            IMAGE_LIMIT
            ));
    endtask

    // ------------------------------------------------------------------------
    // corner_maps
    // ------------------------------------------------------------------------

    task automatic test_corner_maps();
      logic [MAX_GROUPS-1:0] maps[$];
      int durations[$];

      maps.push_back(45'h0AAA_AAAA_AAAA);
      durations.push_back(1);
      maps.push_back(45'h1000_0000_0001);
      durations.push_back(3);
      maps.push_back(45'h0003_C000_0627);
      durations.push_back(2);
      maps.push_back(45'h1000_0000_0000);
      durations.push_back(2);
      maps.push_back(45'h0001_8000_0000);
      durations.push_back(1);
      maps.push_back(45'h0924_9249_2492);
      durations.push_back(1);
      foreach (maps[i]) begin
        for (int all = 0; all < 2; all++) begin
          demod_cfg cfg = shaped_cfg(maps[i], durations[i], 0, 6, 2);
          cfg.precoder_all = all;
          cfg.window = env.rng.pick('{3, 5});
          cfg.random_mapping(env.rng);
          if (i == 3) cfg.crb_offset = 511;
          load_every_level($sformatf("map %012h all %0d", maps[i], all), cfg);
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // corner_regions
    // ------------------------------------------------------------------------

    // Regions of one and two RBs, and runs of one group, under W = 5
    task automatic test_corner_regions();
      demod_cfg cfg;
      for (int round = 0; round < 2; round++) begin
        cfg = shaped_cfg(
            contiguous(
                env.rng.range(1, 16), env.rng.range(0, 20)
            ),
            2,
            1,
            2,
            env.rng.pick(
                '{2, 3, 6})
        );
        cfg.precoder_all = 0;
        cfg.window = 5;
        load_every_level("one-RB regions, D 2, L_b 2", cfg);

        cfg = shaped_cfg(
            contiguous(
                env.rng.range(1, 10), env.rng.range(0, 30)
            ),
            3,
            1,
            3,
            env.rng.pick(
                '{2, 3, 6})
        );
        cfg.precoder_all = 0;
        cfg.window = 5;
        load_every_level("one-RB regions, D 3, L_b 3", cfg);

        cfg = shaped_cfg(contiguous(env.rng.range(1, 10), env.rng.range(0, 30)), 3, 0, 6, 2);
        cfg.precoder_all = 0;
        cfg.window = 5;
        load_every_level("two-RB regions, D 3 non-interleaved", cfg);

        cfg = shaped_cfg(contiguous(env.rng.range(1, 32), 0), 1, 1, 2, 3);
        cfg.precoder_all = 0;
        cfg.window = 5;
        load_every_level("two-RB regions, D 1, L_b 2", cfg);

        cfg = shaped_cfg(45'h0924_9249_2492 >> round, 1, 0, 6, 2);
        cfg.precoder_all = 1;
        cfg.window = 5;
        load_every_level("single-group runs", cfg);
      end
    endtask

    // ------------------------------------------------------------------------
    // corner_mappings
    // ------------------------------------------------------------------------

    // Every legal (duration, L_b, R), and non-interleaved at each duration
    task automatic test_corner_mappings();
      for (int duration = 1; duration <= 3; duration++) begin
        int sizes  [2] = duration == 3 ? '{3, 6} : '{2, 6};
        int factors[3] = '{2, 3, 6};
        load_every_level($sformatf("D %0d non-interleaved", duration), shaped_cfg(
                         contiguous(
                             env.rng.range(1, MAX_CCE / duration), env.rng.range(0, 10)
                         ),
                         duration,
                         0,
                         6,
                         2
                         ));
        foreach (sizes[s]) begin
          foreach (factors[r]) begin
            int counts[$];
            int count;
            logic [MAX_GROUPS-1:0] groups;
            for (int g = 1; g <= MAX_CCE / duration; g++)
            if ((6 * g * duration) % (sizes[s] * factors[r]) == 0) counts.push_back(g);
            check(counts.size() != 0, $sformatf(
                  "D %0d L_b %0d R %0d has a legal size", duration, sizes[s], factors[r]));
            if (counts.size() == 0) continue;
            count  = env.rng.pick(counts);
            groups = '0;
            begin
              demod_cfg spread = new();
              spread.random_map(env.rng, count);
              groups = spread.groups;
            end
            load_every_level($sformatf(
                             "D %0d L_b %0d R %0d G %0d", duration, sizes[s], factors[r], count),
                             shaped_cfg(groups, duration, 1, sizes[s], factors[r]));
          end
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // corner_sizes
    // ------------------------------------------------------------------------

    task automatic test_corner_sizes();
      demod_cfg cfg;
      tb_load   load;
      bit       dropped;

      // N_CCE of 1: level 1 only
      cfg  = shaped_cfg(contiguous(1, env.rng.range(0, 44)), 1, 0, 6, 2);
      load = env.random_load("N_CCE 1", cfg);
      env.run_load(load);
      for (int level = 1; level <= 16; level *= 2)
        env.queue_image(load, level, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.wait_images(load.name);
      env.expect_irq(BIT_IMAGE_ERROR, 0, "N_CCE 1: levels 2 to 16 dropped");
      env.clear_irq();

      // N_CCE of 32
      load_every_level("N_CCE 32, D 1", shaped_cfg(contiguous(32, 13), 1, 0, 6, 2));
      load_every_level("N_CCE 32, D 2 interleaved", shaped_cfg(contiguous(16, 2), 2, 1, 2, 6));

      // Levels with one whole candidate and zero slots after it
      load_every_level("N_CCE 16, one level-16 candidate", shaped_cfg(contiguous(8, 7), 2, 0, 6, 2
                       ));
      load_every_level("N_CCE 3, one level-2 candidate", shaped_cfg(contiguous(1, 9), 3, 1, 6, 3));
      load_every_level("N_CCE 31, one level-16 candidate", shaped_cfg(contiguous(31, 14), 1, 0, 6, 2
                       ));
      load_every_level("N_CCE 5, padding in the last beat", shaped_cfg(45'h1_1111, 1, 0, 6, 2));
      load_every_level("N_CCE 9, one level-8 candidate", shaped_cfg(contiguous(3, 40), 3, 1, 3, 6));
    endtask

    // ------------------------------------------------------------------------
    // corner_scale
    // ------------------------------------------------------------------------

    // Full-scale input, zero noise and heavy output backpressure
    task automatic test_corner_scale();
      demod_cfg cfg;
      tb_load   load;

      // Model stimulus at and past full scale
      for (int round = 0; round < 3; round++) begin
        cfg  = sized_cfg(1);
        load = new($sformatf("full scale %0d", round), cfg);
        void'(env.model_configure(cfg, load.name));
        env.model_stimulus(load, round == 2 ? 0 : 2500, round, round == 0 ? 23000 : 32767);
        env.model_finish(load);
        env.random_flow();
        env.run_load(load);
        every_level(load);
      end

      // Bench beats at the extremes of 16 bits
      for (int round = 0; round < 2; round++) begin
        logic [63:0] beats[$];
        cfg = sized_cfg(1);
        for (int i = 0; i < cfg.beats(); i++) begin
          logic [63:0] beat;
          for (int part = 0; part < 4; part++)
          beat[16*part+:16] =
              16'(env.rng.pick('{-32768, 32767, -32767, int'(env.rng.next() >> 16)}));
          beats.push_back(beat);
        end
        load = env.beats_load($sformatf("extreme values %0d", round), cfg, beats);
        env.run_load(load);
        every_level(load);
      end

      // Zero noise on each channel
      for (int channel = 0; channel < 3; channel++) begin
        cfg  = sized_cfg(1);
        load = new($sformatf("zero noise, channel %0d", channel), cfg);
        void'(env.model_configure(cfg, load.name));
        env.model_stimulus(load, 10000, channel, env.rng.range(2000, 16000));
        env.model_finish(load);
        env.run_load(load);
        every_level(load);
      end

      // Output held back for long stretches
      load = env.random_load("output backpressure", sized_cfg(16));
      env.source.gap_percent = 0;
      env.run_load(load);
      env.sink.ready_percent = 10;
      env.sink.holdoff_percent = 5;
      env.sink.holdoff_min = 100;
      env.sink.holdoff_max = 1000;
      every_level(load);
      env.full_flow();
    endtask

    // ------------------------------------------------------------------------
    // soak
    // ------------------------------------------------------------------------

    // Good loads and images mixed at random with length errors, ABORTs and
    // resets, each step followed by an audit of the idle block
    task automatic test_soak();
      int steps = 120;
      bit ready = 1'b0;
      tb_load current;
      void'($value$plusargs("steps=%d", steps));
      for (int step = 0; step < steps; step++) begin
        int kind = step < 7 ? step : env.rng.range(0, 6);
        string name = $sformatf("step %0d", step);
        string kinds[7] = '{
            "good load",
            "early TLAST",
            "missing TLAST",
            "ABORT before the first beat",
            "ABORT in mid-load",
            "ABORT during images",
            "reset"
        };
        logic [31:0] value;

        env.random_flow();
        env.sink.holdoff_percent = 0;
        info($sformatf(
             "%s: %s, gaps %0d%%, ready %0d%%",
             name,
             kinds[kind],
             env.source.gap_percent,
             env.sink.ready_percent
             ));
        case (kind)
          0: begin
            good_load({name, ": good load"}, current);
            ready = 1'b1;
          end
          1: begin
            soak_bad_length({name, ": early TLAST"}, 1'b1);
            ready = 1'b0;
          end
          2: begin
            soak_bad_length({name, ": missing TLAST"}, 1'b0);
            ready = 1'b0;
          end
          3: begin
            soak_abort({name, ": ABORT before the first beat"}, 1'b0);
            ready = 1'b0;
          end
          4: begin
            soak_abort({name, ": ABORT in mid-load"}, 1'b1);
            ready = 1'b0;
          end
          5: begin
            if (!ready) good_load({name, ": load before the images"}, current);
            soak_abort_images({name, ": ABORT during images"}, current);
            ready = 1'b0;
          end
          default: begin
            soak_reset({name, ": reset"});
            ready = 1'b0;
          end
        endcase

        // Audit
        env.wait_cycles(30);
        env.status(value);
        check(value[3:0] == {2'b00, ready, 1'b0} && queue_count_of(value) == 0, $sformatf(
              "%s: idle with READY %0d and an empty queue (STATUS %08h)", name, ready, value));
        check(env.board.idle() && env.source.active == 0, {name, ": no packet or beat pending"},
              1'b1);
        env.clear_irq();
      end
    endtask

    // A load ended by a wrong TLAST with commands waiting
    task automatic soak_bad_length(string name, bit early);
      tb_load        load = env.random_load(name);
      logic   [63:0] beats                        [$] = load.beats;
      bit            lasts                        [$];
      if (early) beats = load.beats[0:env.rng.range(0, load.beats.size()-2)];
      else repeat (env.rng.range(1, 20)) beats.push_back({env.rng.next(), env.rng.next()});
      stream_source::last_only(beats.size(), lasts);
      env.write_config(load.cfg);
      env.start(1'b0, {name, ": START"});
      env.command(1, 1, 1, 1'b0, {name, ": command"});
      env.source.launch(beats, lasts);
      env.wait_source(name);
      env.close_input(env.source.last_edge);
      env.wait_cycles(4);
      check(env.source.taken == beats.size(), {name, ": every beat taken"}, 1'b1);
      env.expect_irq(BIT_LENGTH_ERROR | BIT_IMAGE_ERROR, BIT_LOAD_DONE, name);
    endtask

    // ABORT before the first beat, or in mid-load after a random beat
    task automatic soak_abort(string name, bit in_load);
      tb_load load = env.random_load(name);
      bit     lasts                        [$];
      stream_source::last_only(load.beats.size(), lasts);
      env.write_config(load.cfg);
      env.start(1'b0, {name, ": START"});
      env.command(1, 2, 2, 1'b0, {name, ": command"});
      if (in_load) begin
        env.source.pause_at = env.rng.range(1, load.beats.size() - 1);
        env.source.pause_cycles = env.rng.range(5, 40);
        env.source.launch(load.beats, lasts);
        wait_taken(env.source.pause_at, name);
        env.abort(name);
        env.wait_source(name);
        env.close_input(env.source.last_edge);
        check(env.source.taken == load.beats.size(), {name, ": drained up to TLAST"}, 1'b1);
      end else begin
        env.wait_cycles(env.rng.range(0, 20));
        env.abort(name);
        env.close_input(env.apb.last_edge);
      end
      env.expect_irq(0, IRQ_ALL, {name, ": no status bit"});
    endtask

    // Images with the output held, then ABORT with one in flight
    task automatic soak_abort_images(string name, tb_load load);
      bit dropped;
      env.sink.hold = 1'b1;
      for (int i = 0; i < env.rng.range(2, 5); i++)
        env.queue_image(load, 1, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.waiting_for = {name, ": image on the output"};
      while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
      env.abort(name);
      while (env.board.expected.size() > 1) void'(env.board.expected.pop_back());
      env.sink.hold = 1'b0;
      env.wait_images(name);
      env.expect_irq(0, BIT_IMAGE_ERROR, {name, ": no IMAGE_ERROR"});
    endtask

    // Reset somewhere in a load or its images, then the reset state
    task automatic soak_reset(string name);
      tb_load load = env.random_load(name);
      bit     lasts                        [$];
      bit     dropped;
      stream_source::last_only(load.beats.size(), lasts);
      env.write_config(load.cfg);
      env.start(1'b0, {name, ": START"});
      env.source.launch(load.beats, lasts);
      env.queue_image(load, 1, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.wait_cycles(env.rng.range(1, 6 * load.beats.size()));
      begin
        int cycles = env.rng.range(1, 6);
        logic [31:0] value;
        env.status(value);
        info($sformatf(
             "%s: reset of %0d cycles with STATUS %08h, %0d of %0d beats taken",
             name,
             cycles,
             value,
             env.source.taken,
             load.beats.size()
             ));
        env.reset(cycles);
      end
      env.wait_source(name);
      env.sink.hold = 1'b0;
      env.wait_cycles(5);
      env.apb.read(ADDR_STATUS, 0, '1, 1'b0, {name, ": STATUS after the reset"});
      env.apb.read(ADDR_IRQ_STATUS, 0, '1, 1'b0, {name, ": IRQ_STATUS after the reset"});
      env.apb.read(ADDR_CORESET, CORESET_RESET, '1, 1'b0, {name, ": CORESET after the reset"});
    endtask
  endclass

endpackage
