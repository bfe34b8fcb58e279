// ----------------------------------------------------------------------------
// hfs_demod_tb_outcome_pkg.sv : refusals, errors, ABORT and reset tests
// ----------------------------------------------------------------------------

package hfs_demod_tb_outcome_pkg;

  import hfs_demod_pkg::*;
  import hfs_demod_dpi_pkg::*;
  import hfs_demod_tb_pkg::*;

  localparam logic [31:0] BIT_LOAD_DONE = 32'(1 << IRQ_LOAD_DONE);
  localparam logic [31:0] BIT_IMAGE_DONE = 32'(1 << IRQ_IMAGE_DONE);
  localparam logic [31:0] BIT_CONFIG_ERROR = 32'(1 << IRQ_CONFIG_ERROR);
  localparam logic [31:0] BIT_LENGTH_ERROR = 32'(1 << IRQ_LENGTH_ERROR);
  localparam logic [31:0] BIT_IMAGE_ERROR = 32'(1 << IRQ_IMAGE_ERROR);
  localparam logic [31:0] BIT_NOISE_ZERO = 32'(1 << IRQ_NOISE_ZERO);
  localparam logic [31:0] BIT_NOISE_FALLBACK = 32'(1 << IRQ_NOISE_FALLBACK);

  class tb_outcome extends tb_tests;

    function new(tb_env environment);
      super.new(environment);
    endfunction

    virtual task automatic run(string name);
      case (name)
        "config_error":  test_config_error();
        "start_refused": test_start_refused();
        "config_writes": test_config_writes();
        "image_drop":    test_image_drop();
        "image_refused": test_image_refused();
        "length_error":  test_length_error();
        "abort_load":    test_abort_load();
        "abort_image":   test_abort_image();
        "noise_flags":   test_noise_flags();
        "reset_load":    test_reset(1'b0);
        "reset_image":   test_reset(1'b1);
        "races":         test_races();
        default:         super.run(name);
      endcase
    endtask

    // ------------------------------------------------------------------------
    // Helpers
    // ------------------------------------------------------------------------

    // Random legal configuration with N_CCE of at least the minimum
    function demod_cfg sized_cfg(int min_cce, int max_cce = MAX_CCE);
      demod_cfg cfg = new();
      do cfg.random_legal(env.rng, max_cce); while (cfg.n_cce() < min_cce);
      return cfg;
    endfunction

    // A good load with one image of a random level, all checked
    task automatic good_load(string name, output tb_load load, input demod_cfg cfg = null);
      bit dropped;
      load = env.random_load(name, cfg);
      env.run_load(load);
      env.queue_image(load, 1 << env.rng.range(0, 2), env.rng.range(0, 65535), env.rng.range(
                      0, 65535), dropped);
      if (dropped) begin
        env.expect_irq(BIT_IMAGE_ERROR, 0, {name, ": IMAGE_ERROR for a level without a candidate"});
        env.clear_irq(BIT_IMAGE_ERROR);
      end
      env.wait_images(name);
    endtask

    task automatic expect_status(logic [31:0] mask, logic [31:0] expected, string what);
      logic [31:0] value;
      env.status(value);
      check((value & mask) == (expected & mask), $sformatf(
            "%s: STATUS %08h, expected %08h under mask %08h", what, value, expected, mask));
    endtask

    // Command that must be dropped or refused, with no packet
    task automatic refused_command(int level, bit expect_err, string what);
      int errors = env.board.unexpected;
      env.command(level, env.rng.range(0, 65535), env.rng.range(0, 65535), expect_err, what);
      env.expect_irq(BIT_IMAGE_ERROR, 0, {what, ": IMAGE_ERROR"});
      env.clear_irq(BIT_IMAGE_ERROR);
      env.wait_cycles(60);
      check(env.board.unexpected == errors, {what, ": no packet"}, 1'b1);
    endtask

    static function void add_illegal(demod_cfg cfg, string reason, ref demod_cfg bad[$],
                                     ref string why[$]);
      bad.push_back(cfg);
      why.push_back(reason);
    endfunction

    task automatic wait_taken(int count, string what);
      env.waiting_for = $sformatf("%s: %0d beats taken", what, count);
      while (env.source.taken < count && env.source.active) @(posedge env.vif.clk);
    endtask

    // ------------------------------------------------------------------------
    // config_error
    // ------------------------------------------------------------------------

    // Every illegal configuration is refused with PSLVERR and
    // CONFIG_ERROR, and changes nothing else: READY, CCE_COUNT and the
    // images of the load before it stay as they were.
    task automatic test_config_error();
      demod_cfg base = new();
      demod_cfg bad  [$];
      string    why  [$];
      tb_load   load;
      tb_packet kept;
      logic [31:0] status_before;

      base.groups = 45'hF0;
      base.duration = 2;
      base.interleaved = 1;
      base.bundle_size = 2;
      base.interleaver_size = 3;
      base.window = 3;
      base.antennas = 2;
      base.shift = 100;
      load = env.random_load("base load", base);
      env.run_load(load);
      kept = env.model_image(load.name, 2, 'h4A5B, 321);
      env.status(status_before);

      // Illegal variants of the base
      begin
        demod_cfg cfg;
        int       antennas   [4] = '{0, 5, 6, 7};
        int       windows    [5] = '{0, 2, 4, 6, 7};
        int       plain_sizes[4] = '{0, 2, 3, 7};
        int       sizes      [5] = '{0, 1, 4, 5, 7};

        cfg = base.copy();
        cfg.groups = '0;
        add_illegal(cfg, "no group", bad, why);
        cfg = base.copy();
        cfg.groups = 45'h7FF;
        cfg.duration = 3;
        cfg.bundle_size = 3;
        add_illegal(cfg, "G 11 D 3 is 33 CCEs", bad, why);
        cfg = base.copy();
        cfg.groups = {12'h0, 33'h1_FFFF_FFFF};
        cfg.duration = 1;
        add_illegal(cfg, "G 33 D 1", bad, why);
        cfg = base.copy();
        cfg.groups = '1;
        cfg.duration = 1;
        add_illegal(cfg, "G 45 D 1", bad, why);
        cfg = base.copy();
        cfg.duration = 0;
        add_illegal(cfg, "D 0", bad, why);
        cfg = base.copy();
        cfg.duration = 3;
        cfg.bundle_size = 3;
        cfg.first_symbol = 12;
        add_illegal(cfg, "first symbol 12 D 3", bad, why);
        cfg = base.copy();
        cfg.duration = 1;
        cfg.first_symbol = 14;
        cfg.interleaved = 0;
        cfg.bundle_size = 6;
        add_illegal(cfg, "first symbol 14 D 1", bad, why);
        cfg = base.copy();
        cfg.first_symbol = 15;
        add_illegal(cfg, "first symbol 15", bad, why);
        cfg = base.copy();
        cfg.extended_cp = 1;
        cfg.duration = 3;
        cfg.bundle_size = 3;
        cfg.first_symbol = 10;
        add_illegal(cfg, "extended CP first 10 D 3", bad, why);
        cfg = base.copy();
        cfg.extended_cp = 1;
        cfg.first_symbol = 11;
        add_illegal(cfg, "extended CP first 11 D 2", bad, why);
        foreach (antennas[i]) begin
          cfg = base.copy();
          cfg.antennas = antennas[i];
          add_illegal(cfg, $sformatf("antennas %0d", antennas[i]), bad, why);
        end
        foreach (windows[i]) begin
          cfg = base.copy();
          cfg.window = windows[i];
          add_illegal(cfg, $sformatf("window %0d", windows[i]), bad, why);
        end
        foreach (plain_sizes[i]) begin
          cfg = base.copy();
          cfg.interleaved = 0;
          cfg.bundle_size = plain_sizes[i];
          add_illegal(cfg, $sformatf("non-interleaved L_b %0d", plain_sizes[i]), bad, why);
        end
        cfg = base.copy();
        cfg.bundle_size = 3;
        add_illegal(cfg, "L_b 3 at D 2", bad, why);
        cfg = base.copy();
        cfg.duration = 1;
        cfg.groups = 45'hFF;
        cfg.bundle_size = 3;
        add_illegal(cfg, "L_b 3 at D 1", bad, why);
        cfg = base.copy();
        cfg.duration = 3;
        cfg.groups = 45'h3;
        cfg.bundle_size = 2;
        add_illegal(cfg, "L_b 2 at D 3", bad, why);
        foreach (sizes[i]) begin
          cfg = base.copy();
          cfg.bundle_size = sizes[i];
          add_illegal(cfg, $sformatf("interleaved L_b %0d", sizes[i]), bad, why);
        end
        foreach (sizes[i]) begin
          cfg = base.copy();
          cfg.interleaver_size = sizes[i];
          add_illegal(cfg, $sformatf("R %0d", sizes[i]), bad, why);
        end
        cfg = base.copy();
        cfg.groups = 45'h1;
        cfg.duration = 1;
        cfg.bundle_size = 6;
        cfg.interleaver_size = 2;
        add_illegal(cfg, "N_REG 6 with L_b 6 R 2", bad, why);
        cfg = base.copy();
        cfg.groups = 45'h1F;
        cfg.duration = 1;
        cfg.bundle_size = 2;
        cfg.interleaver_size = 6;
        add_illegal(cfg, "N_REG 30 with L_b 2 R 6", bad, why);
        cfg = base.copy();
        cfg.groups = 45'h1;
        cfg.duration = 3;
        cfg.bundle_size = 6;
        cfg.interleaver_size = 6;
        add_illegal(cfg, "N_REG 18 with L_b 6 R 6", bad, why);
        cfg = base.copy();
        cfg.shift = 1008;
        add_illegal(cfg, "shift 1008", bad, why);
        cfg = base.copy();
        cfg.shift = 1023;
        add_illegal(cfg, "shift 1023", bad, why);
      end

      env.set_irq_enable(7'(BIT_CONFIG_ERROR));
      foreach (bad[i]) begin
        string what = $sformatf("illegal %s", why[i]);
        int errors = checks_failed;
        check(!bad[i].legal(), {what, ": section 10.1 refuses it"}, 1'b1);
        void'(env.model_configure(bad[i], what));
        env.write_config(bad[i]);
        env.start(1'b1, what);
        env.expect_irq(BIT_CONFIG_ERROR, 0, what);
        if (i == 0) env.check_irq(what);
        expect_status('1, status_before, {what, ": STATUS unchanged"});
        env.clear_irq(BIT_CONFIG_ERROR);
        check(checks_failed == errors, $sformatf(
              "%s: START refused with CONFIG_ERROR, nothing else changed", what));
      end
      env.set_irq_enable(7'h00);

      // The base load is still READY and gives its image
      env.board.add(kept);
      env.command(2, 'h4A5B, 321, 1'b0, "image of the base load after the refusals");
      env.wait_images("base load after the refusals");

      // Legal values at the edges of the same rules
      begin
        demod_cfg edges[$];
        demod_cfg cfg;
        tb_load edge_load;

        cfg = base.copy();
        cfg.duration = 3;
        cfg.bundle_size = 3;
        cfg.first_symbol = 11;
        edges.push_back(cfg);
        cfg = base.copy();
        cfg.extended_cp = 1;
        cfg.duration = 3;
        cfg.bundle_size = 3;
        cfg.first_symbol = 9;
        edges.push_back(cfg);
        cfg = base.copy();
        cfg.shift = MAX_SHIFT;
        edges.push_back(cfg);
        cfg = base.copy();
        cfg.interleaved = 0;
        cfg.bundle_size = 6;
        cfg.interleaver_size = 7;
        cfg.shift = 1023;
        edges.push_back(cfg);
        cfg = base.copy();
        cfg.groups = 45'hFFFF_FFFF;
        cfg.duration = 1;
        cfg.interleaved = 0;
        cfg.bundle_size = 6;
        cfg.antennas = 1;
        edges.push_back(cfg);
        foreach (edges[i]) good_load($sformatf("legal edge %0d", i), edge_load, edges[i]);
      end
    endtask

    // ------------------------------------------------------------------------
    // start_refused
    // ------------------------------------------------------------------------

    // START while a load runs, an image runs or a command waits is refused
    // without CONFIG_ERROR, even when the registers hold an illegal
    // configuration, and the work in progress goes on unchanged.
    task automatic test_start_refused();
      tb_load   load = env.random_load("load", sized_cfg(2));
      demod_cfg illegal = load.cfg.copy();
      tb_load   next;
      bit       dropped;
      bit       lasts                                        [$];

      illegal.window = 2;
      env.write_config(load.cfg);
      env.start(1'b0, "START of the load");
      env.start(1'b1, "START before the first beat");
      env.write_config(illegal);
      env.start(1'b1, "START with an illegal configuration during the load");
      env.expect_irq(0, BIT_CONFIG_ERROR, "START refused for the state sets no CONFIG_ERROR");
      env.queue_image(load, 1, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);

      // Mid-stream
      stream_source::last_only(load.beats.size(), lasts);
      env.source.gap_percent = 20;
      env.source.pause_at = load.beats.size() / 2;
      env.source.pause_cycles = 40;
      env.source.launch(load.beats, lasts);
      wait_taken(load.beats.size() / 2, load.name);
      env.start(1'b1, "START in mid-load");
      expect_status(32'h0000_0F0F, 32'h0000_0101, "mid-load: LOADING, one command waiting");
      env.sink.hold = 1'b1;
      env.end_load(load);

      // First image held at the output, a second command waiting
      env.waiting_for = "the first image to be offered";
      while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
      env.queue_image(load, 2, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      expect_status(32'h0000_0F07, 32'h0000_0106,
                    "image held: READY, IMAGING, one command waiting");
      env.start(1'b1, "START during an image with a command waiting");

      // Second image running with an empty queue
      env.sink.hold   = 1'b0;
      env.waiting_for = "the first image to end";
      while (env.board.finished.size() == 0) @(posedge env.vif.clk);
      env.sink.hold   = 1'b1;
      env.waiting_for = "the second image to be offered";
      while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
      expect_status(32'h0000_0F07, 32'h0000_0006, "second image held: IMAGING, queue empty");
      env.start(1'b1, "START during the last image");
      env.expect_irq(0, BIT_CONFIG_ERROR, "no CONFIG_ERROR from START refused for the state");
      env.sink.hold = 1'b0;
      env.wait_images(load.name);

      // Idle again, the illegal registers now refused with CONFIG_ERROR
      env.start(1'b1, "START of an illegal configuration when idle");
      env.expect_irq(BIT_CONFIG_ERROR, 0, "CONFIG_ERROR once idle");
      env.clear_irq(BIT_CONFIG_ERROR);
      expect_status(32'h0000_0F0F, 32'h0000_0002, "READY kept after the refused START");

      // And a legal START goes through
      next = env.random_load("next load");
      env.run_load(next);
      env.random_images(next, 2);
    endtask

    // ------------------------------------------------------------------------
    // config_writes
    // ------------------------------------------------------------------------

    // Configuration registers written during a load, between its images and
    // during one change nothing until the next START.
    task automatic test_config_writes();
      tb_load   load = env.random_load("first load", sized_cfg(4));
      demod_cfg other;
      tb_load   next;
      bit       dropped;

      env.random_flow();
      env.sink.holdoff_percent = 0;
      env.begin_load(load);
      wait_taken(load.beats.size() / 3, load.name);
      other = sized_cfg(1);
      env.write_config(other);
      env.end_load(load);

      // Between images
      env.queue_image(load, 1, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.wait_images("first image");
      other = sized_cfg(1);
      other.llr_scale = load.cfg.llr_scale ^ 'h5A;
      env.write_config(other);
      env.queue_image(load, 2, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.wait_images("image after a configuration write");

      // During an image
      env.sink.hold = 1'b1;
      env.queue_image(load, 4, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.queue_image(load, 1, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.waiting_for = "an image to be offered";
      while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
      other = sized_cfg(1);
      other.llr_scale = env.rng.range(1, 255);
      env.write_config(other);
      env.sink.hold = 1'b0;
      env.wait_images("images across a configuration write");
      expect_status(32'h003F_0002, 32'(load.cfg.n_cce() << 16) | 32'h2,
                    "CCE_COUNT of the shadow after the writes");

      // The last configuration written is the next load's
      env.apb.read(ADDR_CORESET, other.coreset(), '1, 1'b0, "CORESET holds the last write");
      env.apb.read(ADDR_DEMOD, other.demod(), '1, 1'b0, "DEMOD holds the last write");
      next = env.random_load("load of the written configuration", other);
      env.start(1'b0, "START of the written configuration");
      begin
        bit lasts[$];
        stream_source::last_only(next.beats.size(), lasts);
        env.source.launch(next.beats, lasts);
      end
      env.end_load(next);
      env.random_images(next, 3);
    endtask

    // ------------------------------------------------------------------------
    // image_drop
    // ------------------------------------------------------------------------

    // Commands dropped with IMAGE_ERROR and no PSLVERR: no load and READY
    // clear, a level without a whole candidate, a failed or draining load.
    task automatic test_image_drop();
      demod_cfg cfg = new();
      tb_load   load;
      tb_load   failed;
      bit       dropped;
      bit       lasts       [$];

      // No load and READY clear
      env.set_irq_enable(7'(BIT_IMAGE_ERROR));
      refused_command(1, 1'b0, "command after reset");
      env.check_irq("IMAGE_ERROR enabled");
      env.set_irq_enable(7'h00);

      // Six CCEs: levels 8 and 16 have no candidate, during the load and after
      cfg.random_legal(env.rng);
      cfg.groups = 45'h3 << env.rng.range(0, 43);
      cfg.duration = 3;
      cfg.first_symbol = env.rng.range(0, 11 - 2 * cfg.extended_cp);
      cfg.random_mapping(env.rng);
      load = env.random_load("six-CCE load", cfg);
      env.begin_load(load);
      refused_command(8, 1'b0, "level 8 during a load of 6 CCEs");
      refused_command(16, 1'b0, "level 16 during a load of 6 CCEs");
      env.queue_image(load, 4, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.end_load(load);
      env.wait_images(load.name);
      refused_command(8, 1'b0, "level 8 after a load of 6 CCEs");
      env.queue_image(load, 2, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.wait_images(load.name);

      // After ABORT READY is clear
      env.abort("ABORT with READY set");
      expect_status(32'h0000_0F0F, 0, "ABORT clears READY");
      refused_command(1, 1'b0, "command after ABORT");

      // Queued commands of a load that ends early
      failed = env.random_load("failed load", sized_cfg(2));
      env.write_config(failed.cfg);
      env.start(1'b0, "START of the failed load");
      for (int i = 0; i < 3; i++)
        env.command(1 + i % 2, env.rng.range(0, 65535), env.rng.range(0, 65535), 1'b0,
                    "command of the failed load");
      expect_status(32'h0000_0F00, 32'h0000_0300, "three commands wait");
      begin
        logic [63:0] beats[$] = failed.beats[0:failed.beats.size()/2];
        stream_source::last_only(beats.size(), lasts);
        env.source.send(beats, lasts);
      end
      env.close_input(env.source.last_edge);
      env.wait_cycles(4);
      expect_status(32'h0000_0F0F, 0, "early TLAST: not loading, queue emptied");
      env.expect_irq(BIT_LENGTH_ERROR | BIT_IMAGE_ERROR, BIT_LOAD_DONE,
                     "early TLAST drops the queued commands");
      env.clear_irq();
      env.wait_cycles(100);

      // While draining
      failed = env.random_load("draining load", sized_cfg(1));
      env.write_config(failed.cfg);
      env.start(1'b0, "START of the draining load");
      begin
        logic [63:0] beats[$] = failed.beats;
        beats.push_back(64'h0);
        beats.push_back(64'h0);
        stream_source::last_only(beats.size(), lasts);
        env.source.pause_at = failed.beats.size() + 1;
        env.source.pause_cycles = 1_000_000;
        env.source.launch(beats, lasts);
        env.waiting_for = "the drain pause";
        while (!env.source.paused) @(posedge env.vif.clk);
        expect_status(32'h0000_000F, 32'h0000_0009, "missing TLAST: LOADING and DRAINING");
        env.clear_irq();
        refused_command(1, 1'b0, "command while draining");
        env.source.resume = 1'b1;
        env.wait_source("draining load");
        env.close_input(env.source.last_edge);
      end
      env.wait_cycles(4);
      expect_status(32'h0000_0F0F, 0, "drain ended: idle, queue empty");
      env.clear_irq();

      // Recovery
      begin
        tb_load after;
        good_load("load after the drops", after);
      end
    endtask

    // ------------------------------------------------------------------------
    // image_refused
    // ------------------------------------------------------------------------

    // Illegal levels and a ninth command are refused with PSLVERR and
    // IMAGE_ERROR; the eight queued during the load then all run.
    task automatic test_image_refused();
      tb_load load = env.random_load("queue load", sized_cfg(16));
      int levels[$] = '{0, 3, 5, 6, 7, 9, 12, 15, 17, 24, 31};
      bit dropped;

      env.random_flow();
      env.write_config(load.cfg);
      env.start(1'b0, "START of the queue load");
      foreach (levels[i]) refused_command(levels[i], 1'b1, $sformatf("level %0d", levels[i]));
      for (int i = 0; i < QUEUE_DEPTH; i++)
        env.queue_image(load, 1 << env.rng.range(0, 4), env.rng.range(0, 65535), env.rng.range(
                        0, 65535), dropped);
      expect_status(32'h0000_0F01, 32'h0000_0801, "eight commands wait for the load");
      refused_command(1, 1'b1, "ninth command");
      refused_command(3, 1'b1, "illegal level on a full queue");
      expect_status(32'h0000_0F00, 32'h0000_0800, "still eight commands");
      begin
        bit lasts[$];
        stream_source::last_only(load.beats.size(), lasts);
        env.source.launch(load.beats, lasts);
      end
      env.end_load(load);
      env.wait_images(load.name);
      check(env.board.finished.size() == QUEUE_DEPTH, $sformatf(
            "%0d packets after the queue of eight", env.board.finished.size()));
    endtask

    // ------------------------------------------------------------------------
    // length_error
    // ------------------------------------------------------------------------

    // Early and missing TLAST, each followed by a good load whose beats are
    // offered before its START
    task automatic test_length_error();
      env.set_irq_enable(7'(BIT_LENGTH_ERROR));
      for (int round = 0; round < 4; round++) begin
        early_tlast(round);
        missing_tlast(round);
      end
      env.set_irq_enable(7'h00);
    endtask

    task automatic early_tlast(int round);
      tb_load load = env.random_load($sformatf("early TLAST %0d", round), sized_cfg(1, 12));
      int count = round == 0 ? 1 : env.rng.range(2, load.beats.size() - 1);
      logic [63:0] beats[$] = load.beats[0:count-1];
      bit lasts[$];
      longint unsigned irq_edge;
      tb_load next;

      env.source.gap_percent = round == 1 ? 30 : 0;
      env.write_config(load.cfg);
      env.start(1'b0, {load.name, ": START"});
      env.command(1, 1, 1, 1'b0, {load.name, ": command"});
      stream_source::last_only(count, lasts);
      env.source.launch(beats, lasts);
      env.wait_source(load.name);
      env.close_input(env.source.last_edge);
      env.irq_rise_after(env.source.last_edge, 20, irq_edge);
      check(
          env.source.taken == count && irq_edge != 0
            && irq_edge - env.source.last_edge <= LENGTH_ERROR_IRQ_LIMIT,
          $sformatf(
          "%s: TLAST on beat %0d of %0d, irq %0d cycles after it (at most %0d)",
          load.name,
          count,
          load.beats.size(),
          irq_edge - env.source.last_edge,
          LENGTH_ERROR_IRQ_LIMIT
          ));

      // The next load's beats wait for its START
      next = env.random_load($sformatf("load after early TLAST %0d", round));
      env.begin_load_offered(next);
      env.wait_cycles(30);
      check(env.source.taken == 0, {load.name, ": no beat taken after the early TLAST"});
      expect_status(32'h0000_0F0F, 0, {load.name, ": idle, READY clear, queue emptied"});
      env.expect_irq(BIT_LENGTH_ERROR | BIT_IMAGE_ERROR, BIT_LOAD_DONE, {
                     load.name, ": LENGTH_ERROR and IMAGE_ERROR"});
      env.check_irq(load.name);
      env.clear_irq();
      env.start(1'b0, {next.name, ": START"});
      env.end_load(next);
      env.random_images(next, 1);
    endtask

    task automatic missing_tlast(int round);
      tb_load load = env.random_load($sformatf("missing TLAST %0d", round), sized_cfg(1, 12));
      int extra = round == 0 ? 1 : env.rng.range(2, 16);
      logic [63:0] beats[$] = load.beats;
      bit lasts[$];
      longint unsigned irq_edge;
      longint unsigned offending;
      longint unsigned pause_start;
      int high;
      tb_load next;

      for (int i = 0; i < extra; i++) beats.push_back({env.rng.next(), env.rng.next()});
      stream_source::last_only(beats.size(), lasts);
      env.source.gap_percent = 0;
      if (extra >= 2) begin
        env.source.pause_at = load.beats.size() + 1;
        env.source.pause_cycles = 1_000_000;
      end
      env.write_config(load.cfg);
      env.start(1'b0, {load.name, ": START"});
      env.command(2, 2, 2, 1'b0, {load.name, ": command"});
      env.source.launch(beats, lasts);
      wait_taken(load.beats.size(), load.name);
      offending = env.source.edges[load.beats.size()-1];
      env.irq_rise_after(offending, 20, irq_edge);
      check(irq_edge != 0 && irq_edge - offending <= LENGTH_ERROR_IRQ_LIMIT, $sformatf(
            "%s: irq %0d cycles after beat B without TLAST (at most %0d)",
            load.name,
            irq_edge - offending,
            LENGTH_ERROR_IRQ_LIMIT
            ));

      // Drain held open, TREADY high throughout
      if (extra >= 2) begin
        env.waiting_for = {load.name, ": drain pause"};
        while (!env.source.paused) @(posedge env.vif.clk);
        pause_start = env.vif.cycle;
        expect_status(32'h0000_0F0F, 32'h0000_0009, {load.name, ": LOADING and DRAINING"});
        env.wait_cycles(10);
        high = env.ready_count(pause_start + 1, env.vif.cycle);
        check(high == int'(env.vif.cycle - pause_start), $sformatf(
              "%s: s_axis_tready high in all %0d cycles of the drain pause (%0d)",
              load.name,
              env.vif.cycle - pause_start,
              high
              ));
        env.abort({load.name, ": ABORT while draining"});
        expect_status(32'h0000_0F0F, 32'h0000_0009, {load.name, ": ABORT changes no drain"});
        env.source.resume = 1'b1;
      end
      env.wait_source(load.name);
      env.close_input(env.source.last_edge);

      // Drain judged from the cycle by which LENGTH_ERROR reads one
      high = env.ready_count(offending + LENGTH_ERROR_LIMIT, env.source.last_edge);
      check(env.source.taken == beats.size(), $sformatf(
            "%s: all %0d extra beats taken and dropped", load.name, extra));
      if (env.source.last_edge >= offending + LENGTH_ERROR_LIMIT)
        check(high == int'(env.source.last_edge - offending - LENGTH_ERROR_LIMIT + 1), $sformatf(
              "%s: s_axis_tready high in every cycle of the drain", load.name), 1'b1);

      next = env.random_load($sformatf("load after missing TLAST %0d", round));
      env.begin_load_offered(next);
      env.wait_cycles(20);
      check(env.source.taken == 0, {load.name, ": no beat taken after the drain"});
      expect_status(32'h0000_0F0F, 0, {load.name, ": idle, READY clear, queue emptied"});
      env.expect_irq(BIT_LENGTH_ERROR | BIT_IMAGE_ERROR, BIT_LOAD_DONE, {
                     load.name, ": LENGTH_ERROR and IMAGE_ERROR"});
      env.clear_irq();
      env.start(1'b0, {next.name, ": START"});
      env.end_load(next);
      env.random_images(next, 1);
    endtask

    // ------------------------------------------------------------------------
    // abort_load
    // ------------------------------------------------------------------------

    task automatic test_abort_load();
      tb_load previous;
      tb_load load;
      tb_load next;
      bit     lasts    [$];

      good_load("load before the aborts", previous);

      // ABORT while idle with READY clear changes nothing
      env.abort("ABORT with READY set");
      env.abort("ABORT while idle");
      expect_status('1, 32'(previous.cfg.n_cce() << 16), "idle ABORT: only CCE_COUNT");
      env.expect_irq(0, IRQ_ALL, "ABORT sets no status bit");

      for (int round = 0; round < 2; round++) begin
        // Before the first beat
        load = env.random_load($sformatf("aborted before the first beat %0d", round));
        env.write_config(load.cfg);
        env.start(1'b0, {load.name, ": START"});
        env.command(1, 7, 7, 1'b0, {load.name, ": command"});
        env.wait_cycles(env.rng.range(0, 30));
        env.abort(load.name);
        env.close_input(env.apb.last_edge);
        next = env.random_load($sformatf("load after ABORT %0d", 2 * round));
        env.begin_load_offered(next);
        env.wait_cycles(40);
        check(env.source.taken == 0, {load.name, ": s_axis_tready low after ABORT, nothing taken"});
        expect_status(32'h0000_0F0F, 0, {load.name, ": idle, READY clear, queue emptied"});
        env.expect_irq(0, IRQ_ALL, {load.name, ": no status bit"});
        env.check_measurements(previous);
        env.start(1'b0, {next.name, ": START"});
        env.end_load(next);
        env.random_images(next, 2);
        previous = next;

        // In mid-load
        load = env.random_load($sformatf("aborted in mid-load %0d", round));
        env.write_config(load.cfg);
        env.start(1'b0, {load.name, ": START"});
        env.command(2, 9, 9, 1'b0, {load.name, ": command"});
        stream_source::last_only(load.beats.size(), lasts);
        env.source.gap_percent = 0;
        env.source.pause_at = env.rng.range(1, load.beats.size() - 1);
        env.source.pause_cycles = 1_000_000;
        env.source.launch(load.beats, lasts);
        env.waiting_for = {load.name, ": pause"};
        while (!env.source.paused) @(posedge env.vif.clk);
        env.abort(load.name);
        begin
          longint unsigned abort_edge = env.apb.last_edge;
          int high;
          expect_status(32'h0000_0F0F, 32'h0000_0009, {load.name, ": DRAINING, queue emptied"});
          env.wait_cycles(5);
          high = env.ready_count(abort_edge + 3, env.vif.cycle);
          check(high == int'(env.vif.cycle - abort_edge - 2), $sformatf(
                "%s: s_axis_tready high while draining with TVALID low (%0d)", load.name, high));
          env.abort({load.name, ": second ABORT while draining"});
          expect_status(32'h0000_0F0F, 32'h0000_0009, {load.name, ": still draining"});
        end
        env.source.resume = 1'b1;
        env.wait_source(load.name);
        env.close_input(env.source.last_edge);
        check(env.source.taken == load.beats.size(), {load.name, ": beats up to TLAST taken"});
        begin
          longint unsigned span = env.source.edges[env.source.taken-1]
              - env.source.edges[env.source.paused_at];
          check(span == longint'(env.source.taken) - 1 - longint'(env.source.paused_at), $sformatf(
                "%s: the drained beats were taken one a cycle", load.name));
        end
        next = env.random_load($sformatf("load after ABORT %0d", 2 * round + 1));
        env.begin_load_offered(next);
        env.wait_cycles(20);
        check(env.source.taken == 0, {load.name, ": nothing taken after the drain"});
        expect_status(32'h0000_0F0F, 0, {load.name, ": idle, READY clear, queue emptied"});
        env.expect_irq(0, IRQ_ALL, {load.name, ": no status bit"});
        env.check_measurements(previous);
        env.start(1'b0, {next.name, ": START"});
        env.end_load(next);
        env.random_images(next, 2);
        previous = next;
      end

      // After the last beat, before or with READY
      load = env.random_load("aborted after its last beat", sized_cfg(1, 8));
      env.apb.idle_percent = 0;
      env.write_config(load.cfg);
      env.start(1'b0, {load.name, ": START"});
      env.command(1, 3, 3, 1'b0, {load.name, ": command"});
      stream_source::last_only(load.beats.size(), lasts);
      env.source.send(load.beats, lasts);
      env.close_input(env.source.last_edge);
      env.abort(load.name);
      env.apb.idle_percent = 20;
      env.wait_cycles(300);
      begin
        logic [31:0] value;
        expect_status(32'h0000_0F0F, 0, {load.name, ": READY clear, queue emptied"});
        env.irq_status(value);
        info($sformatf(
             "%s: LOAD_DONE %0d, so READY had%s set before ABORT",
             load.name,
             value[IRQ_LOAD_DONE],
             value[IRQ_LOAD_DONE] ? "" : " not"
             ));
        check(!value[IRQ_IMAGE_ERROR] && !value[IRQ_LENGTH_ERROR], {
              load.name, ": no IMAGE_ERROR or LENGTH_ERROR"});
        env.check_measurements(value[IRQ_LOAD_DONE] ? load : previous);
        env.clear_irq();
      end
      env.wait_cycles(50);
      check(env.board.unexpected == 0, {load.name, ": no packet"});
      good_load("load after the last ABORT", next);
    endtask

    // ------------------------------------------------------------------------
    // abort_image
    // ------------------------------------------------------------------------

    // ABORT with one image on the output and more queued: the queue goes
    // without IMAGE_ERROR and the packet in flight ends with TLAST.
    task automatic test_abort_image();
      for (int round = 0; round < 3; round++) begin
        tb_load load = env.random_load($sformatf("load %0d", round), sized_cfg(8));
        bit     dropped;
        env.random_flow();
        env.sink.holdoff_percent = 0;
        env.run_load(load);
        env.sink.hold = 1'b1;
        for (int i = 0; i < 3; i++)
        env.queue_image(load, 1 << env.rng.range(0, 3), env.rng.range(0, 65535), env.rng.range(
                        0, 65535), dropped);
        env.waiting_for = "an image on the output";
        while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
        if (round != 0) begin
          env.sink.hold = 1'b0;
          env.sink.ready_percent = 50;
          env.waiting_for = "part of the packet";
          while (env.board.expected[0].position < 4 * round) @(posedge env.vif.clk);
          env.sink.hold = 1'b1;
        end
        expect_status(32'h0000_0F07, 32'h0000_0206, {load.name, ": IMAGING, two commands wait"});
        env.abort({load.name, ": ABORT during an image"});
        expect_status(32'h0000_0F03, 0, {load.name, ": READY clear, queue emptied"});
        while (env.board.expected.size() > 1) void'(env.board.expected.pop_back());
        env.sink.hold = 1'b0;
        env.wait_images({load.name, ": packet in flight"});
        env.expect_irq(0, BIT_IMAGE_ERROR, {load.name, ": no IMAGE_ERROR for the dropped commands"
                       });
        refused_command(1, 1'b0, {load.name, ": command after ABORT"});
      end
    endtask

    // ------------------------------------------------------------------------
    // noise_flags
    // ------------------------------------------------------------------------

    task automatic test_noise_flags();
      demod_cfg        cfg;
      tb_load          load;
      logic     [63:0] zeros   [$];
      bit              dropped;

      env.set_irq_enable(7'(BIT_NOISE_ZERO | BIT_NOISE_FALLBACK));

      // One symbol and W = 1: fallback variance
      cfg = sized_cfg(1, 32);
      cfg.duration = 1;
      cfg.first_symbol = env.rng.range(0, 11);
      cfg.window = 1;
      cfg.fallback = env.rng.range(1, 1 << 30);
      cfg.random_mapping(env.rng);
      load = env.random_load("fallback load", cfg);
      check(load.flags == 2, $sformatf(
            "%s: model flags %0d, NOISE_FALLBACK only", load.name, load.flags));
      env.run_load(load);
      env.random_images(load, 2);

      // FALLBACK = 0 as well: zero variance
      cfg = cfg.copy();
      cfg.fallback = 0;
      load = env.random_load("zero fallback load", cfg);
      check(load.flags == 3, $sformatf("%s: model flags %0d, both", load.name, load.flags));
      env.run_load(load);
      env.apb.read(ADDR_GAIN, 32'h0000_FFFF, '1, 1'b0, {load.name, ": GAIN g 65535 k 0"}, 1'b0);
      env.random_images(load, 2);

      // All-zero input: no residual and no signal, every LLR zero
      cfg = sized_cfg(1, 32);
      if (cfg.duration == 1 && cfg.window == 1) cfg.window = 3;
      for (int i = 0; i < cfg.beats(); i++) zeros.push_back(64'h0);
      load = env.beats_load("all-zero load", cfg, zeros);
      check(load.flags == 1 && load.energy == 0 && load.power == 0, $sformatf(
            "%s: model flags %0d E %0d P %0d", load.name, load.flags, load.energy, load.power));
      env.run_load(load);
      env.apb.read(ADDR_GAIN, 32'h0000_FFFF, '1, 1'b0, {load.name, ": GAIN g 65535 k 0"}, 1'b0);
      for (int level = 1; level <= 16; level *= 2) begin
        tb_packet packet = env.model_image(load.name, level, level, level);
        if (packet != null) begin
          bit zero = 1'b1;
          foreach (packet.beats[i]) if (packet.beats[i] != 0) zero = 1'b0;
          check(zero, $sformatf("%s: model image of L %0d is all zero", load.name, level));
        end
        env.queue_image(load, level, level, level, dropped);
      end
      env.wait_images(load.name);
      env.clear_irq();

      // Noiseless model stimulus
      for (int channel = 0; channel < 3; channel++) begin
        cfg = sized_cfg(1, 32);
        if (cfg.duration == 1 && cfg.window == 1) cfg.window = 5;
        load = new($sformatf("noiseless load, channel %0d", channel), cfg);
        void'(env.model_configure(cfg, load.name));
        env.model_stimulus(load, 10000, channel, env.rng.range(1000, 8000));
        env.model_finish(load);
        info($sformatf("%s: model flags %0d, E %0d", load.name, load.flags, load.energy));
        env.run_load(load);
        env.random_images(load, 2);
      end

      // LLR_SCALE 0 with noise: every LLR zero
      cfg = sized_cfg(1, 32);
      cfg.llr_scale = 0;
      load = env.random_load("zero scale load", cfg);
      env.run_load(load);
      begin
        tb_packet packet = env.model_image(load.name, 1, 5, 5);
        bit zero = 1'b1;
        foreach (packet.beats[i]) if (packet.beats[i] != 0) zero = 1'b0;
        check(zero || load.energy == 0, {load.name, ": model image at LLR_SCALE 0 is all zero"});
      end
      env.random_images(load, 2);
      env.set_irq_enable(7'h00);
    endtask

    // ------------------------------------------------------------------------
    // races
    // ------------------------------------------------------------------------

    // Requests that meet, each swept over the cycles around its event
    task automatic test_races();
      tb_load          load;
      longint unsigned ready_latency;

      env.full_flow();
      env.apb.idle_percent = 0;
      race_w1c();
      load = env.random_load("race load", sized_cfg(1, 4));
      info({load.name, ": ", load.cfg.text()});
      reference_latency(load, ready_latency);
      race_abort(load, ready_latency);
      race_ready_command(load, ready_latency);
      race_length_command();
      race_full_queue();
      env.apb.idle_percent = 20;
    endtask

    // Waits until the next transfer started has its access phase at the label
    task automatic wait_access(longint unsigned label);
      while (env.vif.cycle + 2 < label) @(posedge env.vif.clk);
    endtask

    // START with the last beat held back. Returns once the source waits
    // before it, with the beat planned for the label returned.
    task automatic held_load(tb_load load, output longint unsigned last_label);
      bit lasts[$];
      stream_source::last_only(load.beats.size(), lasts);
      env.write_config(load.cfg);
      env.start(1'b0, {load.name, ": START"});
      env.source.pause_at = load.beats.size() - 1;
      env.source.pause_cycles = 1_000_000;
      env.source.launch(load.beats, lasts);
      env.waiting_for = {load.name, ": last beat held"};
      while (!env.source.paused) @(posedge env.vif.clk);
      last_label = env.vif.cycle + 12;
      env.source.resume_at = last_label;
    endtask

    // Cycles from the last beat to the first with READY, which is one cycle
    // before the rise of irq with LOAD_DONE enabled
    task automatic reference_latency(tb_load load, output longint unsigned latency);
      longint unsigned last_label;
      longint unsigned rise;
      env.set_irq_enable(7'(BIT_LOAD_DONE));
      held_load(load, last_label);
      env.wait_source(load.name);
      env.irq_rise_after(env.source.last_edge, int'(READY_LIMIT) + 8, rise);
      latency = rise - IRQ_DELAY - env.source.last_edge;
      info($sformatf(
           "%s: irq rises %0d cycles after the last beat, so READY reads one from %0d",
           load.name,
           rise - env.source.last_edge,
           latency
           ));
      check(rise != 0, {load.name, ": LOAD_DONE interrupt after a held last beat"});
      env.end_load(load);
      env.set_irq_enable(7'h00);
    endtask

    // W1C of IMAGE_DONE against the cycle its last beat is taken
    task automatic race_w1c();
      tb_load load = env.random_load("W1C race load", sized_cfg(1, 4));
      env.run_load(load);
      for (int offset = -3; offset <= 3; offset++) begin
        tb_packet               packet;
        bit                     dropped;
        longint unsigned        release_label;
        longint unsigned        access;
        logic            [31:0] value;
        bit                     expected;

        env.sink.allow = env.sink.taken + longint'(load.cfg.image_beats()) - 1;
        env.queue_image(load, 1, env.rng.range(0, 65535), env.image_id, dropped);
        packet = env.board.expected[$];
        env.waiting_for = "W1C race: last beat waiting";
        while (!(env.sink.taken == env.sink.allow && env.vif.m_axis_tvalid)) @(posedge env.vif.clk);
        release_label = env.vif.cycle + 6;
        env.sink.release_at = release_label;
        env.sink.allow = -1;
        wait_access(release_label + longint'(offset));
        env.apb.write(ADDR_IRQ_STATUS, BIT_IMAGE_DONE);
        access = env.apb.last_edge;
        env.waiting_for = "W1C race: packet end";
        while (!packet.done) @(posedge env.vif.clk);
        expected = access <= packet.done_edge;
        env.irq_status(value);
        check(value[IRQ_IMAGE_DONE] == expected, $sformatf(
              "W1C of IMAGE_DONE in cycle %0d, last beat taken in cycle %0d: IMAGE_DONE %0d, expected %0d",
              access,
              packet.done_edge,
              value[IRQ_IMAGE_DONE],
              expected
              ));
        env.sink.release_at = 0;
        env.clear_irq();
      end
    endtask

    // ABORT around the last beat and READY. No offset may give READY, LOAD_DONE
    // only when ABORT comes after the cycle in which READY sets.
    task automatic race_abort(tb_load load, longint unsigned latency);
      int     offsets[$];
      longint actuals[$];
      bit     done_at[$];

      for (int d = -3; d <= 2; d++) offsets.push_back(d);
      for (int d = int'(latency) - 3; d <= int'(latency) + 3; d++) if (d > 2) offsets.push_back(d);
      foreach (offsets[i]) begin
        longint unsigned        last_label;
        longint unsigned        access;
        longint                 actual;
        logic            [31:0] value;
        string                  what;

        held_load(load, last_label);
        wait_access(last_label + longint'(offsets[i]));
        env.abort({load.name, ": ABORT"});
        access = env.apb.last_edge;
        env.wait_source(load.name);
        env.close_input(env.source.last_edge);
        actual = longint'(access) - longint'(env.source.last_edge);
        what   = $sformatf("ABORT %0d cycles after the last beat", actual);
        env.wait_cycles(int'(latency) + 20);
        expect_status(32'h0000_0F0F, 0, {what, ": idle, READY clear, queue emptied"});
        env.irq_status(value);
        check(!value[IRQ_LENGTH_ERROR] && !value[IRQ_IMAGE_ERROR], $sformatf(
              "%s: no LENGTH_ERROR or IMAGE_ERROR (IRQ_STATUS %02h)", what, value), 1'b1);
        actuals.push_back(actual);
        done_at.push_back(value[IRQ_LOAD_DONE]);
        env.check_measurements(load);
        env.clear_irq();
      end
      check(env.board.unexpected == 0, "no packet from the aborted loads");

      // LOAD_DONE from one offset on, and never with or before the last beat
      begin
        longint first_done = -1000;
        bit     ordered = 1'b1;
        string  seen = "";
        foreach (actuals[k]) begin
          seen = {seen, $sformatf(" %0d:%0d", actuals[k], done_at[k])};
          if (done_at[k] && (first_done == -1000 || actuals[k] < first_done))
            first_done = actuals[k];
          foreach (actuals[m])
          if (actuals[k] < actuals[m] && done_at[k] && !done_at[m]) ordered = 1'b0;
        end
        info({"ABORT offset:LOAD_DONE", seen});
        check(ordered && first_done > 0, $sformatf(
              "LOAD_DONE only for ABORT after READY, first at offset %0d", first_done));
        check(first_done == -1000 || first_done == longint'(latency), $sformatf(
              "first LOAD_DONE offset %0d is the first cycle with READY (%0d)", first_done, latency
              ));
      end
    endtask

    // IMAGE_CMD around the cycle READY sets: always queued and run
    task automatic race_ready_command(tb_load load, longint unsigned latency);
      for (int d = int'(latency) - 3; d <= int'(latency) + 2; d++) begin
        longint unsigned last_label;
        tb_packet        packet = env.model_image(load.name, 1, d & 'hFFFF, env.image_id);
        string           what = $sformatf("IMAGE_CMD %0d cycles after the last beat", d);

        held_load(load, last_label);
        env.board.add(packet);
        wait_access(last_label + longint'(d));
        env.apb.write(ADDR_IMAGE_CMD, command_word(1, d & 'hFFFF), 1'b0, what);
        env.end_load(load);
        env.wait_images(what);
        env.expect_irq(0, BIT_IMAGE_ERROR, {what, ": no IMAGE_ERROR"});
      end
    endtask

    // IMAGE_CMD around an early TLAST: dropped with IMAGE_ERROR either way
    task automatic race_length_command();
      tb_load load = env.random_load("early TLAST race load", sized_cfg(1, 4));
      int     count = load.beats.size() / 2;
      for (int d = -3; d <= 3; d++) begin
        logic [63:0] beats[$] = load.beats[0:count-1];
        bit lasts[$];
        longint unsigned last_label;
        string what = $sformatf("IMAGE_CMD %0d cycles after an early TLAST", d);

        stream_source::last_only(count, lasts);
        env.write_config(load.cfg);
        env.start(1'b0, {what, ": START"});
        env.source.pause_at = count - 1;
        env.source.pause_cycles = 1_000_000;
        env.source.launch(beats, lasts);
        while (!env.source.paused) @(posedge env.vif.clk);
        last_label = env.vif.cycle + 12;
        env.source.resume_at = last_label;
        wait_access(last_label + longint'(d));
        env.apb.write(ADDR_IMAGE_CMD, command_word(2, 77), 1'b0, what);
        env.wait_source(what);
        env.close_input(env.source.last_edge);
        env.wait_cycles(30);
        expect_status(32'h0000_0F0F, 0, {what, ": idle, queue empty"});
        env.expect_irq(BIT_LENGTH_ERROR | BIT_IMAGE_ERROR, BIT_LOAD_DONE, what);
        env.clear_irq();
      end
      check(env.board.unexpected == 0, "no packet for commands of a load with a length error");
    endtask

    // A ninth command around the start of the next image on a full queue
    task automatic race_full_queue();
      tb_load load = env.random_load("full queue race load", sized_cfg(1, 2));
      bit     accepted                                                        [int];
      env.run_load(load);
      for (int d = 0; d <= 10; d++) begin
        tb_packet               packet;
        bit                     dropped;
        longint unsigned        release_label;
        logic            [31:0] rdata;
        bit                     err;
        bit                     done;

        env.sink.allow = env.sink.taken + longint'(load.cfg.image_beats()) - 1;
        env.queue_image(load, 1, d, env.image_id, dropped);
        env.waiting_for = "full queue race: last beat waiting";
        while (!(env.sink.taken == env.sink.allow && env.vif.m_axis_tvalid)) @(posedge env.vif.clk);
        for (int i = 0; i < QUEUE_DEPTH; i++)
        env.queue_image(load, 1, 100 * d + i, env.image_id, dropped);
        expect_status(32'h0000_0F06, 32'h0000_0806, "eight commands behind the held image");
        packet = env.model_image(load.name, 1, 1000 + d, env.image_id);
        env.board.add(packet);
        release_label = env.vif.cycle + 6;
        env.sink.release_at = release_label;
        env.sink.allow = -1;
        wait_access(release_label + longint'(d));
        env.apb.transfer(1'b1, ADDR_IMAGE_CMD, command_word(1, 1000 + d), 4'b1111, rdata, err,
                         done);
        accepted[int'(env.apb.last_edge-release_label)] = !err;
        if (err) begin
          void'(env.board.expected.pop_back());
          env.expect_irq(BIT_IMAGE_ERROR, 0, "refused ninth command");
        end
        env.wait_images("full queue race");
        env.sink.release_at = 0;
        env.clear_irq();
      end

      // Refused while the held image runs, accepted from the next start on
      begin
        int    first = -1;
        bit    ordered = 1'b1;
        string seen = "";
        foreach (accepted[d]) begin
          seen = {seen, $sformatf(" %0d:%0d", d, accepted[d])};
          if (accepted[d] && first < 0) first = d;
          if (!accepted[d] && first >= 0) ordered = 1'b0;
        end
        info({"ninth command offset:accepted", seen});
        check(ordered && first > 0, $sformatf(
              "a full queue refuses the ninth command up to the next image start and accepts it from there (first at %0d)",
              first
              ));
      end
    endtask

    // ------------------------------------------------------------------------
    // reset_load, reset_image
    // ------------------------------------------------------------------------

    // Reset in mid-load or mid-image. The last reset cycle holds an APB
    // setup phase, an offered input beat and a ready output, so all three
    // meet the first cycle after the reset.
    task automatic test_reset(bit in_image);
      for (int round = 0; round < 3; round++) begin
        tb_load load;
        tb_load after;
        bit dropped;
        string name = $sformatf(
            "%s %0d", in_image ? "reset in an image" : "reset in a load", round
        );

        if (in_image) begin
          good_load({name, ": first load"}, load);
          env.sink.ready_percent = 60;
          env.queue_image(load, 1, 11, 12, dropped);
          env.queue_image(load, 2, 13, 14, dropped);
          env.waiting_for = {name, ": part of the first packet"};
          while (env.board.expected.size() == 2 && env.board.expected[0].position < 3 + 7 * round)
          @(posedge env.vif.clk);
        end else begin
          bit lasts[$];
          good_load({name, ": first load"}, load);
          load = env.random_load({name, ": cut load"});
          env.write_config(load.cfg);
          env.start(1'b0, {name, ": START"});
          env.command(1, 1, 1, 1'b0, {name, ": command"});
          stream_source::last_only(load.beats.size(), lasts);
          env.source.gap_percent = 20;
          env.source.launch(load.beats, lasts);
          wait_taken(env.rng.range(1, load.beats.size() - 1), name);
        end
        env.set_irq_enable(7'h7F);
        env.apb.write(ADDR_IMAGE_ID, 32'h0000_9999);
        after = env.random_load({name, ": load after the reset"});
        first_cycle_reset(name, after);
        env.write_config(after.cfg);
        env.start(1'b0, {after.name, ": START"});
        env.end_load(after);
        env.random_images(after, 2);
      end
    endtask

    // The beats offered from the last reset cycle on are those of the next
    // load, so they stay valid until its START takes them.
    task automatic first_cycle_reset(string name, tb_load next);
      int                     cycles = env.rng.range(3, 6);
      longint unsigned        reset_edge = env.vif.cycle;
      longint unsigned        release_edge;
      longint unsigned        access_edge;
      longint unsigned        valid_before;
      logic            [31:0] rdata;
      bit                     err;
      bit                     done;
      bit                     lasts                        [$];

      stream_source::last_only(next.beats.size(), lasts);
      env.sink.ready_percent = 100;
      env.sink.hold = 1'b0;
      env.sink.holdoff_percent = 0;
      fork
        env.reset(cycles);
        begin
          @(posedge env.vif.clk);
          env.waiting_for = {name, ": the cut stream to end"};
          while (env.source.active) @(posedge env.vif.clk);
          fork
            begin
              env.source.survive_reset = 1'b1;
              env.source.send(next.beats, lasts);
              env.source.survive_reset = 1'b0;
            end
          join_none
          while (env.vif.cycle < reset_edge + longint'(cycles) - 1) @(posedge env.vif.clk);
          env.apb.transfer(1'b1, ADDR_IMAGE_ID, 32'h0000_1234, 4'b1111, rdata, err, done, 1'b1);
          access_edge = env.apb.last_edge;
        end
      join
      release_edge = reset_edge + longint'(cycles);
      valid_before = env.sink.valid_edges;
      check(done && !err && access_edge == release_edge + 1, $sformatf(
            "%s: APB write completes in the first cycle after reset (edge %0d, release %0d)",
            name,
            access_edge,
            release_edge
            ));
      env.wait_cycles(30);
      check(env.source.taken == 0 && env.source.active, {name, ": the offered beat waits for START"
            });
      check(env.sink.valid_edges == valid_before && env.board.unexpected == 0, {
            name, ": no output beat after the reset"});

      // Reset values, IMAGE_ID aside
      begin
        int errors = checks_failed;
        env.apb.read(ADDR_IMAGE_ID, 32'h0000_1234, '1, 1'b0, {
                     name, ": IMAGE_ID written in that cycle"});
        env.image_id = 32'h1234;
        env.apb.read(ADDR_STATUS, 0);
        env.apb.read(ADDR_IRQ_STATUS, 0);
        env.apb.read(ADDR_IRQ_ENABLE, 0);
        env.apb.read(ADDR_MAP_LO, 0);
        env.apb.read(ADDR_MAP_HI, 0);
        env.apb.read(ADDR_CORESET, CORESET_RESET);
        env.apb.read(ADDR_POSITION, 0);
        env.apb.read(ADDR_SCRAMBLE, 0);
        env.apb.read(ADDR_DEMOD, DEMOD_RESET);
        env.apb.read(ADDR_FALLBACK, 0);
        env.apb.read(ADDR_NOISE_ENERGY_LO, 0);
        env.apb.read(ADDR_NOISE_ENERGY_HI, 0);
        env.apb.read(ADDR_NOISE_WEIGHT, 0);
        env.apb.read(ADDR_SIGNAL_POWER_LO, 0);
        env.apb.read(ADDR_SIGNAL_POWER_HI, 0);
        env.apb.read(ADDR_PILOT_COUNT, 0);
        env.apb.read(ADDR_GAIN, 0);
        check(checks_failed == errors, {name, ": registers at reset values"});
      end
      refused_command(1, 1'b0, {name, ": command after the reset"});
    endtask
  endclass

endpackage
