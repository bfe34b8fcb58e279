// ----------------------------------------------------------------------------
// tb_demod_emitter.sv : image emitter unit bench
// ----------------------------------------------------------------------------

module tb_demod_emitter;
  import hfs_demod_pkg::*;
  import hfs_demod_dpi_pkg::*;
  import hfs_demod_unit_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int LEVELS[5] = '{1, 2, 4, 8, 16};
  localparam longint IMAGE_LIMIT = 480;
  localparam int READY_DELAY_MAX = 300;
  localparam longint TEST_CYCLES = 20_000_000;
  localparam int MAX_DUMPS = 3;

  typedef enum {
    READY_ALWAYS,
    READY_RANDOM,
    READY_BURSTS
  } tready_mode_t;

  // ==========================================================================
  // Unit under test
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hfs_demod_cfg_if cfg_bus ();
  hfs_demod_load_if load ();
  hfs_demod_cmd_if cmd ();
  hfs_demod_store_if store ();

  logic [OUT_BEAT_W-1:0] m_axis_tdata;
  logic                  m_axis_tvalid;
  logic                  m_axis_tready;
  logic                  m_axis_tlast;

  hfs_demod_emitter u_emitter (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg_bus.unit),
      .load         (load.emitter),
      .cmd          (cmd.emitter),
      .store        (store.emitter),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

  // Gain of the load, set by the test
  logic [      GAIN_W-1:0] gain;
  logic [GAIN_SHIFT_W-1:0] gain_shift;

  assign load.gain            = gain;
  assign load.gain_shift      = gain_shift;
  assign load.input_busy      = 1'b0;
  assign load.draining        = 1'b0;
  assign load.length_error    = 1'b0;
  assign load.done            = 1'b0;
  assign load.noise_zero      = 1'b0;
  assign load.noise_fallback  = 1'b0;
  assign load.energy          = '0;
  assign load.weight          = '0;
  assign load.power           = '0;
  assign load.pilots          = '0;
  assign store.write          = 1'b0;
  assign store.write_row      = '0;
  assign store.write_data     = '0;
  assign store.write_exponent = '0;

  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Data store
  // ==========================================================================
  // Rows past the load hold noise, and so does the read port in every cycle
  // that does not follow a read.

  store_row_t             store_rows     [STORE_ROWS];
  logic       [EXP_W-1:0] store_exponents[STORE_ROWS];

  always @(posedge clk) begin
    if (store.read) begin
      automatic int row = int'(store.read_row);
      check(row < STORE_ROWS, $sformatf("store row %0d read", row));
      if (row < STORE_ROWS) begin
        store.read_data     <= store_rows[row];
        store.read_exponent <= store_exponents[row];
      end
    end else begin
      store.read_data     <= {$urandom, $urandom, $urandom, $urandom};
      store.read_exponent <= EXP_W'($urandom);
    end
  end

  // ==========================================================================
  // Command queue stand-in
  // ==========================================================================
  // The head is offered while READY is set, and ABORT empties the queue.

  image_cmd_t commands    [$];
  bit         ready_state;
  int         take_count;
  longint     offer_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      commands.delete();
      cmd.valid <= 1'b0;
    end else begin
      if (cmd.take) begin
        check(cmd.valid && !cmd.busy, "take with no command offered or while busy");
        if (cmd.valid && commands.size() != 0) begin
          void'(commands.pop_front());
          take_count++;
        end
      end
      if (cfg_bus.abort) commands.delete();

      // Image time counts the cycle of the offer and the cycle of the last beat
      if ((!cmd.valid || cmd.take) && ready_state && commands.size() != 0) offer_cycle = cycle;
      cmd.valid   <= ready_state && commands.size() != 0;
      cmd.command <= commands.size() != 0 ? commands[0] : '0;
    end
  end

  // ==========================================================================
  // Output stream
  // ==========================================================================

  tready_mode_t tready_mode;
  int           tready_percent;
  int           burst_left;

  always @(posedge clk) begin
    case (tready_mode)
      READY_ALWAYS: m_axis_tready <= 1'b1;
      READY_RANDOM: m_axis_tready <= $urandom_range(99) < tready_percent;
      default: begin
        if (burst_left == 0) begin
          burst_left = 1 + $urandom_range(40);
          m_axis_tready <= !m_axis_tready;
        end
        burst_left--;
      end
    endcase
  end

  // Beats are compared with the model image of the command at its take, so
  // the model must hold the load of the images in flight.
  longint                      expected        [$];
  int                          beat_index;
  bit                          image_open;
  int                          images_done;
  int                          levels_seen     [5];
  bit                          in_reset;
  bit                          held_valid;
  logic       [OUT_BEAT_W-1:0] held_data;
  bit                          held_last;
  int                          dumps;
  bit                          image_dumped;
  int                          bad_beats;
  string                       present_load;
  image_cmd_t                  present_command;
  longint                      image_start;
  longint                      image_cycles    [$];
  longint                      start_cycle;
  bit                          verbose;

  function automatic void open_image(image_cmd_t command);
    int level = 1 << command.level_log2;
    int count = hfs_demod_image(level, int'(command.rnti), int'(command.n_id));

    check(count > 0, $sformatf("model has no image for level %0d", level));
    expected.delete();
    for (int b = 0; b < count; b++) expected.push_back(hfs_demod_image_beat(b));
    beat_index = 0;
    image_open = 1'b1;
    image_dumped = 1'b0;
    bad_beats = 0;
    present_command = command;
    image_start = cycle;
    levels_seen[command.level_log2]++;
    if (verbose) begin
      $display("image %0d: level %0d rnti 0x%04h n_id %0d, %0d beats", images_done, level,
               command.rnti, command.n_id, count);
    end
  endfunction

  function automatic void dump_beat(logic [OUT_BEAT_W-1:0] seen, longint model);
    string line = "";
    for (int m = 0; m < OUT_LLRS; m++) begin
      logic signed [LLR_W-1:0] seen_llr = seen[LLR_W*m+:LLR_W];
      logic signed [LLR_W-1:0] model_llr = model[LLR_W*m+:LLR_W];
      line = {line, $sformatf(" %0d/%0d", seen_llr, model_llr)};
    end
    $display("  LLR seen/model:%s", line);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_reset) check(!m_axis_tvalid && !cmd.done, "output valid or done in reset");
      in_reset   = 1'b1;
      image_open = 1'b0;
      held_valid = 1'b0;
    end else begin
      automatic bit handshake = m_axis_tvalid && m_axis_tready;

      in_reset = 1'b0;

      // Stream rules
      if (held_valid) begin
        check(m_axis_tvalid && m_axis_tdata == held_data && m_axis_tlast == held_last,
              "output beat changed or withdrawn before it was taken");
      end
      check(m_axis_tvalid || !m_axis_tlast, "tlast without tvalid");
      held_valid = m_axis_tvalid && !m_axis_tready;
      held_data  = m_axis_tdata;
      held_last  = m_axis_tlast;

      if (image_open) check(cmd.busy, "busy low during an image");

      if (handshake) begin
        if (!image_open) begin
          check(1'b0, "output beat with no image");
        end else begin
          automatic bit last = beat_index == expected.size() - 1;
          automatic logic [OUT_BEAT_W-1:0] model_beat = OUT_BEAT_W'(expected[beat_index]);
          automatic bit same = m_axis_tdata == model_beat;
          string what;

          what = $sformatf(
              "image %0d beat %0d of %0d: 0x%012h, model 0x%012h",
              images_done,
              beat_index,
              expected.size(),
              m_axis_tdata,
              model_beat
          );
          check(same, what);
          if (!same) bad_beats++;
          if (!same && !image_dumped && dumps < MAX_DUMPS) begin
            dumps++;
            image_dumped = 1'b1;
            $display("  case: %s, level %0d rnti 0x%04h n_id %0d, %s, take %0d after start",
                     present_load, 1 << present_command.level_log2, present_command.rnti,
                     present_command.n_id, tready_mode.name(), image_start - start_cycle);
            dump_beat(m_axis_tdata, expected[beat_index]);
          end
          check(m_axis_tlast == last, $sformatf(
                "tlast %0b on beat %0d of %0d", m_axis_tlast, beat_index, expected.size()));
          check(cmd.done == last, $sformatf(
                "done %0b on beat %0d of %0d", cmd.done, beat_index, expected.size()));
          beat_index++;
          if (last) begin
            if (image_dumped) begin
              $display("  image %0d: %0d of %0d beats differ", images_done, bad_beats,
                       expected.size());
            end
            image_open = 1'b0;
            images_done++;
            image_cycles.push_back(cycle - offer_cycle);
          end
        end
      end else begin
        check(!cmd.done, "done with no last beat");
      end

      // A take opens the next image from the following cycle on
      if (cmd.take && cmd.valid) begin
        check(!image_open, "take while an image is open");
        open_image(cmd.command);
      end
    end
  end

  // ==========================================================================
  // Loads and images
  // ==========================================================================

  string  test_name;
  int     seed;
  longint deadline;

  task automatic stop_on_watchdog(string waiting_for);
    if (cycle < deadline) return;
    check(1'b0, $sformatf("watchdog: cycle %0d while waiting for %s", cycle, waiting_for));
    close_test();
    $finish;
  endtask

  task automatic idle_inputs();
    cfg_bus.start  = 1'b0;
    cfg_bus.abort  = 1'b0;
    cfg_bus.cancel = 1'b0;
    ready_state    = 1'b0;
  endtask

  function automatic int random_mantissa();
    int choice = $urandom_range(5);
    case (choice)
      0:       return 0;
      1:       return 63;
      2:       return -63;
      3:       return $urandom_range(4) - 2;
      default: return $urandom_range(126) - 63;
    endcase
  endfunction

  // Store contents and gain of no realistic load, in the model and the bench.
  // The gain keeps its legal forms (zero, 65535 or a mantissa of 2^15 or
  // more), with any shift from -15 to 63.
  function automatic void override_store(int regs);
    int choice;
    int shift;
    int mantissa;
    for (int r = 0; r < regs; r++) begin
      hfs_demod_set_exponent(r, $urandom_range(15));
      for (int i = 0; i < REG_DATA_RES; i++) begin
        hfs_demod_set_mantissa(r, i, 0, random_mantissa());
        hfs_demod_set_mantissa(r, i, 1, random_mantissa());
      end
    end
    choice = $urandom_range(3);
    case (choice)
      0:       shift = -15 + $urandom_range(20);
      1:       shift = $urandom_range(63);
      default: shift = 5 + $urandom_range(20);
    endcase
    choice = $urandom_range(7);
    case (choice)
      0:       mantissa = 0;
      1:       mantissa = 65535;
      default: mantissa = 32768 + $urandom_range(32767);
    endcase
    hfs_demod_set_gain(mantissa, shift);
  endfunction

  // Model load, store fill and gain for one CORESET
  function automatic bit prepare_store(coreset_t c, stimulus_t kind, bit stress);
    longint beats                        [$];
    longint energy;
    longint power;
    int     weight;
    int     pilots;
    int     model_gain;
    int     model_shift;
    int     refused = model_configure(c);
    int     regs = reg_count(c);

    check(refused == 0, {"model refused a legal configuration: ", describe(c)});
    if (refused != 0) return 1'b0;
    make_beats(c, kind, $urandom, ($urandom_range(5) == 0) ? SNR_NONE : 500 + $urandom_range(2500),
               $urandom_range(2), 500 + $urandom_range(8000), beats);
    check(model_load(beats) >= 0, "model load refused");
    if (stress) override_store(regs);
    hfs_demod_measurements(energy, weight, power, pilots, model_gain, model_shift);

    for (int r = 0; r < STORE_ROWS; r++) begin
      if (r < regs) begin
        store_rows[r].pad  = 2'($urandom);
        store_exponents[r] = EXP_W'(hfs_demod_exponent(r));
        for (int i = 0; i < REG_DATA_RES; i++) begin
          store_rows[r].res[i].i = MANT_W'(hfs_demod_mantissa(r, i, 0));
          store_rows[r].res[i].q = MANT_W'(hfs_demod_mantissa(r, i, 1));
        end
      end else begin
        store_rows[r]      = {$urandom, $urandom, $urandom, $urandom};
        store_exponents[r] = EXP_W'($urandom);
      end
    end
    gain       = GAIN_W'(model_gain);
    gain_shift = GAIN_SHIFT_W'(model_shift);
    return 1'b1;
  endfunction

  function automatic image_cmd_t random_command(int n_cce);
    image_cmd_t command;
    int         level_log2;
    do level_log2 = $urandom_range(4); while ((n_cce >> level_log2) == 0);
    command.level_log2 = LEVEL_LOG_W'(level_log2);
    command.rnti       = 16'($urandom);
    command.n_id       = 16'($urandom);
    return command;
  endfunction

  task automatic pulse_start(coreset_t c);
    present_load  = describe(c);
    start_cycle   = cycle;
    cfg_bus.cfg   = shadow_of(c);
    cfg_bus.size  = size_of(c);
    cfg_bus.start = 1'b1;
    ready_state   = 1'b0;
    @(negedge clk);
    cfg_bus.start = 1'b0;
  endtask

  task automatic wait_images(int target, string what);
    while (images_done < target || image_open) begin
      stop_on_watchdog(what);
      @(negedge clk);
    end
  endtask

  // START, READY after a delay, and the commands around it
  task automatic run_images(coreset_t c, image_cmd_t list[$], int ready_delay, int early);
    int     target = images_done + list.size();
    longint per_image = (tready_mode == READY_ALWAYS) ? 2_000 : 16_000;

    if (verbose) $display("load: %s, READY after %0d", describe(c), ready_delay);
    deadline = cycle + 20_000 + per_image * longint'(list.size());
    pulse_start(c);
    for (int n = 0; n < early && n < list.size(); n++) commands.push_back(list[n]);
    repeat (ready_delay) @(negedge clk);
    ready_state = 1'b1;
    for (int n = early; n < list.size(); n++) begin
      repeat ($urandom_range(3) == 0 ? $urandom_range(200) : 0) @(negedge clk);
      commands.push_back(list[n]);
    end
    wait_images(target, {"images of ", describe(c)});
  endtask

  function automatic void random_tready();
    int choice = $urandom_range(3);
    case (choice)
      0:       tready_mode = READY_ALWAYS;
      1:       tready_mode = READY_BURSTS;
      default: tready_mode = READY_RANDOM;
    endcase
    tready_percent = 10 + $urandom_range(85);
  endfunction

  task automatic random_round(coreset_t c, bit stress);
    image_cmd_t list                                                           [$];
    stimulus_t  kind = ($urandom_range(5) == 0) ? STIM_FULL_SCALE : STIM_MODEL;
    int         count = 1 + $urandom_range(5);

    if (!prepare_store(c, kind, stress)) return;
    for (int n = 0; n < count; n++) list.push_back(random_command(cce_count(c)));
    random_tready();
    @(negedge clk);
    run_images(c, list, 1 + $urandom_range(READY_DELAY_MAX), $urandom_range(count));
  endtask

  // Every level with a whole candidate, in a random order
  function automatic void every_level(int n_cce, ref image_cmd_t list[$]);
    list.delete();
    for (int level_log2 = 0; level_log2 < 5; level_log2++) begin
      if ((n_cce >> level_log2) != 0) begin
        image_cmd_t command = random_command(n_cce);
        command.level_log2 = LEVEL_LOG_W'(level_log2);
        list.push_back(command);
      end
    end
    list.shuffle();
  endfunction

  task automatic all_levels(coreset_t c, bit stress);
    image_cmd_t list[$];
    if (!prepare_store(c, STIM_MODEL, stress)) return;
    every_level(cce_count(c), list);
    random_tready();
    @(negedge clk);
    run_images(c, list, 1 + $urandom_range(READY_DELAY_MAX), $urandom_range(list.size()));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_random(int count, bit stress);
    for (int n = 0; n < count; n++) random_round(random_coreset(), stress);
    for (int l = 0; l < 5; l++)
      check(levels_seen[l] != 0, $sformatf("level %0d never imaged", LEVELS[l]));
  endtask

  // N_CCE at the edges of each level, mapped every way
  task automatic test_sizes();
    int groups_of[$] = '{1, 2, 3, 5, 8, 15, 16, 17, 24, 31, 32};
    foreach (groups_of[n]) begin
      coreset_t c = base_coreset(first_groups(groups_of[n]), 1, 1);
      all_levels(c, 1'b0);
      c.groups = random_map(groups_of[n]);
      c.interleaved = 1;
      c.bundle_size = 6;
      c.interleaver_size = pick3(2, 3, 6);
      c.shift = $urandom_range(MAX_SHIFT);
      if (groups_of[n] % c.interleaver_size == 0) all_levels(c, 1'b0);
      c.bundle_size = 2;
      c.interleaver_size = 3;
      all_levels(c, 1'b0);
    end
    for (int d = 2; d <= 3; d++) begin
      for (int g = 1; g * d <= MAX_CCE; g += 1 + $urandom_range(3)) begin
        coreset_t c = base_coreset(random_map(g), d, 1);
        all_levels(c, 1'b0);
        c.interleaved = 1;
        c.bundle_size = d == 3 ? 3 : 2;
        c.interleaver_size = 3;
        c.shift = $urandom_range(MAX_SHIFT);
        all_levels(c, 1'b0);
        c.bundle_size = 6;
        c.interleaver_size = 6;
        if ((RBS_PER_GROUP * g * d) % 36 == 0) all_levels(c, 1'b0);
      end
    end
    foreach (levels_seen[l])
      check(levels_seen[l] != 0, $sformatf("level %0d never imaged", LEVELS[l]));
  endtask

  // n_shift of 0, N_B - 1, N_B, 274, 500 and 1007 on every (D, L_b, R) shape
  task automatic test_shift();
    coreset_t shapes           [$];
    int       interleaver_sizes[3] = '{2, 3, 6};

    // CORESET 0 of 48 RBs at one symbol, then every legal shape
    shapes.push_back(interleaved_coreset(first_groups(8), 1, 6, 2, 0));
    for (int duration = 1; duration <= 3; duration++) begin
      int bundle_sizes[2] = '{duration == 3 ? 3 : 2, 6};
      foreach (bundle_sizes[b]) begin
        foreach (interleaver_sizes[r]) begin
          int counts [$];
          int groups;
          legal_group_counts(duration, 1, bundle_sizes[b], interleaver_sizes[r], counts);
          groups = counts[$urandom_range(counts.size()-1)];
          shapes.push_back(interleaved_coreset(
                           random_map(groups), duration, bundle_sizes[b], interleaver_sizes[r], 0));
        end
      end
    end
    foreach (shapes[n]) begin
      int bundles = bundle_count(shapes[n]);
      int shifts[$] = '{0, bundles - 1, bundles, 274, 500, 1007};
      foreach (shifts[s]) begin
        coreset_t c = shapes[n];
        c.shift = shifts[s];
        $display("shift case: %s (N_B %0d)", describe(c), bundles);
        all_levels(c, 1'b0);
      end
    end
  endtask

  // ABORT in the middle of an image: the packet ends, the queue is dropped
  task automatic test_abort(int count);
    for (int n = 0; n < count; n++) begin
      coreset_t   c = random_coreset();
      image_cmd_t list                            [$];
      int         target;
      int         abort_beat = $urandom_range(10);

      if (!prepare_store(c, STIM_MODEL, 1'b0)) return;
      every_level(cce_count(c), list);
      random_tready();
      deadline = cycle + 100_000;
      @(negedge clk);
      pulse_start(c);
      foreach (list[m]) commands.push_back(list[m]);
      repeat (1 + $urandom_range(50)) @(negedge clk);
      ready_state = 1'b1;
      target = images_done + 1 + $urandom_range(list.size() - 1);
      while (images_done < target - 1 || !image_open || beat_index < abort_beat) begin
        stop_on_watchdog("an image to abort");
        @(negedge clk);
      end
      cfg_bus.abort = 1'b1;
      ready_state   = 1'b0;
      @(negedge clk);
      cfg_bus.abort = 1'b0;
      wait_images(target, "the packet in flight at ABORT");
      repeat (50) @(negedge clk);
      check(images_done == target && take_count == target, $sformatf(
            "%0d images and %0d takes after ABORT, %0d expected", images_done, take_count, target));
      random_round(random_coreset(), 1'b0);
      take_count = images_done;
    end
  endtask

  // Reset in the middle of an image, then START in the first cycle after it
  task automatic test_reset(int count);
    for (int n = 0; n < count; n++) begin
      coreset_t   c = random_coreset();
      image_cmd_t list                 [$];
      int         reset_beat;

      if (!prepare_store(c, STIM_MODEL, 1'b0)) return;
      every_level(cce_count(c), list);
      random_tready();

      // The shortest image, of one CCE, has 14 beats
      reset_beat = $urandom_range(12);
      deadline   = cycle + 100_000;
      @(negedge clk);
      pulse_start(c);
      foreach (list[m]) commands.push_back(list[m]);
      ready_state = 1'b1;
      while (!image_open || beat_index < reset_beat) begin
        stop_on_watchdog("an image to reset");
        @(negedge clk);
      end
      rst_n = 1'b0;
      idle_inputs();
      repeat (1 + $urandom_range(4)) @(negedge clk);

      c = random_coreset();
      if (!prepare_store(c, STIM_MODEL, 1'b0)) return;
      every_level(cce_count(c), list);
      rst_n = 1'b1;
      run_images(c, list, 1 + $urandom_range(READY_DELAY_MAX), $urandom_range(list.size()));
    end
  endtask

  // 32 CCEs with the output always ready, from the command's offer to the
  // last beat
  task automatic test_timing();
    coreset_t shapes[$];
    longint worst = 0;

    shapes.push_back(base_coreset(first_groups(32), 1, 1));
    shapes.push_back(interleaved_coreset(random_map(32), 1, 2, 6, 1007));
    shapes.push_back(interleaved_coreset(random_map(16), 2, 6, 2, 3));
    shapes.push_back(interleaved_coreset(random_map(16), 2, 2, 3, 500));
    tready_mode = READY_ALWAYS;
    foreach (shapes[n]) begin
      if (!prepare_store(shapes[n], STIM_MODEL, 1'b0)) return;
      @(negedge clk);
      pulse_start(shapes[n]);
      repeat (READY_DELAY_MAX) @(negedge clk);
      ready_state = 1'b1;
      for (int level_log2 = 0; level_log2 < 5; level_log2++) begin
        image_cmd_t list[$];
        image_cmd_t command = random_command(MAX_CCE);
        command.level_log2 = LEVEL_LOG_W'(level_log2);
        list.push_back(command);
        image_cycles.delete();
        deadline = cycle + 20_000;
        commands.push_back(command);
        wait_images(images_done + 1, "a timed image");
        if (image_cycles.size() != 0 && image_cycles[0] > worst) worst = image_cycles[0];
        repeat (5) @(negedge clk);
      end
    end
    figure("emitter_image_cycles", worst, IMAGE_LIMIT);
    check(worst != 0 && worst <= IMAGE_LIMIT, $sformatf("32-CCE image took %0d cycles", worst));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("reports=%d", max_reports));
    process::self().srandom(seed);
    $display("tb_demod_emitter: test %s, seed %0d", test_name, seed);

    rst_n = 1'b0;
    idle_inputs();
    cfg_bus.cfg    = '0;
    cfg_bus.size   = '0;
    gain           = '0;
    gain_shift     = '0;
    tready_mode    = READY_RANDOM;
    tready_percent = 50;
    deadline       = TEST_CYCLES;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "random": test_random(80, 1'b0);
      "sizes":  test_sizes();
      "shift":  test_shift();
      "stress": test_random(80, 1'b1);
      "abort":  test_abort(20);
      "reset":  test_reset(20);
      "timing": test_timing();
      default:  check(1'b0, {"unknown test ", test_name});
    endcase

    repeat (20) @(negedge clk);
    check(images_done != 0, "no image was checked");
    check(!image_open && !m_axis_tvalid, "image left open at the end");
    $display("%0d images checked", images_done);
    close_test();
    $finish;
  end

  initial begin
    #(longint'(TEST_CYCLES) * 10);
    check(1'b0, "watchdog: test ran too long");
    close_test();
    $finish;
  end

endmodule
