// ----------------------------------------------------------------------------
// tb_demod_backend.sv : estimator, combiner and noise unit bench
// ----------------------------------------------------------------------------

module tb_demod_backend;
  import hfs_demod_pkg::*;
  import hfs_demod_dpi_pkg::*;
  import hfs_demod_unit_tb_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int PILOT_DEPTH = 6;
  localparam int PILOT_DEPTH_DEEP = 200;
  localparam int PTR_MASK = 511;
  localparam int DMRS_DELAY_MAX = 40;
  localparam longint LOAD_SLACK = 160;
  localparam longint END_LIMIT = 256;
  localparam longint TEST_CYCLES = 20_000_000;
  localparam int MAX_DUMPS = 3;

  typedef enum {
    PHASE_IDLE,
    PHASE_ACTIVE,
    PHASE_CANCELLED,
    PHASE_DONE
  } phase_t;

  typedef struct {
    re_t re;
    int  rb;
    int  symbol;
    int  antenna;
    int  pilot;
  } pilot_t;

  typedef struct {
    logic [5:0] bits;
    int         rb;
    int         symbol;
  } pattern_t;

  // ==========================================================================
  // Units under test
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hfs_demod_cfg_if cfg_bus ();
  hfs_demod_pilot_if pilot_bus ();
  hfs_demod_dmrs_if dmrs ();
  hfs_demod_ring_if ring ();
  hfs_demod_store_if store ();
  hfs_demod_chan_if chan ();
  hfs_demod_resid_if resid ();
  hfs_demod_load_if load ();

  hfs_demod_estimator u_estimator (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.unit),
      .pilot(pilot_bus.estimator),
      .dmrs (dmrs.estimator),
      .chan (chan.estimator),
      .resid(resid.estimator)
  );

  hfs_demod_combiner u_combiner (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.unit),
      .ring (ring.combiner),
      .store(store.combiner),
      .chan (chan.combiner),
      .resid(resid.combiner)
  );

  hfs_demod_noise u_noise (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.unit),
      .resid(resid.noise),
      .load (load.backend)
  );

  // Ports of other units, idle here
  assign store.read          = 1'b0;
  assign store.read_row      = '0;
  assign store.read_data     = '0;
  assign store.read_exponent = '0;
  assign load.input_busy     = 1'b0;
  assign load.draining       = 1'b0;

  // ==========================================================================
  // Load set by the test
  // ==========================================================================
  // The test writes these at the falling edge, ahead of the start pulse, and
  // the stand-ins below read them at the rising edge.

  longint   cycle;
  coreset_t present;
  longint   stimulus      [$];
  pattern_t patterns      [$];
  int       load_regs;
  bit       feed_enable;
  int       feed_limit;
  int       beat_gap;
  int       pilot_gap;
  int       dmrs_gap;
  int       dmrs_delay;
  int       pilot_depth;

  longint   expect_energy;
  int       expect_weight;
  longint   expect_power;
  int       expect_pilots;
  int       expect_gain;
  int       expect_shift;
  int       expect_flags;

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Intake stand-in
  // ==========================================================================
  // One beat a cycle into the ring in input order, and every received pilot
  // into a short queue that the estimator drains with random gaps. The ring
  // is never written past what the combiner has released.

  pilot_t pilot_queue      [$];
  int     feed_index;
  bit     intake_stopped;
  longint last_write_cycle;
  longint ring_full_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      pilot_queue.delete();
      feed_index = 0;
      intake_stopped = 1'b1;
      ring.write <= 1'b0;
      pilot_bus.valid <= 1'b0;
    end else begin
      bit space;
      bit write_now;
      bit hold;

      if (pilot_bus.valid && pilot_bus.ready) void'(pilot_queue.pop_front());
      hold = pilot_bus.valid && !pilot_bus.ready;
      if (cfg_bus.start) begin
        pilot_queue.delete();
        feed_index = 0;
        intake_stopped = 1'b0;
        hold = 1'b0;
      end
      if (cfg_bus.cancel) begin
        pilot_queue.delete();
        intake_stopped = 1'b1;
        hold = 1'b0;
      end

      // Ring write
      space = ((feed_index - int'(ring.released)) & PTR_MASK) < RING_BEATS;
      write_now = feed_enable && !intake_stopped && feed_index < feed_limit && space &&
          pilot_queue.size() < pilot_depth && $urandom_range(99) >= beat_gap;
      if (feed_enable && !intake_stopped && feed_index < feed_limit && !space) ring_full_cycles++;
      ring.write <= write_now;
      if (write_now) begin
        automatic int group = feed_index / BEATS_PER_GROUP;
        automatic int position = feed_index % BEATS_PER_GROUP;

        ring.write_addr <= RING_BEAT_ADDR_W'(feed_index);
        ring.write_data <= stimulus[feed_index];
        if (position % 2 == 0) begin
          pilot_t item;
          item.re      = stimulus[feed_index][63:32];
          item.antenna = group % present.antennas;
          item.symbol  = (group / present.antennas) % present.duration;
          item.rb      = group / (present.antennas * present.duration);
          item.pilot   = position / 2;
          pilot_queue.push_back(item);
        end
        feed_index++;
        last_write_cycle = cycle;
      end

      // Pilot stream
      if (!hold) begin
        if (pilot_queue.size() != 0 && $urandom_range(99) >= pilot_gap) begin
          pilot_bus.valid   <= 1'b1;
          pilot_bus.re      <= pilot_queue[0].re;
          pilot_bus.rb      <= RB_W'(pilot_queue[0].rb);
          pilot_bus.symbol  <= SYMBOL_W'(pilot_queue[0].symbol);
          pilot_bus.antenna <= ANTENNA_W'(pilot_queue[0].antenna);
          pilot_bus.pilot   <= 2'(pilot_queue[0].pilot);
        end else begin
          pilot_bus.valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // DMRS generator stand-in
  // ==========================================================================

  int dmrs_index;
  int dmrs_wait;
  bit dmrs_stopped;

  always @(posedge clk) begin
    if (!rst_n) begin
      dmrs_index = 0;
      dmrs_wait = 0;
      dmrs_stopped = 1'b1;
      dmrs.valid <= 1'b0;
    end else begin
      bit hold;
      bit offer;

      if (dmrs.valid && dmrs.ready) dmrs_index++;
      hold = dmrs.valid && !dmrs.ready;
      if (cfg_bus.start) begin
        dmrs_index = 0;
        dmrs_wait = dmrs_delay;
        dmrs_stopped = 1'b0;
        hold = 1'b0;
      end
      if (cfg_bus.cancel) begin
        dmrs_stopped = 1'b1;
        hold = 1'b0;
      end
      if (dmrs_wait != 0) dmrs_wait--;

      if (!hold) begin
        offer = $urandom_range(99) >= dmrs_gap;
        if (!dmrs_stopped && dmrs_wait == 0 && dmrs_index < patterns.size() && offer) begin
          dmrs.valid  <= 1'b1;
          dmrs.bits   <= patterns[dmrs_index].bits;
          dmrs.rb     <= RB_W'(patterns[dmrs_index].rb);
          dmrs.symbol <= SYMBOL_W'(patterns[dmrs_index].symbol);
        end else begin
          dmrs.valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // RB ring
  // ==========================================================================
  // Read data is only good in the cycle after a read, so every other cycle
  // carries noise. Every read and release is checked against the beats that
  // are written and not yet released.

  logic [IN_BEAT_W-1:0] ring_beats          [RING_BEATS];
  bit                   ring_live           [RING_BEATS];
  int                   released_seen;
  bit                   check_release_reset;
  bit                   ring_cancelled;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring.written <= '0;
      released_seen = 0;
      ring_cancelled = 1'b0;
      check_release_reset = 1'b0;
      foreach (ring_live[b]) ring_live[b] = 1'b0;
    end else begin
      automatic int now_released = int'(ring.released);
      string what;

      if (check_release_reset) begin
        check(now_released == 0, $sformatf("released %0d after start", now_released));
        released_seen = now_released;
        check_release_reset = 1'b0;
      end

      // Release, which may return to zero once a load is cancelled
      if (ring_cancelled && now_released == 0) begin
        released_seen = 0;
        foreach (ring_live[b]) ring_live[b] = 1'b0;
      end
      if (now_released != released_seen) begin
        automatic int delta = (now_released - released_seen) & PTR_MASK;
        automatic int occupancy = (int'(ring.written) - released_seen) & PTR_MASK;

        what = $sformatf("released %0d to %0d, written %0d", released_seen, now_released,
                         ring.written);
        check(delta <= occupancy, what);
        for (int b = 0; b < delta && b < RING_BEATS; b++) begin
          ring_live[(released_seen+b)%RING_BEATS] = 1'b0;
        end
        released_seen = now_released;
      end

      // Read
      if (ring.read) begin
        automatic int row = int'(ring.read_row);
        check(ring_live[2*row] && ring_live[2*row+1], $sformatf(
              "ring row %0d read while its beats are not written or already released", row));
        ring.read_data <= {ring_beats[2*row+1], ring_beats[2*row]};
      end else begin
        ring.read_data <= {$urandom, $urandom, $urandom, $urandom};
      end

      // Write
      if (ring.write) begin
        automatic int address = int'(ring.write_addr);
        check(!ring_live[address], $sformatf("ring beat %0d overwritten before release", address));
        ring_beats[address] <= ring.write_data;
        ring_live[address] = 1'b1;
        ring.written <= ring.written + 1'b1;
      end

      if (cfg_bus.cancel) ring_cancelled = 1'b1;
      if (cfg_bus.start) begin
        ring_cancelled = 1'b0;
        ring.written <= '0;
        released_seen = 0;
        check_release_reset = 1'b1;
        foreach (ring_live[b]) ring_live[b] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Store and load end
  // ==========================================================================
  // Every row write is compared with the model as it happens, and done with
  // the measurements and the row count. A load that was cancelled may still
  // write rows until the next start, because the store is then undefined.

  phase_t                     phase;
  bit                         in_reset;
  bit                         row_written   [STORE_ROWS];
  int                         rows_seen;
  int                         done_count;
  int                         late_writes;
  int                         dumps;
  int                         loads_checked;
  longint                     done_cycle;
  logic   [     ENERGY_W-1:0] held_energy;
  logic   [     WEIGHT_W-1:0] held_weight;
  logic   [      POWER_W-1:0] held_power;
  logic   [PILOT_COUNT_W-1:0] held_pilots;
  logic   [       GAIN_W-1:0] held_gain;
  logic   [ GAIN_SHIFT_W-1:0] held_shift;
  logic   [              1:0] held_flags;

  function automatic void dump_reg(int reg_index);
    longint value_i;
    longint value_q;
    $display("  model REG %0d exponent %0d", reg_index, hfs_demod_exponent(reg_index));
    for (int i = 0; i < REG_DATA_RES; i++) begin
      hfs_demod_z(reg_index, i, value_i, value_q);
      $display("    RE %0d z (%0d, %0d) mantissa (%0d, %0d) seen (%0d, %0d)", i, value_i, value_q,
               hfs_demod_mantissa(reg_index, i, 0), hfs_demod_mantissa(reg_index, i, 1),
               int'(store.write_data.res[i].i), int'(store.write_data.res[i].q));
    end
  endfunction

  function automatic void check_row();
    int row = int'(store.write_row);
    bit same;

    if (row >= load_regs) begin
      check(1'b0, $sformatf("store row %0d written, the load has %0d REGs", row, load_regs));
      return;
    end
    check(!row_written[row], $sformatf("store row %0d written twice", row));
    row_written[row] = 1'b1;
    rows_seen++;

    same = int'(store.write_exponent) == hfs_demod_exponent(row);
    for (int i = 0; i < REG_DATA_RES; i++) begin
      same &= int'(store.write_data.res[i].i) == hfs_demod_mantissa(row, i, 0);
      same &= int'(store.write_data.res[i].q) == hfs_demod_mantissa(row, i, 1);
    end
    check(same, $sformatf("store row %0d differs from the model", row));
    if (!same && dumps < MAX_DUMPS) begin
      dumps++;
      dump_reg(row);
    end
  endfunction

  function automatic void check_done();
    logic signed [GAIN_SHIFT_W-1:0] seen_shift = load.gain_shift;
    string what;
    check(rows_seen == load_regs, $sformatf("done after %0d of %0d rows", rows_seen, load_regs));
    check(load.energy == ENERGY_W'(expect_energy), $sformatf(
          "energy %0d, model %0d", load.energy, expect_energy));
    check(load.weight == WEIGHT_W'(expect_weight), $sformatf(
          "weight %0d, model %0d", load.weight, expect_weight));
    check(load.power == POWER_W'(expect_power), $sformatf(
          "power %0d, model %0d", load.power, expect_power));
    check(load.pilots == PILOT_COUNT_W'(expect_pilots), $sformatf(
          "pilot count %0d, model %0d", load.pilots, expect_pilots));
    what = $sformatf("gain %0d shift %0d, model %0d shift %0d", load.gain, seen_shift, expect_gain,
                     expect_shift);
    check(load.gain == GAIN_W'(expect_gain) && load.gain_shift == GAIN_SHIFT_W'(expect_shift),
          what);
    what = $sformatf("flags %02b, model %02b", {load.noise_fallback, load.noise_zero},
                     expect_flags[1:0]);
    check({load.noise_fallback, load.noise_zero} == expect_flags[1:0], what);
    held_energy = load.energy;
    held_weight = load.weight;
    held_power  = load.power;
    held_pilots = load.pilots;
    held_gain   = load.gain;
    held_shift  = load.gain_shift;
    held_flags  = {load.noise_fallback, load.noise_zero};
  endfunction

  function automatic bit results_held();
    return load.energy == held_energy && load.weight == held_weight && load.power == held_power &&
        load.pilots == held_pilots && load.gain == held_gain && load.gain_shift == held_shift &&
        {load.noise_fallback, load.noise_zero} == held_flags;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      phase = PHASE_IDLE;
      if (in_reset) check(!load.done, "done in reset");
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      if (phase == PHASE_DONE && !cfg_bus.start) begin
        check(results_held(), "measurements or gain changed after done");
      end

      if (store.write) begin
        case (phase)
          PHASE_ACTIVE: check_row();
          PHASE_CANCELLED: late_writes++;
          default: check(1'b0, $sformatf("store row %0d written with no load", store.write_row));
        endcase
      end

      if (load.done) begin
        check(phase == PHASE_ACTIVE, $sformatf("done in phase %s", phase.name()));
        if (phase == PHASE_ACTIVE) begin
          check_done();
          loads_checked++;
        end
        phase = PHASE_DONE;
        done_count++;
        done_cycle = cycle;
      end

      if (cfg_bus.cancel && phase == PHASE_ACTIVE) phase = PHASE_CANCELLED;
      if (cfg_bus.start) begin
        phase = PHASE_ACTIVE;
        rows_seen = 0;
        foreach (row_written[r]) row_written[r] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Test sequences
  // ==========================================================================

  string  test_name;
  bit     verbose;
  int     seed;
  longint deadline;
  int     phases_seen[4];
  int     flags_seen [4];
  int     shapes_seen[string];

  task automatic stop_on_watchdog(string waiting_for);
    if (cycle < deadline) return;
    check(1'b0, $sformatf("watchdog: cycle %0d while waiting for %s", cycle, waiting_for));
    close_test();
    $finish;
  endtask

  task automatic idle_inputs();
    cfg_bus.start     = 1'b0;
    cfg_bus.abort     = 1'b0;
    cfg_bus.cancel    = 1'b0;
    load.length_error = 1'b0;
    feed_enable       = 1'b0;
  endtask

  task automatic random_gaps();
    int choice = $urandom_range(3);
    case (choice)
      0: begin
        beat_gap  = 0;
        pilot_gap = 0;
        dmrs_gap  = 0;
      end
      1: begin
        beat_gap  = $urandom_range(30);
        pilot_gap = $urandom_range(30);
        dmrs_gap  = $urandom_range(30);
      end
      2: begin
        beat_gap  = 0;
        pilot_gap = 50 + $urandom_range(30);
        dmrs_gap  = 50 + $urandom_range(30);
      end
      default: begin
        beat_gap  = 60 + $urandom_range(30);
        pilot_gap = $urandom_range(60);
        dmrs_gap  = $urandom_range(60);
      end
    endcase
    dmrs_delay  = $urandom_range(DMRS_DELAY_MAX);

    // A deep pilot queue lets the ring fill while the estimator waits
    pilot_depth = ($urandom_range(2) == 0) ? PILOT_DEPTH_DEEP : PILOT_DEPTH;
  endtask

  // Model run and stand-in contents for one load
  function automatic bit prepare_load(coreset_t c, stimulus_t kind, int snr, int channel,
                                      int amplitude);
    int refused = model_configure(c);

    check(refused == 0, {"model refused a legal configuration: ", describe(c)});
    if (refused != 0) return 1'b0;
    make_beats(c, kind, $urandom, snr, channel, amplitude, stimulus);
    check(stimulus.size() == beat_count(c), $sformatf(
          "stimulus of %0d beats for %0d", stimulus.size(), beat_count(c)));
    expect_flags = model_load(stimulus);
    check(expect_flags >= 0, "model load refused");
    hfs_demod_measurements(expect_energy, expect_weight, expect_power, expect_pilots, expect_gain,
                           expect_shift);
    flags_seen[expect_flags&3]++;
    shapes_seen[$sformatf("D %0d", c.duration)]++;
    shapes_seen[$sformatf("A %0d", c.antennas)]++;
    shapes_seen[$sformatf("W %0d", c.window)]++;
    shapes_seen[$sformatf("precoder %0d", c.precoder_all)]++;
    shapes_seen[$sformatf("interleaved %0d", c.interleaved)]++;

    patterns.delete();
    for (int rb = 0; rb < RBS_PER_GROUP * group_count(c); rb++) begin
      for (int l = 0; l < c.duration; l++) begin
        pattern_t pattern;
        pattern.rb     = rb;
        pattern.symbol = l;
        for (int k = 0; k < RB_PILOTS; k++) begin
          int sign_a = hfs_demod_pilot_sign(rb, l, k, 0);
          int sign_b = hfs_demod_pilot_sign(rb, l, k, 1);
          pattern.bits[2*k]   = sign_a < 0;
          pattern.bits[2*k+1] = sign_b < 0;
          phases_seen[2*(sign_a<0)+(sign_b<0)]++;
        end
        patterns.push_back(pattern);
      end
    end
    present   = c;
    load_regs = reg_count(c);
    return 1'b1;
  endfunction

  // Start pulse with the shadow; the intake may take beats from this cycle on
  task automatic pulse_start(coreset_t c, int limit);
    cfg_bus.cfg   = shadow_of(c);
    cfg_bus.size  = size_of(c);
    cfg_bus.start = 1'b1;
    feed_limit    = limit;
    feed_enable   = 1'b1;
    deadline      = cycle + 64 * longint'(beat_count(c)) + 20_000;
    @(negedge clk);
    cfg_bus.start = 1'b0;
  endtask

  task automatic wait_done(int done_before, string what);
    while (done_count == done_before) begin
      stop_on_watchdog(what);
      @(negedge clk);
    end
  endtask

  task automatic good_load(coreset_t c, stimulus_t kind, int snr, int channel, int amplitude);
    int done_before = done_count;

    if (!prepare_load(c, kind, snr, channel, amplitude)) return;
    @(negedge clk);
    pulse_start(c, beat_count(c));
    wait_done(done_before, {"done of ", describe(c)});
    feed_enable = 1'b0;
    if (verbose) $display("load of %0d beats done at cycle %0d", beat_count(c), cycle);
  endtask

  // Cancel after a given number of beats: with ABORT, or as a length error
  task automatic cancelled_load(coreset_t c, int beats_before);
    int done_before = done_count;
    bit length = 1'($urandom_range(1));

    if (!prepare_load(c, STIM_MODEL, 1000 + $urandom_range(2000), $urandom_range(2), 3000)) return;
    @(negedge clk);
    pulse_start(c, beats_before);
    if (beats_before == 0) begin
      repeat ($urandom_range(10)) @(negedge clk);
    end else begin
      while (feed_index < beats_before) begin
        stop_on_watchdog("beats before the cancel");
        @(negedge clk);
      end
      repeat ($urandom_range(2)) @(negedge clk);
    end
    if (length) begin
      load.length_error = 1'b1;
      @(negedge clk);
      load.length_error = 1'b0;
      repeat (1 + $urandom_range(1)) @(negedge clk);
      cfg_bus.cancel = 1'b1;
    end else begin
      cfg_bus.abort  = 1'b1;
      cfg_bus.cancel = 1'b1;
    end
    @(negedge clk);
    cfg_bus.abort = 1'b0;
    cfg_bus.cancel = 1'b0;
    feed_enable = 1'b0;
    check(done_count == done_before || beats_before == beat_count(c), "done of a cancelled load");
    repeat ($urandom_range(40)) @(negedge clk);
  endtask

  function automatic int random_snr();
    int choice = $urandom_range(5);
    case (choice)
      0:       return SNR_NONE;
      1:       return -500 + $urandom_range(1000);
      2:       return 3000 + $urandom_range(1000);
      default: return 500 + $urandom_range(2000);
    endcase
  endfunction

  function automatic int random_amplitude();
    int choice = $urandom_range(4);
    case (choice)
      0:       return 40 + $urandom_range(200);
      1:       return 30000;
      default: return 1000 + $urandom_range(9000);
    endcase
  endfunction

  task automatic random_load(coreset_t c);
    int choice;
    stimulus_t kind;
    choice = $urandom_range(9);
    case (choice)
      0:       kind = STIM_EXACT;
      1:       kind = STIM_FULL_SCALE;
      default: kind = STIM_MODEL;
    endcase
    random_gaps();
    good_load(c, kind, random_snr(), $urandom_range(2), random_amplitude());
    repeat ($urandom_range(3) == 0 ? 0 : $urandom_range(20)) @(negedge clk);
  endtask

  task automatic test_random(int count);
    string shapes[$] = '{
        "D 1",
        "D 2",
        "D 3",
        "A 1",
        "A 2",
        "A 3",
        "A 4",
        "W 1",
        "W 3",
        "W 5",
        "precoder 0",
        "precoder 1",
        "interleaved 0",
        "interleaved 1"
    };
    for (int n = 0; n < count; n++) random_load(random_coreset());
    check(ring_full_cycles != 0, "the ring was never full");
    foreach (shapes[s]) check(shapes_seen.exists(shapes[s]), {"no load with ", shapes[s]});
  endtask

  task automatic test_corners();
    coreset_t c;
    coreset_t cases[$];

    // Fallback noise, with a zero fallback as well
    c = base_coreset(first_groups(2), 1, 1);
    c.window = 1;
    cases.push_back(c);
    c.fallback = '0;
    cases.push_back(c);

    // Largest load, and the most CCEs at one symbol
    c = base_coreset(64'h0000_0000_0F00_003F, 3, 4);
    c.window = 5;
    cases.push_back(c);
    c = base_coreset(64'h0000_0F0F_FFFF_FF00, 1, 4);
    c.window = 5;
    c.precoder_all = 1;
    cases.push_back(c);

    // Regions of one RB
    c = interleaved_coreset(64'h0000_0000_0000_0F0F, 2, 2, 2, 5);
    c.window = 5;
    c.antennas = 2;
    cases.push_back(c);
    c = interleaved_coreset(64'h0000_1000_0000_0011, 3, 3, 3, 1007);
    c.window = 3;
    c.antennas = 3;
    cases.push_back(c);
    c = interleaved_coreset(64'h0000_0000_0000_0007, 1, 2, 3, 274);
    c.window = 5;
    cases.push_back(c);

    // Single-group regions and windows cut at their edges
    c = base_coreset(64'h0000_1555_5555_5555, 1, 2);
    c.precoder_all = 1;
    c.window = 5;
    cases.push_back(c);
    c = base_coreset(64'h0000_0000_0000_0001, 2, 1);
    c.precoder_all = 1;
    c.window = 5;
    cases.push_back(c);

    // Highest CRBs and sequence inputs at their ends
    c = base_coreset(64'h0000_1800_0000_0000, 3, 2);
    c.crb_offset = 511;
    c.extended_cp = 1;
    c.first_symbol = 9;
    c.slot = 1023;
    c.dmrs_id = 65535;
    cases.push_back(c);

    // Zero and largest LLR scale
    c = base_coreset(first_groups(3), 2, 2);
    c.llr_scale = 0;
    cases.push_back(c);
    c.llr_scale = 255;
    c.window = 1;
    cases.push_back(c);

    foreach (cases[n]) begin
      $display("corner %0d: %s", n, describe(cases[n]));
      random_gaps();
      good_load(cases[n], STIM_MODEL, 1500, 2, 2000);
      good_load(cases[n], STIM_MODEL, SNR_NONE, 0, 6000);
      good_load(cases[n], STIM_EXACT, 0, 0, 0);
      good_load(cases[n], STIM_FULL_SCALE, 0, 0, 0);
      good_load(cases[n], STIM_MODEL, 2000, 1, 30000);
    end
    check(flags_seen[1] != 0, "no load with NOISE_ZERO alone");
    check(flags_seen[2] != 0, "no load with NOISE_FALLBACK alone");
    check(flags_seen[3] != 0, "no load with both noise flags");
  endtask

  task automatic test_cancel(int count);
    for (int n = 0; n < count; n++) begin
      coreset_t c = random_coreset();
      int       beats = beat_count(c);
      int       point;

      case (n % 4)
        0:       point = 0;
        1:       point = beats;
        default: point = 1 + $urandom_range(beats - 1);
      endcase
      random_gaps();
      cancelled_load(c, point);
      random_load(random_coreset());
    end
    $display("%0d store rows written after a cancel", late_writes);
  endtask

  task automatic test_reset(int count);
    for (int n = 0; n < count; n++) begin
      coreset_t c = random_coreset();
      coreset_t next = random_coreset();
      int       point = $urandom_range(beat_count(c));

      random_gaps();
      if (!prepare_load(c, STIM_MODEL, 2000, 2, 3000)) return;
      @(negedge clk);
      pulse_start(c, beat_count(c));
      while (feed_index < point) begin
        stop_on_watchdog("beats done_before the reset");
        @(negedge clk);
      end
      repeat ($urandom_range(60)) @(negedge clk);
      rst_n = 1'b0;
      idle_inputs();
      repeat (1 + $urandom_range(4)) @(negedge clk);

      // START in the first cycle after reset
      if (!prepare_load(next, STIM_MODEL, 1500, 1, 3000)) return;
      rst_n = 1'b1;
      begin
        int done_before = done_count;
        pulse_start(next, beat_count(next));
        wait_done(done_before, "done of the load after reset");
        feed_enable = 1'b0;
      end
      repeat ($urandom_range(10)) @(negedge clk);
    end
  endtask

  // Load time and end time with every input valid at once
  task automatic test_timing();
    coreset_t cases[$];
    cases.push_back(base_coreset(first_groups(32), 1, 1));
    cases.push_back(base_coreset(first_groups(10), 3, 4));
    cases[1].window = 5;
    cases.push_back(interleaved_coreset(first_groups(16), 2, 6, 2, 0));
    cases[2].antennas = 2;
    foreach (cases[n]) begin
      int     done_before = done_count;
      longint start;
      string  name = $sformatf("d%0d_a%0d", cases[n].duration, cases[n].antennas);

      beat_gap = 0;
      pilot_gap = 0;
      dmrs_gap = 0;
      dmrs_delay = DMRS_DELAY_MAX;
      pilot_depth = PILOT_DEPTH;
      if (!prepare_load(cases[n], STIM_MODEL, 2000, 2, 3000)) return;
      @(negedge clk);
      start = cycle;
      pulse_start(cases[n], beat_count(cases[n]));
      wait_done(done_before, {"done of timing case ", name});
      feed_enable = 1'b0;
      figure({"backend_load_", name}, last_write_cycle - start, longint'(beat_count(cases[n]
             )) + LOAD_SLACK);
      figure({"backend_end_", name}, done_cycle - last_write_cycle, END_LIMIT);
      check(last_write_cycle - start <= longint'(beat_count(cases[n])) + LOAD_SLACK, {
            "load time of ", name});
      check(done_cycle - last_write_cycle <= END_LIMIT, {"end time of ", name});
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("reports=%d", max_reports));
    process::self().srandom(seed);
    $display("tb_demod_backend: test %s, seed %0d", test_name, seed);

    rst_n = 1'b0;
    idle_inputs();
    cfg_bus.cfg = '0;
    cfg_bus.size = '0;
    deadline = TEST_CYCLES;
    pilot_depth = PILOT_DEPTH;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "random":  test_random(100);
      "corners": test_corners();
      "cancel":  test_cancel(32);
      "reset":   test_reset(16);
      "timing":  test_timing();
      default:   check(1'b0, {"unknown test ", test_name});
    endcase

    repeat (20) @(negedge clk);
    check(loads_checked != 0, "no load was checked");
    if (test_name != "timing") begin
      foreach (phases_seen[p])
      check(phases_seen[p] != 0, $sformatf("pilot phase %0d never sent", p));
    end
    $display("%0d loads checked, ring full in %0d cycles", loads_checked, ring_full_cycles);
    close_test();
    $finish;
  end

  // Last resort when a wait above has no deadline of its own
  initial begin
    #(longint'(TEST_CYCLES) * 10);
    check(1'b0, "watchdog: test ran too long");
    close_test();
    $finish;
  end

endmodule
