// ----------------------------------------------------------------------------
// hfs_demod_tb_pkg.sv : demodulator testbench classes and random tests
// ----------------------------------------------------------------------------

package hfs_demod_tb_pkg;

  import hfs_demod_pkg::*;
  import hfs_demod_dpi_pkg::*;

  // ==========================================================================
  // Checks
  // ==========================================================================

  localparam int FAIL_PRINT_LIMIT = 300;

  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  longint unsigned now;
  bit verbose;

  // Quiet checks count without a line when they pass, unless +verbose.
  function automatic void check(bit ok, string what, bit quiet = 1'b0);
    if (ok) begin
      checks_passed++;
      if (!quiet || verbose) $display("PASS %s", what);
    end else begin
      checks_failed++;
      if (checks_failed <= FAIL_PRINT_LIMIT) $display("FAIL @%0d %s", now, what);
      if (checks_failed == FAIL_PRINT_LIMIT) $display("NOTE further FAIL lines are not printed");
    end
  endfunction

  function automatic void info(string what);
    $display("INFO @%0d %s", now, what);
  endfunction

  // Measured target, in the one form that scripts read
  function automatic void figure(string name, longint value, longint limit);
    $display("figure %s %0d limit %0d", name, value, limit);
  endfunction

  function automatic void close_test();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0 || checks_passed == 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
  endfunction

  // ==========================================================================
  // Register fields
  // ==========================================================================

  localparam int STATUS_LOADING = 0;
  localparam int STATUS_READY = 1;
  localparam int STATUS_IMAGING = 2;
  localparam int STATUS_DRAINING = 3;

  localparam int CTRL_START = 0;
  localparam int CTRL_ABORT = 1;

  localparam logic [31:0] PARAM_VALUE = 32'h0020_0408;
  localparam logic [31:0] IRQ_ALL = 32'h0000_007F;

  // Read-back masks and reset values of the RW registers
  localparam logic [31:0] IRQ_ENABLE_MASK = 32'h0000_007F;
  localparam logic [31:0] IMAGE_ID_MASK = 32'h0000_FFFF;
  localparam logic [31:0] MAP_LO_MASK = 32'hFFFF_FFFF;
  localparam logic [31:0] MAP_HI_MASK = 32'h0000_1FFF;
  localparam logic [31:0] CORESET_MASK = 32'h7177_11F3;
  localparam logic [31:0] POSITION_MASK = 32'h03FF_01FF;
  localparam logic [31:0] SCRAMBLE_MASK = 32'h03FF_FFFF;
  localparam logic [31:0] DEMOD_MASK = 32'h0000_FF07;
  localparam logic [31:0] FALLBACK_MASK = 32'hFFFF_FFFF;

  localparam logic [31:0] CORESET_RESET = 32'h1026_0001;
  localparam logic [31:0] DEMOD_RESET = 32'h0000_1001;

  // Cycle targets
  localparam longint LOAD_SLACK = 160;
  localparam longint READY_LIMIT = 256;
  localparam longint IMAGE_LIMIT = 480;

  // irq follows IRQ_STATUS and IRQ_ENABLE one cycle later
  localparam longint IRQ_DELAY = 1;

  // LENGTH_ERROR is set at most two cycles after the offending beat, so it
  // reads one by the third.
  localparam longint LENGTH_ERROR_LIMIT = 3;
  localparam longint LENGTH_ERROR_IRQ_LIMIT = LENGTH_ERROR_LIMIT + IRQ_DELAY;

  function automatic int queue_count_of(logic [31:0] status);
    return int'(status[11:8]);
  endfunction

  function automatic int cce_count_of(logic [31:0] status);
    return int'(status[21:16]);
  endfunction

  function automatic logic [31:0] command_word(int level, int rnti);
    return (32'(level) & 32'h1F) | ((32'(rnti) & 32'hFFFF) << 16);
  endfunction

  function automatic int bit_count(logic [MAX_GROUPS-1:0] value);
    int count = 0;
    for (int g = 0; g < MAX_GROUPS; g++) count += int'(value[g]);
    return count;
  endfunction

  // Degrees of freedom w(n) of one pilot, 4096 (1 - 1/n) rounded
  function automatic longint dof_weight(int n);
    longint value = longint'(n);
    return (64'sd8192 * (value - 1) + value) / (2 * value);
  endfunction

  // Gain mantissa and shift from E' and N = LLR_SCALE x Q'
  function automatic void spec_gain(input longint unsigned energy, input longint unsigned n,
                                    output int mantissa, output int shift);
    logic [127:0] numerator;
    logic [127:0] denominator;
    logic [127:0] quotient;
    mantissa = 0;
    shift = 0;
    if (energy == 0) begin
      mantissa = 65535;
      return;
    end
    if (n == 0) return;
    for (int t = -17; t <= 61; t++) begin
      numerator   = t >= 0 ? 128'(n) << t : 128'(n);
      denominator = t >= 0 ? 128'(energy) : 128'(energy) << (-t);
      quotient    = numerator / denominator;
      if (quotient >= 128'd32768 && quotient <= 128'd65535) begin
        mantissa = int'(quotient);
        shift    = t + 2;
        return;
      end
    end
    mantissa = -1;
  endfunction

  typedef bit bit_queue_t[$];

  // Gold sequence c(0) to c(length - 1) after the offset of 1600
  function automatic bit_queue_t gold_sequence(int unsigned seed, int length);
    bit_queue_t x1;
    bit_queue_t x2;
    bit_queue_t bits;
    for (int i = 0; i < 31; i++) begin
      x1.push_back(i == 0);
      x2.push_back(seed[i]);
    end
    for (int i = 0; i < 1600 + length; i++) begin
      x1.push_back(x1[i+3] ^ x1[i]);
      x2.push_back(x2[i+3] ^ x2[i+2] ^ x2[i+1] ^ x2[i]);
    end
    for (int i = 0; i < length; i++) bits.push_back(x1[i+1600] ^ x2[i+1600]);
    return bits;
  endfunction

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // xorshift64 per component, so one stream does not shift another
  class tb_rng;
    local bit [63:0] state;

    function new(int unsigned seed, int unsigned stream);
      state = {seed, stream ^ 32'h9E37_79B9} ^ 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'h1;
      repeat (8) void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32];
    endfunction

    // Inclusive range
    function int range(int low, int high);
      int unsigned span;
      if (high <= low) return low;
      span = int'(high - low + 1);
      return low + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function int pick(int values[$]);
      return values[range(0, values.size()-1)];
    endfunction
  endclass

  // ==========================================================================
  // CORESET configuration
  // ==========================================================================

  class demod_cfg;
    logic [MAX_GROUPS-1:0] groups           = '0;
    int                    duration         = 1;
    int                    first_symbol     = 0;
    int                    extended_cp      = 0;
    int                    interleaved      = 0;
    int                    bundle_size      = 6;
    int                    interleaver_size = 2;
    int                    precoder_all     = 0;
    int                    antennas         = 1;
    int                    crb_offset       = 0;
    int                    slot             = 0;
    int                    dmrs_id          = 0;
    int                    shift            = 0;
    int                    window           = 1;
    int                    llr_scale        = 16;
    logic [          31:0] fallback         = '0;

    function demod_cfg copy();
      demod_cfg other = new();
      other.groups           = groups;
      other.duration         = duration;
      other.first_symbol     = first_symbol;
      other.extended_cp      = extended_cp;
      other.interleaved      = interleaved;
      other.bundle_size      = bundle_size;
      other.interleaver_size = interleaver_size;
      other.precoder_all     = precoder_all;
      other.antennas         = antennas;
      other.crb_offset       = crb_offset;
      other.slot             = slot;
      other.dmrs_id          = dmrs_id;
      other.shift            = shift;
      other.window           = window;
      other.llr_scale        = llr_scale;
      other.fallback         = fallback;
      return other;
    endfunction

    // ------------------------------------------------------------------------
    // Register words
    // ------------------------------------------------------------------------

    function logic [31:0] map_lo();
      return groups[31:0];
    endfunction

    function logic [31:0] map_hi();
      return 32'(groups[MAX_GROUPS-1:32]);
    endfunction

    function logic [31:0] coreset();
      return (32'(duration) & 32'h3) | ((32'(first_symbol) & 32'hF) << 4)
          | ((32'(extended_cp) & 32'h1) << 8) | ((32'(interleaved) & 32'h1) << 12)
          | ((32'(bundle_size) & 32'h7) << 16) | ((32'(interleaver_size) & 32'h7) << 20)
          | ((32'(precoder_all) & 32'h1) << 24) | ((32'(antennas) & 32'h7) << 28);
    endfunction

    function logic [31:0] position();
      return (32'(crb_offset) & 32'h1FF) | ((32'(slot) & 32'h3FF) << 16);
    endfunction

    function logic [31:0] scramble();
      return (32'(dmrs_id) & 32'hFFFF) | ((32'(shift) & 32'h3FF) << 16);
    endfunction

    function logic [31:0] demod();
      return (32'(window) & 32'h7) | ((32'(llr_scale) & 32'hFF) << 8);
    endfunction

    // ------------------------------------------------------------------------
    // Sizes
    // ------------------------------------------------------------------------

    function int group_count();
      return bit_count(groups);
    endfunction

    function int n_rb();
      return RBS_PER_GROUP * group_count();
    endfunction

    function int n_reg();
      return n_rb() * duration;
    endfunction

    function int n_cce();
      return group_count() * duration;
    endfunction

    function int beats();
      return 6 * n_rb() * duration * antennas;
    endfunction

    function int bundle_rbs();
      return (interleaved != 0 ? bundle_size : 6) / duration;
    endfunction

    function int n_bundles();
      return n_reg() / (interleaved != 0 ? bundle_size : 6);
    endfunction

    // Image beats for a level with a whole candidate
    function int image_beats();
      return (CCE_LLRS * n_cce() + OUT_LLRS - 1) / OUT_LLRS;
    endfunction

    // ------------------------------------------------------------------------
    // Legality
    // ------------------------------------------------------------------------

    function bit legal();
      int count = group_count();
      int symbols = extended_cp != 0 ? 12 : 14;
      if (count == 0 || count * duration > MAX_CCE) return 1'b0;
      if (duration < 1 || duration > 3) return 1'b0;
      if (first_symbol + duration > symbols) return 1'b0;
      if (antennas < 1 || antennas > MAX_ANTENNAS) return 1'b0;
      if (window != 1 && window != 3 && window != 5) return 1'b0;
      if (interleaved == 0) return bundle_size == 6;
      if (duration < 3 && bundle_size != 2 && bundle_size != 6) return 1'b0;
      if (duration == 3 && bundle_size != 3 && bundle_size != 6) return 1'b0;
      if (interleaver_size != 2 && interleaver_size != 3 && interleaver_size != 6) return 1'b0;
      if (n_reg() % (bundle_size * interleaver_size) != 0) return 1'b0;
      return shift <= MAX_SHIFT;
    endfunction

    // Degrees of freedom Q from the regions and windows alone
    function longint weight();
      int     runs                    [$];
      longint total = 0;
      int     half = (window - 1) / 2;
      if (precoder_all != 0) begin
        int run = 0;
        for (int g = 0; g <= MAX_GROUPS; g++) begin
          if (g < MAX_GROUPS && groups[g]) run += RBS_PER_GROUP;
          else if (run != 0) begin
            runs.push_back(run);
            run = 0;
          end
        end
      end else begin
        for (int b = 0; b < n_rb() / bundle_rbs(); b++) runs.push_back(bundle_rbs());
      end
      foreach (runs[i]) begin
        int pilots = RB_PILOTS * runs[i];
        for (int q = 0; q < pilots; q++) begin
          int low = q - half < 0 ? 0 : q - half;
          int high = q + half > pilots - 1 ? pilots - 1 : q + half;
          total += duration * dof_weight(duration * (high - low + 1));
        end
      end
      return total * antennas;
    endfunction

    // ------------------------------------------------------------------------
    // Random legal configuration
    // ------------------------------------------------------------------------

    function void random_map(tb_rng rng, int count);
      int order[$];
      groups = '0;
      case (rng.range(
          0, 2
      ))
        0: begin
          int first = rng.range(0, MAX_GROUPS - count);
          for (int g = first; g < first + count; g++) groups[g] = 1'b1;
        end
        1: begin
          for (int g = 0; g < MAX_GROUPS; g++) order.push_back(g);
          order.shuffle();
          for (int i = 0; i < count; i++) groups[order[i]] = 1'b1;
        end
        default: begin
          // Runs of one to four groups with gaps between them
          int g = rng.range(0, 3);
          int left = count;
          while (left > 0) begin
            int run = rng.range(1, left < 4 ? left : 4);
            if (g + run > MAX_GROUPS) g = 0;
            for (int i = 0; i < run; i++) begin
              if (!groups[g+i] && left > 0) begin
                groups[g+i] = 1'b1;
                left--;
              end
            end
            g += run + rng.range(1, 3);
            if (g >= MAX_GROUPS) g = 0;
          end
        end
      endcase
    endfunction

    // Mapping fields for the present size, non-interleaved when none fits
    function void random_mapping(tb_rng rng, int interleave_percent = 60);
      int choices[$];
      interleaved = 0;
      bundle_size = 6;
      interleaver_size = rng.range(0, 7);
      shift = rng.range(0, 1023);
      if (!rng.chance(interleave_percent)) return;
      begin
        int sizes  [$] = duration == 3 ? '{3, 6} : '{2, 6};
        int factors[$] = '{2, 3, 6};
        foreach (sizes[s]) begin
          foreach (factors[r]) begin
            if (n_reg() % (sizes[s] * factors[r]) == 0)
              choices.push_back(8 * sizes[s] + factors[r]);
          end
        end
      end
      if (choices.size() == 0) return;
      begin
        int choice = rng.pick(choices);
        interleaved = 1;
        bundle_size = choice / 8;
        interleaver_size = choice % 8;
        shift = rng.range(0, MAX_SHIFT);
      end
    endfunction

    function void random_legal(tb_rng rng, int max_cce = MAX_CCE);
      int count;
      duration = rng.range(1, 3);
      count = max_cce / duration;
      if (count > MAX_GROUPS) count = MAX_GROUPS;
      if (count < 1) begin
        duration = 1;
        count = 1;
      end
      random_map(rng, rng.chance(30) ? count : rng.range(1, count));
      extended_cp = rng.chance(15) ? 1 : 0;
      first_symbol = rng.range(0, (extended_cp != 0 ? 12 : 14) - duration);
      antennas = rng.range(1, MAX_ANTENNAS);
      window = rng.pick('{1, 3, 5});
      precoder_all = rng.chance(50) ? 1 : 0;
      crb_offset = rng.range(0, 511);
      slot = rng.range(0, 1023);
      dmrs_id = rng.range(0, 65535);
      llr_scale = rng.chance(4) ? 0 : rng.range(1, 255);
      fallback = rng.next();
      random_mapping(rng);
    endfunction

    function string text();
      return $sformatf(
          {
            "map %012h D %0d first %0d ecp %0d int %0d L_b %0d R %0d all %0d A %0d",
            " crb %0d slot %0d N_ID %0d shift %0d W %0d scale %0d fallback %0d"
          },
          groups,
          duration,
          first_symbol,
          extended_cp,
          interleaved,
          bundle_size,
          interleaver_size,
          precoder_all,
          antennas,
          crb_offset,
          slot,
          dmrs_id,
          shift,
          window,
          llr_scale,
          fallback
      );
    endfunction
  endclass

  // ==========================================================================
  // Load and image records
  // ==========================================================================

  class tb_load;
    string           name;
    demod_cfg        cfg;
    logic     [63:0] beats      [$];
    int              flags;
    longint          energy;
    longint          power;
    int              weight;
    int              pilots;
    int              gain;
    int              gain_shift;
    string           stimulus;

    function new(string label, demod_cfg configuration);
      name = label;
      cfg  = configuration;
    endfunction
  endclass

  class tb_packet;
    string                  name;
    int                     level;
    int                     cce_count;
    logic            [47:0] beats      [$];
    int                     position        = 0;
    int                     errors          = 0;
    logic            [31:0] slots           = '0;
    bit                     done;
    longint unsigned        first_edge;
    longint unsigned        done_edge;
  endclass

  // ==========================================================================
  // Scoreboard of the soft-bit stream
  // ==========================================================================

  // Expected packets in command order. A packet ends on the design's TLAST,
  // so one short or long packet does not shift the next.
  class tb_scoreboard;
    tb_packet expected       [$];
    tb_packet finished       [$];
    int       unexpected;
    int       packets_failed;

    function void add(tb_packet packet);
      expected.push_back(packet);
    endfunction

    function void take(logic [47:0] data, bit last, longint unsigned edge_value);
      tb_packet head;
      if (expected.size() == 0) begin
        unexpected++;
        if (unexpected <= 8)
          check(1'b0, $sformatf("output beat %012h last %0d with no image expected", data, last));
        return;
      end
      head = expected[0];
      if (head.position == 0) head.first_edge = edge_value;
      if (head.position < head.beats.size()) begin
        bit want_last = head.position == head.beats.size() - 1;
        if (data != head.beats[head.position] || last != want_last) begin
          head.errors++;
          for (int m = 0; m < OUT_LLRS; m++) begin
            if (data[LLR_W*m+:LLR_W] != head.beats[head.position][LLR_W*m+:LLR_W])
              head.slots[(OUT_LLRS*head.position+m)/CCE_LLRS] = 1'b1;
          end
          if (head.errors <= 4)
            check(1'b0, $sformatf(
                  "%s: beat %0d (CCE slot %0d) is %012h last %0d, model %012h last %0d",
                  head.name,
                  head.position,
                  OUT_LLRS * head.position / CCE_LLRS,
                  data,
                  last,
                  head.beats[head.position],
                  want_last
                  ));
        end
      end else begin
        head.errors++;
        if (head.errors <= 4)
          check(
              1'b0, $sformatf(
              "%s: beat %0d past the model's %0d beats", head.name, head.position, head.beats.size()
              ));
      end
      head.position++;
      if (last) finish(edge_value);
    endfunction

    function void finish(longint unsigned edge_value);
      tb_packet head = expected.pop_front();
      if (head.position != head.beats.size()) head.errors++;
      head.done = 1'b1;
      head.done_edge = edge_value;
      if (head.errors != 0) packets_failed++;
      // Differing slots split into candidates, zero slots and the padding
      begin
        int          whole = head.level * (head.cce_count / head.level);
        logic [32:0] all = {1'b0, head.slots};
        logic [32:0] candidates = all & ((33'd1 << whole) - 1);
        logic [32:0] zeros = all & ~((33'd1 << whole) - 1) & ((33'd1 << head.cce_count) - 1);
        check(head.errors == 0, $sformatf(
              {
                "%s: %0d beats ending in TLAST, model %0d, %0d differing",
                " (candidate slots %08h, zero slots %08h, padding %0d)"
              },
              head.name,
              head.position,
              head.beats.size(),
              head.errors,
              candidates[31:0],
              zeros[31:0],
              all[head.cce_count]
              ), 1'b1);
      end
      finished.push_back(head);
    endfunction

    // Packets not yet finished are dropped, returning how many
    function int flush();
      int count = expected.size();
      expected.delete();
      return count;
    endfunction

    function bit idle();
      return expected.size() == 0;
    endfunction
  endclass

  // ==========================================================================
  // APB4 driver
  // ==========================================================================

  class apb_driver;
    virtual tb_demod_if vif;
    tb_rng              rng;
    semaphore           lock;
    int                 idle_percent = 20;
    longint unsigned    last_edge;

    function new(virtual tb_demod_if ports, tb_rng random);
      vif  = ports;
      rng  = random;
      lock = new(1);
    endfunction

    task automatic idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    // One transfer. done is low when a reset cut it short. With
    // setup_in_reset the setup phase may fall in the last cycle of a reset.
    // last_edge is the edge that ends the access phase.
    task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                            output bit done, input bit setup_in_reset = 1'b0);
      lock.get();
      rdata = '0;
      err   = 1'b0;
      done  = 1'b0;

      // Setup, with pstrb random on reads because the slave ignores it there
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : rng.next();
      vif.pstrb   <= write ? strb : 4'(rng.next());
      vif.pprot   <= 3'(rng.next());
      @(posedge vif.clk);
      if (!vif.rst_n && !setup_in_reset) begin
        idle();
        lock.put();
        return;
      end

      // Access, with no wait state allowed
      vif.penable <= 1'b1;
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        idle();
        lock.put();
        return;
      end
      check(vif.pready, $sformatf("APB: pready high in the access phase at 0x%03h", addr), 1'b1);
      rdata     = vif.prdata;
      err       = vif.pslverr;
      done      = vif.pready;
      last_edge = vif.cycle;
      if (err)
        check(rdata == 0, $sformatf(
              "APB: prdata 0x%08h of a refused transfer at 0x%03h is zero", rdata, addr), 1'b1);
      idle();
      lock.put();

      if (rng.chance(idle_percent)) begin
        repeat (rng.range(1, 3)) @(posedge vif.clk);
      end
    endtask

    task automatic write(input logic [11:0] addr, input logic [31:0] data,
                         input bit expect_err = 1'b0, input string what = "",
                         input logic [3:0] strb = 4'b1111, input bit quiet = 1'b1);
      logic [31:0] rdata;
      bit err, done;
      string label = what == "" ? "" : {what, ": "};
      transfer(1'b1, addr, data, strb, rdata, err, done);
      check(done && err == expect_err, $sformatf(
            "%swrite 0x%03h = 0x%08h strb %b: pslverr %0d, expected %0d",
            label,
            addr,
            data,
            strb,
            err,
            expect_err
            ), quiet);
    endtask

    task automatic read(input logic [11:0] addr, input logic [31:0] expected,
                        input logic [31:0] mask = '1, input bit expect_err = 1'b0,
                        input string what = "", input bit quiet = 1'b1);
      logic [31:0] rdata;
      bit err, done;
      string label = what == "" ? "" : {what, ": "};
      transfer(1'b0, addr, '0, 4'b0000, rdata, err, done);
      check(done && err == expect_err && ((rdata & mask) == (expected & mask)), $sformatf(
            "%sread 0x%03h = 0x%08h (mask %08h), expected 0x%08h, pslverr %0d/%0d",
            label,
            addr,
            rdata,
            mask,
            expected,
            err,
            expect_err
            ), quiet);
    endtask

    task automatic read_value(input logic [11:0] addr, output logic [31:0] data);
      bit err, done;
      transfer(1'b0, addr, '0, 4'b0000, data, err, done);
      check(done && !err, $sformatf("read 0x%03h without pslverr", addr), 1'b1);
    endtask
  endclass

  // ==========================================================================
  // Resource element stream source
  // ==========================================================================

  class stream_source;
    virtual tb_demod_if vif;
    tb_rng              rng;
    int                 gap_percent        = 0;
    int                 gap_max            = 4;
    int                 pause_at           = -1;
    int                 pause_cycles;
    bit                 survive_reset;
    bit                 paused;
    int                 paused_at;
    bit                 resume;
    longint unsigned    resume_at;
    bit                 active;
    bit                 aborted;
    int                 taken;
    longint unsigned    first_edge;
    longint unsigned    last_edge;
    longint unsigned    edges         [$];

    function new(virtual tb_demod_if ports, tb_rng random);
      vif = ports;
      rng = random;
    endfunction

    task automatic idle();
      vif.s_axis_tvalid <= 1'b0;
      vif.s_axis_tlast  <= 1'b0;
      vif.s_axis_tdata  <= '0;
    endtask

    // TLAST on the last beat of the list
    static function void last_only(int count, output bit lasts[$]);
      lasts.delete();
      for (int i = 0; i < count; i++) lasts.push_back(i == count - 1);
    endfunction

    // send in a thread of its own, active from this call on
    task automatic launch(input logic [63:0] data[$], input bit lasts[$]);
      active = 1'b1;
      taken  = 0;
      fork
        send(data, lasts);
      join_none
    endtask

    // Offers the beats in order until all are taken or a reset comes. Gaps
    // and pauses hold TVALID low between beats, never under a waiting beat.
    task automatic send(input logic [63:0] data[$], input bit lasts[$]);
      active  = 1'b1;
      aborted = 1'b0;
      resume  = 1'b0;
      taken   = 0;
      edges.delete();
      for (int beat = 0; beat < data.size(); beat++) begin
        bit took = 1'b0;

        // Gap
        if (beat > 0 && gap_percent > 0 && rng.chance(gap_percent)) begin
          int gap = rng.range(1, gap_max);
          idle();
          for (int i = 0; i < gap && !aborted; i++) begin
            @(posedge vif.clk);
            if (!vif.rst_n && !survive_reset) aborted = 1'b1;
          end
        end
        if (beat == pause_at && !aborted) begin
          idle();
          paused    = 1'b1;
          paused_at = beat;
          // With resume_at set, TVALID rises in the interval of that label
          for (int i = 0; i < pause_cycles && !resume && !aborted; i++) begin
            if (resume_at != 0 && vif.cycle + 1 >= resume_at) break;
            @(posedge vif.clk);
            if (!vif.rst_n && !survive_reset) aborted = 1'b1;
          end
          paused = 1'b0;
        end
        if (aborted) break;

        // Beat
        vif.s_axis_tvalid <= 1'b1;
        vif.s_axis_tdata  <= data[beat];
        vif.s_axis_tlast  <= lasts[beat];
        forever begin
          @(posedge vif.clk);
          if (!vif.rst_n && !survive_reset) begin
            aborted = 1'b1;
            break;
          end
          if (vif.rst_n && vif.s_axis_tready) begin
            took = 1'b1;
            break;
          end
        end
        if (!took) break;
        if (taken == 0) first_edge = vif.cycle;
        taken++;
        last_edge = vif.cycle;
        edges.push_back(vif.cycle);
      end
      idle();
      pause_at  = -1;
      resume_at = 0;
      active    = 1'b0;
    endtask
  endclass

  // ==========================================================================
  // Soft-bit stream sink
  // ==========================================================================

  class stream_sink;
    virtual tb_demod_if vif;
    tb_rng              rng;
    tb_scoreboard       board;
    int                 ready_percent     = 100;
    int                 holdoff_percent   = 0;
    int                 holdoff_min       = 20;
    int                 holdoff_max       = 200;
    bit                 hold;
    // Beats that may be taken in all (-1 for no limit), and the first
    // label in which TREADY may be high
    longint             allow             = -1;
    longint unsigned    release_at;
    longint             taken;
    int                 stability_errors;
    int                 tlast_errors;
    longint unsigned    valid_edges;

    function new(virtual tb_demod_if ports, tb_rng random, tb_scoreboard scoreboard);
      vif   = ports;
      rng   = random;
      board = scoreboard;
    endfunction

    task automatic run();
      bit          pending = 1'b0;
      logic [47:0] pending_data;
      bit          pending_last;
      int          holdoff = 0;
      bit          ready;
      vif.m_axis_tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          pending = 1'b0;
        end else begin
          if (vif.m_axis_tvalid) valid_edges++;

          // TLAST only with TVALID
          if (!vif.m_axis_tvalid && vif.m_axis_tlast) begin
            tlast_errors++;
            if (tlast_errors <= 4)
              check(1'b0, "output stream: m_axis_tlast high without m_axis_tvalid");
          end

          // A waiting beat holds until taken
          if (pending) begin
            if (!vif.m_axis_tvalid || vif.m_axis_tdata != pending_data
                || vif.m_axis_tlast != pending_last) begin
              stability_errors++;
              if (stability_errors <= 4)
                check(1'b0, $sformatf(
                      "output stream: waiting beat %012h last %0d became valid %0d %012h last %0d",
                      pending_data,
                      pending_last,
                      vif.m_axis_tvalid,
                      vif.m_axis_tdata,
                      vif.m_axis_tlast
                      ));
            end
          end
          if (vif.m_axis_tvalid && vif.m_axis_tready) begin
            taken++;
            board.take(vif.m_axis_tdata, vif.m_axis_tlast, vif.cycle);
            pending = 1'b0;
          end else begin
            pending      = vif.m_axis_tvalid;
            pending_data = vif.m_axis_tdata;
            pending_last = vif.m_axis_tlast;
          end
        end

        // Next ready, also during reset
        if (holdoff > 0) holdoff--;
        else if (holdoff_percent > 0 && rng.chance(holdoff_percent))
          holdoff = rng.range(holdoff_min, holdoff_max);
        ready = !hold && holdoff == 0 && rng.chance(ready_percent);
        if (allow >= 0 && taken >= allow) ready = 1'b0;
        if (vif.cycle + 1 < release_at) ready = 1'b0;
        vif.m_axis_tready <= ready;
      end
    endtask
  endclass

  // ==========================================================================
  // Environment
  // ==========================================================================

  class tb_env;
    virtual tb_demod_if       vif;
    tb_rng                    rng;
    tb_rng                    apb_rng;
    tb_rng                    source_rng;
    tb_rng                    sink_rng;
    apb_driver                apb;
    stream_source             source;
    stream_sink               sink;
    tb_scoreboard             board;

    // Port monitors
    int                       reset_violations;
    int                       irq_violations;
    int                       irq_cause_violations;
    int                       ready_violations;
    longint unsigned          ready_edges          [$];
    longint unsigned          irq_rises            [$];
    longint unsigned          closed_since;
    bit                       closed                    = 1'b1;

    // Bench copies of what was written
    logic               [6:0] irq_enable;
    longint unsigned          irq_enable_edge;
    int                       image_id;

    // Last START and the command edges
    longint unsigned          start_edge;
    longint unsigned          command_edge;

    // Watchdog
    longint unsigned          deadline                  = 2_000_000;
    string                    waiting_for               = "the test to begin";
    string                    test_name;

    // Packets ended when IMAGE_DONE was last cleared
    int                       packets_cleared;

    // Loads run and stimulus counter
    int                       loads_run;
    int                       images_run;
    int                       stimulus_count;

    function new(virtual tb_demod_if ports, int seed);
      vif        = ports;
      rng        = new(seed, 1);
      apb_rng    = new(seed, 2);
      source_rng = new(seed, 3);
      sink_rng   = new(seed, 4);
      board      = new();
      apb        = new(vif, apb_rng);
      source     = new(vif, source_rng);
      sink       = new(vif, sink_rng, board);
    endfunction

    // ------------------------------------------------------------------------
    // Monitors
    // ------------------------------------------------------------------------

    task automatic start_threads();
      fork
        sink.run();
        monitor();
      join_none
    endtask

    // In reset no port may complete a transfer and irq is low. In every
    // cycle irq is the OR of the causes set and enabled in the cycle before,
    // or zero when that cycle was in reset, and out of reset it stays low
    // while every cause has been disabled for two cycles. The edges with
    // s_axis_tready high are kept and judged at the next START, because a
    // load opens in the START's access phase, which the driver reports a few
    // cycles later.
    task automatic monitor();
      bit                    irq_before = 1'b0;
      bit                    irq_due = 1'b0;
      logic [IRQ_CAUSES-1:0] status_before = '0;
      logic [IRQ_CAUSES-1:0] enable_before = '0;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && vif.irq && !irq_before) irq_rises.push_back(vif.cycle);
        irq_before = vif.rst_n && vif.irq;

        // Registered irq
        if (vif.irq !== (vif.rst_n && irq_due)) begin
          irq_cause_violations++;
          if (irq_cause_violations <= 4)
            check(1'b0, $sformatf(
                  {
                    "cycle %0d: irq %0d, expected %0d from IRQ_STATUS %02h and IRQ_ENABLE %02h",
                    " of the cycle before (now %02h and %02h, rst_n %0d)"
                  },
                  vif.cycle,
                  vif.irq,
                  vif.rst_n && irq_due,
                  status_before,
                  enable_before,
                  vif.irq_status,
                  vif.irq_enable,
                  vif.rst_n
                  ));
        end
        irq_due       = vif.rst_n && (vif.irq_status & vif.irq_enable) != 0;
        status_before = vif.irq_status;
        enable_before = vif.irq_enable;

        if (!vif.rst_n) begin
          if (vif.pready || vif.s_axis_tready || vif.m_axis_tvalid || vif.irq) begin
            reset_violations++;
            if (reset_violations <= 4)
              check(1'b0, $sformatf(
                    "in reset: pready %0d s_axis_tready %0d m_axis_tvalid %0d irq %0d, all must be low",
                    vif.pready,
                    vif.s_axis_tready,
                    vif.m_axis_tvalid,
                    vif.irq
                    ));
          end
        end else begin
          if (vif.s_axis_tready) ready_edges.push_back(vif.cycle);
          if (irq_enable == 0 && vif.cycle > irq_enable_edge + 2 && vif.irq) begin
            irq_violations++;
            if (irq_violations <= 4) check(1'b0, "irq high with every cause disabled");
          end
        end
      end
    endtask

    // First edge after the one given on which irq is seen rising, waiting
    // up to the number of cycles given; zero when there is none.
    task automatic irq_rise_after(input longint unsigned edge_value, input int cycles,
                                  output longint unsigned rise);
      rise = 0;
      for (int i = 0; i <= cycles && rise == 0; i++) begin
        foreach (irq_rises[k]) if (rise == 0 && irq_rises[k] > edge_value) rise = irq_rises[k];
        if (rise == 0) @(posedge vif.clk);
      end
    endtask

    // The input closes after the edge given, as after a load's last beat
    function void close_input(longint unsigned edge_value);
      closed       = 1'b1;
      closed_since = edge_value;
    endfunction

    // No s_axis_tready from the close up to the edge given
    function void check_closed(longint unsigned last, string what);
      int high;
      if (!closed) return;
      high = ready_count(closed_since + 1, last);
      if (high != 0) ready_violations++;
      check(high == 0, $sformatf(
            "%s: s_axis_tready low from edge %0d to %0d with no load open (%0d high)",
            what,
            closed_since + 1,
            last,
            high
            ), 1'b1);
    endfunction

    function void open_input();
      closed = 1'b0;
      ready_edges.delete();
    endfunction

    function int ready_count(longint unsigned first, longint unsigned last);
      int count = 0;
      foreach (ready_edges[i]) if (ready_edges[i] >= first && ready_edges[i] <= last) count++;
      return count;
    endfunction

    task automatic wait_cycles(int cycles);
      repeat (cycles) @(posedge vif.clk);
    endtask

    // ------------------------------------------------------------------------
    // Reset
    // ------------------------------------------------------------------------

    // Returns on the edge after which rst_n is high again. Packets in flight
    // are lost and the bench copies go back to reset values.
    task automatic reset(int cycles);
      vif.rst_n <= 1'b0;
      repeat (cycles) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      void'(board.flush());
      packets_cleared = board.finished.size();
      irq_enable = '0;
      irq_enable_edge = vif.cycle;
      image_id = 0;
      close_input(vif.cycle);
    endtask

    task automatic initial_reset();
      apb.idle();
      source.idle();
      reset(8);
      wait_cycles(2);
    endtask

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    task automatic status(output logic [31:0] value);
      apb.read_value(ADDR_STATUS, value);
    endtask

    task automatic irq_status(output logic [31:0] value);
      apb.read_value(ADDR_IRQ_STATUS, value);
    endtask

    task automatic clear_irq(logic [31:0] bits = IRQ_ALL);
      apb.write(ADDR_IRQ_STATUS, bits);
      if (bits[IRQ_IMAGE_DONE]) packets_cleared = board.finished.size();
    endtask

    task automatic set_irq_enable(logic [6:0] bits);
      apb.write(ADDR_IRQ_ENABLE, 32'(bits));
      irq_enable = bits;
      irq_enable_edge = apb.last_edge;
    endtask

    // IRQ_STATUS bits in set must be one and those in clear zero
    task automatic expect_irq(logic [31:0] set, logic [31:0] clear, string what);
      logic [31:0] value;
      irq_status(value);
      check((value & set) == set && (value & clear) == 0, $sformatf(
            "%s: IRQ_STATUS %02h has %02h set and %02h clear", what, value, set, clear));
    endtask

    // irq against IRQ_STATUS and IRQ_ENABLE, judged only when two reads of
    // IRQ_STATUS agree, because an event between them moves both.
    task automatic check_irq(string what);
      logic [31:0] first;
      logic [31:0] second;
      logic [31:0] enable;
      bit          level;
      apb.read_value(ADDR_IRQ_ENABLE, enable);
      check(enable[6:0] == irq_enable, $sformatf(
            "%s: IRQ_ENABLE reads %02h as written", what, enable), 1'b1);
      irq_status(first);
      wait_cycles(2);
      level = vif.irq;
      irq_status(second);
      if (first == second)
        check(level == ((first[6:0] & irq_enable) != 0), $sformatf(
              "%s: irq %0d with IRQ_STATUS %02h and IRQ_ENABLE %02h", what, level, first, irq_enable
              ), 1'b1);
    endtask

    task automatic write_config(demod_cfg cfg);
      apb.write(ADDR_MAP_LO, cfg.map_lo());
      apb.write(ADDR_MAP_HI, cfg.map_hi());
      apb.write(ADDR_CORESET, cfg.coreset());
      apb.write(ADDR_POSITION, cfg.position());
      apb.write(ADDR_SCRAMBLE, cfg.scramble());
      apb.write(ADDR_DEMOD, cfg.demod());
      apb.write(ADDR_FALLBACK, cfg.fallback);
    endtask

    // START, keeping the edge of its access phase. An accepted START opens
    // the input, after a check that it stayed closed up to this edge.
    task automatic start(bit expect_err, string what);
      apb.write(ADDR_CTRL, 32'(1 << CTRL_START), expect_err, what);
      if (expect_err) return;
      start_edge = apb.last_edge;
      check_closed(start_edge, what);
      open_input();
    endtask

    task automatic abort(string what);
      apb.write(ADDR_CTRL, 32'(1 << CTRL_ABORT), 1'b0, what);
    endtask

    // Image command, with IMAGE_ID written when it changes
    task automatic command(int level, int rnti, int n_id, bit expect_err, string what);
      if (n_id != image_id || rng.chance(10)) begin
        apb.write(ADDR_IMAGE_ID, 32'(n_id));
        image_id = n_id;
      end
      apb.write(ADDR_IMAGE_CMD, command_word(level, rnti), expect_err, what);
      command_edge = apb.last_edge;
    endtask

    // ------------------------------------------------------------------------
    // Model
    // ------------------------------------------------------------------------

    // The model's view of START, held against the bench's own rules
    function bit model_configure(demod_cfg cfg, string what);
      int refused = hfs_demod_configure(
          int'(cfg.map_lo()),
          int'(cfg.map_hi()),
          int'(cfg.coreset()),
          int'(cfg.position()),
          int'(cfg.scramble()),
          int'(cfg.demod()),
          int'(cfg.fallback)
      );
      check((refused == 0) == cfg.legal(), $sformatf(
            "%s: model %s the configuration, section 10.1 %s it (%s)",
            what,
            refused == 0 ? "accepts" : "refuses",
            cfg.legal() ? "accepts" : "refuses",
            cfg.text()
            ), 1'b1);
      if (refused == 0)
        check(hfs_demod_beats() == cfg.beats() && hfs_demod_cce_count() == cfg.n_cce(), $sformatf(
              "%s: model B %0d N_CCE %0d, bench %0d %0d",
              what,
              hfs_demod_beats(),
              hfs_demod_cce_count(),
              cfg.beats(),
              cfg.n_cce()
              ), 1'b1);
      return refused != 0;
    endfunction

    // Model stimulus for the configured shadow
    function void model_stimulus(tb_load load, int snr_centi_db, int channel, int amplitude);
      int seed = int'(rng.next() & 32'h7FFF_FFFF);
      hfs_demod_make_load(seed, snr_centi_db, channel, amplitude);
      load.beats.delete();
      for (int i = 0; i < hfs_demod_stim_count(); i++) load.beats.push_back(hfs_demod_stim_beat(i));
      load.stimulus = $sformatf(
          "seed %0d SNR %0.2f dB channel %0d amplitude %0d",
          seed,
          real'(snr_centi_db) / 100.0,
          channel,
          amplitude
      );
      check(
          load.beats.size() == load.cfg.beats(), $sformatf(
          "%s: model stimulus has %0d beats, B %0d", load.name, load.beats.size(), load.cfg.beats()
          ), 1'b1);
    endfunction

    // Runs the load in the model, after model_configure
    function void model_finish(tb_load load);
      longint energy;
      longint power;
      int     weight;
      int     pilots;
      int     gain;
      int     gain_shift;
      foreach (load.beats[i]) hfs_demod_put_beat(load.beats[i]);
      load.flags = hfs_demod_finish();
      check(load.flags >= 0, $sformatf("%s: model takes the %0d beats", load.name, load.beats.size()
            ), 1'b1);
      hfs_demod_measurements(energy, weight, power, pilots, gain, gain_shift);
      load.energy     = energy;
      load.weight     = weight;
      load.power      = power;
      load.pilots     = pilots;
      load.gain       = gain;
      load.gain_shift = gain_shift;
      check_model_store(load);
    endfunction

    // ------------------------------------------------------------------------
    // Load side of the algorithm, written afresh
    // ------------------------------------------------------------------------

    // Received part of antenna a, CORESET RB n, symbol l and subcarrier k
    static function int received(tb_load load, int a, int n, int l, int k, bit quadrature);
      int          group = (n * load.cfg.duration + l) * load.cfg.antennas + a;
      logic [63:0] beat = load.beats[6*group+k/2];
      logic [31:0] re = beat[32*(k%2)+:32];
      return quadrature ? int'($signed(re[31:16])) : int'($signed(re[15:0]));
    endfunction

    // Smoothed channel estimates, store rows, exponents, E and P from the
    // beats, held against the model's own
    function void check_model_store(tb_load load);
      demod_cfg   cfg = load.cfg;
      int         rbs = cfg.n_rb();
      int         half = (cfg.window - 1) / 2;
      int         crb                         [           $];
      int         group_of                    [           $];
      int         first                       [           $];
      int         last                        [           $];
      bit_queue_t pilots                      [           3];
      int         sign_a                      [      MAX_RB] [     3][3];
      int         sign_b                      [      MAX_RB] [     3][3];
      int         sum_i                       [MAX_ANTENNAS] [MAX_RB][3];
      int         sum_q                       [MAX_ANTENNAS] [MAX_RB][3];
      int         est_i                       [MAX_ANTENNAS] [MAX_RB][3];
      int         est_q                       [MAX_ANTENNAS] [MAX_RB][3];
      longint     energy = 0;
      longint     power = 0;
      int         rows_wrong = 0;
      int         first_wrong = -1;

      // CRB of each CORESET RB and the regions it falls in
      for (int g = 0; g < MAX_GROUPS; g++) begin
        if (!cfg.groups[g]) continue;
        for (int j = 0; j < RBS_PER_GROUP; j++) begin
          crb.push_back(cfg.crb_offset + RBS_PER_GROUP * g + j);
          group_of.push_back(g);
        end
      end
      for (int n = 0; n < rbs; n++) begin
        bit starts;
        if (cfg.precoder_all != 0) starts = n == 0 || group_of[n] > group_of[n-1] + 1;
        else starts = n % cfg.bundle_rbs() == 0;
        first.push_back(starts ? n : first[n-1]);
      end
      for (int n = rbs - 1; n >= 0; n--) begin
        bit ends;
        if (cfg.precoder_all != 0) ends = n == rbs - 1 || group_of[n+1] > group_of[n] + 1;
        else ends = n % cfg.bundle_rbs() == cfg.bundle_rbs() - 1;
        last.push_front(ends ? n : last[0]);
      end

      // Pilot signs of each CORESET symbol
      for (int l = 0; l < cfg.duration; l++) begin
        longint symbols = cfg.extended_cp != 0 ? 12 : 14;
        int offset = cfg.first_symbol + l + 1;
        longint slot_symbol = symbols * cfg.slot + longint'(offset);
        longint seed = ((longint'(1) << 17) * slot_symbol * (2 * longint'(cfg.dmrs_id) + 1)
            + 2 * longint'(cfg.dmrs_id)) % (longint'(1) << 31);
        pilots[l] = gold_sequence(int'(seed), 6 * crb[rbs-1] + 6);
        for (int n = 0; n < rbs; n++) begin
          for (int p = 0; p < RB_PILOTS; p++) begin
            int m = 3 * crb[n] + p;
            sign_a[n][l][p] = 1 - 2 * int'(pilots[l][2*m]);
            sign_b[n][l][p] = 1 - 2 * int'(pilots[l][2*m+1]);
          end
        end
      end

      // LS estimates summed over the symbols
      for (int a = 0; a < cfg.antennas; a++) begin
        for (int n = 0; n < rbs; n++) begin
          for (int p = 0; p < RB_PILOTS; p++) begin
            sum_i[a][n][p] = 0;
            sum_q[a][n][p] = 0;
            for (int l = 0; l < cfg.duration; l++) begin
              int y_i = received(load, a, n, l, 4 * p + 1, 1'b0);
              int y_q = received(load, a, n, l, 4 * p + 1, 1'b1);
              sum_i[a][n][p] += sign_a[n][l][p] * y_i + sign_b[n][l][p] * y_q;
              sum_q[a][n][p] += sign_a[n][l][p] * y_q - sign_b[n][l][p] * y_i;
            end
          end
        end
      end

      // Smoothing over each region, residual energy and pilot power
      for (int a = 0; a < cfg.antennas; a++) begin
        for (int n = 0; n < rbs; n++) begin
          for (int p = 0; p < RB_PILOTS; p++) begin
            int     q = RB_PILOTS * (n - first[n]) + p;
            int     top = RB_PILOTS * (last[n] - first[n] + 1) - 1;
            int     low = q - half < 0 ? 0 : q - half;
            int     high = q + half > top ? top : q + half;
            int     count = cfg.duration * (high - low + 1);
            longint reciprocal = (longint'(131072) + longint'(count)) / longint'(2 * count);
            longint window_i = 0;
            longint window_q = 0;
            for (int w = low; w <= high; w++) begin
              window_i += longint'(sum_i[a][first[n]+w/RB_PILOTS][w%RB_PILOTS]);
              window_q += longint'(sum_q[a][first[n]+w/RB_PILOTS][w%RB_PILOTS]);
            end
            est_i[a][n][p] = int'((window_i * reciprocal + 32768) >>> 16);
            est_q[a][n][p] = int'((window_q * reciprocal + 32768) >>> 16);
            power += longint'(est_i[a][n][p]) * est_i[a][n][p]
                + longint'(est_q[a][n][p]) * est_q[a][n][p];
            for (int l = 0; l < cfg.duration; l++) begin
              int     y_i = received(load, a, n, l, 4 * p + 1, 1'b0);
              int     y_q = received(load, a, n, l, 4 * p + 1, 1'b1);
              int     residual_i = sign_a[n][l][p] * y_i + sign_b[n][l][p] * y_q - est_i[a][n][p];
              int     residual_q = sign_a[n][l][p] * y_q - sign_b[n][l][p] * y_i - est_q[a][n][p];
              longint d_i = longint'(residual_i);
              longint d_q = longint'(residual_q);
              energy += d_i * d_i + d_q * d_q;
            end
          end
        end
      end
      check(energy == load.energy && power == load.power, $sformatf(
            "%s: model E %0d P %0d, the bench's own estimator %0d %0d",
            load.name,
            load.energy,
            load.power,
            energy,
            power
            ), 1'b1);

      // Combined data REs, exponents and mantissas of every REG
      for (int n = 0; n < rbs; n++) begin
        for (int l = 0; l < cfg.duration; l++) begin
          longint parts                      [2*REG_DATA_RES];
          int     row = n * cfg.duration + l;
          int     exponent = 15;
          bit     wrong = 1'b0;
          int     index = 0;
          for (int k = 0; k < RB_SUBCARRIERS; k++) begin
            longint z_i = 0;
            longint z_q = 0;
            if (k % 4 == 1) continue;
            for (int a = 0; a < cfg.antennas; a++) begin
              int h_i = interpolate(est_i[a], n, k, first[n], last[n]);
              int h_q = interpolate(est_q[a], n, k, first[n], last[n]);
              int y_i = received(load, a, n, l, k, 1'b0);
              int y_q = received(load, a, n, l, k, 1'b1);
              z_i += longint'(h_i) * y_i + longint'(h_q) * y_q;
              z_q += longint'(h_i) * y_q - longint'(h_q) * y_i;
            end
            parts[2*index]   = z_i;
            parts[2*index+1] = z_q;
            index++;
          end
          for (int x = 15; x >= 0; x--) begin
            bit fits = 1'b1;
            foreach (parts[i]) begin
              longint magnitude = parts[i] < 0 ? -parts[i] : parts[i];
              if ((magnitude >> (12 + x)) > 63) fits = 1'b0;
            end
            if (fits) exponent = x;
          end
          if (hfs_demod_exponent(row) != exponent) wrong = 1'b1;
          foreach (parts[i]) begin
            longint magnitude = parts[i] < 0 ? -parts[i] : parts[i];
            longint kept = magnitude >> (12 + exponent);
            int     mantissa = int'(kept > 63 ? 63 : kept);
            if (parts[i] < 0) mantissa = -mantissa;
            if (hfs_demod_mantissa(row, i / 2, i % 2) != mantissa) wrong = 1'b1;
          end
          if (wrong) begin
            rows_wrong++;
            if (first_wrong < 0) first_wrong = row;
          end
        end
      end
      check(rows_wrong == 0, $sformatf(
            "%s: model store equals the bench's own estimator and combiner (%0d of %0d REGs differ, first %0d)",
            load.name,
            rows_wrong,
            cfg.n_reg(),
            first_wrong
            ), 1'b1);
    endfunction

    // Channel estimate of data subcarrier k from the smoothed pilots
    static function int interpolate(int estimate[MAX_RB][3], int n, int k, int first, int last);
      int p0 = estimate[n][0];
      int p1 = estimate[n][1];
      int p2 = estimate[n][2];
      case (k)
        0:       return n > first ? (estimate[n-1][2] + 3 * p0 + 2) >>> 2 : p0;
        2:       return (3 * p0 + p1 + 2) >>> 2;
        3:       return (2 * p0 + 2 * p1 + 2) >>> 2;
        4:       return (p0 + 3 * p1 + 2) >>> 2;
        6:       return (3 * p1 + p2 + 2) >>> 2;
        7:       return (2 * p1 + 2 * p2 + 2) >>> 2;
        8:       return (p1 + 3 * p2 + 2) >>> 2;
        10:      return n < last ? (3 * p2 + estimate[n+1][0] + 2) >>> 2 : p2;
        default: return n < last ? (2 * p2 + 2 * estimate[n+1][0] + 2) >>> 2 : p2;
      endcase
    endfunction

    // Random legal load with model stimulus, ready in the model
    function tb_load random_load(string name, demod_cfg cfg = null);
      tb_load load;
      int     snr;
      if (cfg == null) begin
        cfg = new();
        cfg.random_legal(rng);
      end
      load = new(name, cfg);
      void'(model_configure(cfg, name));
      snr = rng.chance(10) ? 10000 : rng.range(-300, 3000);
      model_stimulus(load, snr, rng.range(0, 2), rng.range(300, 12000));
      model_finish(load);
      return load;
    endfunction

    // Load of the bench's own beats, ready in the model
    function tb_load beats_load(string name, demod_cfg cfg, logic [63:0] beats[$]);
      tb_load load = new(name, cfg);
      void'(model_configure(cfg, name));
      load.beats = beats;
      load.stimulus = "bench beats";
      model_finish(load);
      return load;
    endfunction

    // Packet of the finished load in the model, or null when it has none
    function tb_packet model_image(string name, int level, int rnti, int n_id);
      tb_packet packet;
      int       count = hfs_demod_image(level, rnti, n_id);
      if (count < 0) return null;
      packet           = new();
      packet.name      = $sformatf("%s L %0d RNTI %04h N_ID %0d", name, level, rnti, n_id);
      packet.level     = level;
      packet.cce_count = hfs_demod_cce_count();
      for (int i = 0; i < count; i++) packet.beats.push_back(48'(hfs_demod_image_beat(i)));
      return packet;
    endfunction

    // Image from the model's store rows and exponents by the bench's own LLR,
    // owner, order and scrambling rules, so an image fault can be placed on
    // the store side or the image side of the model.
    function tb_packet reference_image(tb_load load, int level, int rnti, int n_id);
      demod_cfg    cfg = load.cfg;
      tb_packet    packet = new();
      int          size = cfg.interleaved != 0 ? cfg.bundle_size : 6;
      int          factor = cfg.interleaver_size;
      int          bundles = cfg.n_reg() / size;
      int          owner                                              [MAX_BUNDLES];
      int          llrs                                               [          $];
      bit_queue_t  scramble;
      int unsigned seed = (int'(rnti) * 65536 + n_id) & 32'h7FFF_FFFF;
      int          length = CCE_LLRS * level;

      // Bundle owners
      for (int x = 0; x < bundles; x++) begin
        int f = x;
        if (cfg.interleaved != 0) begin
          int columns = cfg.n_reg() / (size * factor);
          f = ((x % factor) * columns + x / factor + cfg.shift) % bundles;
        end
        owner[f] = x * size / 6;
      end

      scramble = gold_sequence(seed, length);

      for (int i = 0; i < OUT_LLRS * cfg.image_beats(); i++) llrs.push_back(0);
      for (int c = 0; c < cfg.n_cce() / level; c++) begin
        int i = 0;
        for (int l = 0; l < cfg.duration; l++) begin
          for (int b = 0; b < bundles; b++) begin
            if (owner[b] < c * level || owner[b] >= (c + 1) * level) continue;
            for (int n = b * size / cfg.duration; n < (b + 1) * size / cfg.duration; n++) begin
              int row = n * cfg.duration + l;
              int exponent = hfs_demod_exponent(row);
              for (int k = 0; k < REG_DATA_RES; k++) begin
                for (int part = 0; part < 2; part++) begin
                  int llr = llr_of(
                      hfs_demod_mantissa(row, k, part), load.gain, load.gain_shift, exponent
                  );
                  llrs[length*c+i] = scramble[i] ? -llr : llr;
                  i++;
                end
              end
            end
          end
        end
      end

      packet.name  = $sformatf("%s L %0d RNTI %04h N_ID %0d", load.name, level, rnti, n_id);
      packet.level = level;
      for (int b = 0; b < cfg.image_beats(); b++) begin
        logic [47:0] beat = '0;
        for (int m = 0; m < OUT_LLRS; m++) beat[LLR_W*m+:LLR_W] = LLR_W'(llrs[OUT_LLRS*b+m]);
        packet.beats.push_back(beat);
      end
      return packet;
    endfunction

    // LLR of one mantissa
    static function int llr_of(int mantissa, int gain, int gain_shift, int exponent);
      longint product = longint'(mantissa) * gain;
      int     shift = gain_shift - exponent;
      longint value;
      if (shift <= 0) value = product <<< (-shift);
      else begin
        longint magnitude = product < 0 ? -product : product;
        value = (magnitude + (longint'(1) <<< (shift - 1))) >>> shift;
        if (product < 0) value = -value;
      end
      if (value > longint'(LLR_MAX)) value = longint'(LLR_MAX);
      if (value < -longint'(LLR_MAX)) value = -longint'(LLR_MAX);
      return int'(value);
    endfunction

    function void check_reference(tb_load load, tb_packet packet, int rnti, int n_id);
      tb_packet own = reference_image(load, packet.level, rnti, n_id);
      int       differ = 0;
      int       first = -1;
      foreach (packet.beats[b]) begin
        if (packet.beats[b] != own.beats[b]) begin
          differ++;
          if (first < 0) first = b;
        end
      end
      check(differ == 0, $sformatf(
            "%s: model image equals the bench's from the model's store (%0d beats differ, first %0d)",
            packet.name,
            differ,
            first
            ), 1'b1);
    endfunction

    // Slots past the last whole candidate and the padding are zero, which
    // holds whatever the model computes for the candidates
    function void check_zero_tail(tb_packet packet, int cce_count);
      int first = CCE_LLRS * packet.level * (cce_count / packet.level);
      int nonzero = 0;
      for (int llr = first; llr < OUT_LLRS * packet.beats.size(); llr++)
      if (packet.beats[llr/OUT_LLRS][LLR_W*(llr%OUT_LLRS)+:LLR_W] != 0) nonzero++;
      check(nonzero == 0, $sformatf(
            "%s: model LLRs from %0d to the end of the packet are zero (%0d are not)",
            packet.name,
            first,
            nonzero
            ), 1'b1);
    endfunction

    // ------------------------------------------------------------------------
    // Load flow
    // ------------------------------------------------------------------------

    // Programs the load, starts it and streams it. With early set the first
    // beat is offered before START, and must not be taken before it.
    task automatic begin_load(tb_load load, bit early = 1'b0);
      bit lasts[$];
      stream_source::last_only(load.beats.size(), lasts);
      write_config(load.cfg);
      if (early) begin
        source.launch(load.beats, lasts);
        wait_cycles(rng.range(1, 6));
      end
      start(1'b0, {load.name, ": START"});
      if (!early) begin
        source.launch(load.beats, lasts);
      end
      loads_run++;
      check_started(load);
    endtask

    // An accepted START sets LOADING and CCE_COUNT and clears READY
    task automatic check_started(tb_load load);
      logic [31:0] value;
      status(value);
      check(value[STATUS_LOADING] && !value[STATUS_READY] && cce_count_of(value
            ) == load.cfg.n_cce(), $sformatf(
            "%s: LOADING 1, READY 0, CCE_COUNT %0d after START (STATUS %08h)",
            load.name,
            load.cfg.n_cce(),
            value
            ), 1'b1);
    endtask

    // Programs the load and offers its beats with no START yet
    task automatic begin_load_offered(tb_load load);
      bit lasts[$];
      stream_source::last_only(load.beats.size(), lasts);
      write_config(load.cfg);
      source.launch(load.beats, lasts);
      #0;
      loads_run++;
    endtask

    task automatic wait_source(string what);
      waiting_for = {what, ": input stream taken"};
      while (source.active) @(posedge vif.clk);
      #0;
    endtask

    // Waits for LOADING to clear by polling STATUS
    task automatic wait_load_end(string what, output logic [31:0] value);
      waiting_for = {what, ": STATUS.LOADING to clear"};
      forever begin
        status(value);
        if (!value[STATUS_LOADING]) break;
        wait_cycles(rng.range(0, 8));
      end
    endtask

    // Good load end: status, flags, measurements and irq
    task automatic end_load(tb_load load);
      logic [31:0] value;
      logic [31:0] flags = 32'((load.flags & 1) << IRQ_NOISE_ZERO)
          | 32'(((load.flags >> 1) & 1) << IRQ_NOISE_FALLBACK);
      logic [31:0] noise_bits = 32'(1 << IRQ_NOISE_ZERO) | 32'(1 << IRQ_NOISE_FALLBACK);

      wait_source(load.name);
      check(!source.aborted && source.taken == load.beats.size(), $sformatf(
            "%s: %0d of %0d beats taken", load.name, source.taken, load.beats.size()), 1'b1);
      if (source.taken == load.beats.size()) begin
        check(source.first_edge > start_edge, $sformatf(
              "%s: first beat taken after the START access phase (edges %0d, %0d)",
              load.name,
              source.first_edge,
              start_edge
              ), 1'b1);
        close_input(source.last_edge);
      end
      wait_load_end(load.name, value);
      check(value[STATUS_READY] && !value[STATUS_DRAINING] && cce_count_of(value
            ) == load.cfg.n_cce(), $sformatf(
            "%s: READY 1, DRAINING 0, CCE_COUNT %0d after the load (STATUS %08h)",
            load.name,
            load.cfg.n_cce(),
            value
            ), 1'b1);
      expect_irq(32'(1 << IRQ_LOAD_DONE) | flags, noise_bits & ~flags | 32'(1 << IRQ_LENGTH_ERROR),
                 {load.name, ": LOAD_DONE and the noise flags of the model"});
      check_measurements(load);
      check_irq(load.name);
      clear_irq(32'(1 << IRQ_LOAD_DONE) | noise_bits);
    endtask

    task automatic run_load(tb_load load);
      begin_load(load, rng.chance(30));
      end_load(load);
    endtask

    // Measurement registers against the model, and against the algorithm where
    // the rule needs no model
    task automatic check_measurements(tb_load load);
      logic [31:0] word[7];
      logic [11:0] addr[7] = '{
          ADDR_NOISE_ENERGY_LO,
          ADDR_NOISE_ENERGY_HI,
          ADDR_NOISE_WEIGHT,
          ADDR_SIGNAL_POWER_LO,
          ADDR_SIGNAL_POWER_HI,
          ADDR_PILOT_COUNT,
          ADDR_GAIN
      };
      logic [31:0] expected[7];
      longint energy;
      longint weight;
      longint used_energy;
      longint used_weight;
      int mantissa;
      int shift;
      bit fallback_used;
      string names[7] = '{
          "NOISE_ENERGY_LO",
          "NOISE_ENERGY_HI",
          "NOISE_WEIGHT",
          "SIGNAL_POWER_LO",
          "SIGNAL_POWER_HI",
          "PILOT_COUNT",
          "GAIN"
      };
      int errors = 0;
      bit ok;

      foreach (addr[i]) apb.read_value(addr[i], word[i]);
      expected[0] = load.energy[31:0];
      expected[1] = 32'(load.energy[47:32]);
      expected[2] = 32'(load.weight) & 32'hFF_FFFF;
      expected[3] = load.power[31:0];
      expected[4] = 32'(load.power[47:32]);
      expected[5] = 32'(load.pilots) & 32'hFFF;
      expected[6] = (32'(load.gain) & 32'hFFFF) | ((32'(load.gain_shift) & 32'h7F) << 16);
      foreach (addr[i]) begin
        ok = word[i] == expected[i];
        errors += int'(!ok);
        check(ok, $sformatf("%s: %s 0x%08h, model 0x%08h", load.name, names[i], word[i], expected[i]
              ), 1'b1);
      end

      // Pilot count, weight and gain rules
      energy = longint'({word[1][15:0], word[0]});
      weight = longint'(word[2]);
      ok = word[5] == 32'(RB_PILOTS * load.cfg.n_rb() * load.cfg.antennas);
      errors += int'(!ok);
      check(ok, $sformatf("%s: PILOT_COUNT %0d is 3 x N_RB x antennas", load.name, word[5]), 1'b1);
      ok = weight == load.cfg.weight();
      errors += int'(!ok);
      check(ok, $sformatf(
            "%s: NOISE_WEIGHT %0d, section 10.8 gives %0d", load.name, weight, load.cfg.weight()),
            1'b1);
      fallback_used = weight == 0;
      used_energy   = fallback_used ? longint'(load.cfg.fallback) : energy;
      used_weight   = fallback_used ? longint'(FALLBACK_WEIGHT) : weight;
      spec_gain(used_energy, used_weight * load.cfg.llr_scale, mantissa, shift);
      ok = word[6] == ((32'(mantissa) & 32'hFFFF) | ((32'(shift) & 32'h7F) << 16));
      errors += int'(!ok);
      check(ok, $sformatf(
            "%s: GAIN 0x%08h, section 10.9 gives g %0d k %0d from E' %0d Q' %0d scale %0d",
            load.name,
            word[6],
            mantissa,
            shift,
            used_energy,
            used_weight,
            load.cfg.llr_scale
            ), 1'b1);
      check(
          ((load.flags >> 1) & 1) == int'(fallback_used) && (load.flags & 1) == int'(used_energy == 0),
          $sformatf(
          "%s: model flags %0d, section 10.8 gives fallback %0d zero %0d",
          load.name,
          load.flags,
          fallback_used,
          used_energy == 0
          ), 1'b1);
      check(errors == 0, $sformatf(
            "%s: measurements E %0d Q %0d P %0d COUNT %0d GAIN %08h",
            load.name,
            energy,
            weight,
            longint'({
              word[4][15:0], word[3]
            }),
            word[5],
            word[6]
            ), 1'b1);
    endtask

    // ------------------------------------------------------------------------
    // Image flow
    // ------------------------------------------------------------------------

    // Queues one command for the load in the model. A level without a whole
    // candidate is dropped with IMAGE_ERROR, which the caller then checks.
    task automatic queue_image(tb_load load, int level, int rnti, int n_id, output bit dropped);
      tb_packet packet = model_image(load.name, level, rnti, n_id);
      string    what = $sformatf("%s: IMAGE_CMD L %0d", load.name, level);
      dropped = packet == null;
      check(dropped == (load.cfg.n_cce() / level == 0), $sformatf(
            "%s: model %s an image of L %0d for N_CCE %0d",
            load.name,
            dropped ? "has no" : "has",
            level,
            load.cfg.n_cce()
            ), 1'b1);
      if (packet != null) begin
        check(packet.beats.size() == load.cfg.image_beats(), $sformatf(
              "%s: model image of %0d beats, ceil(108 N_CCE / 8) = %0d",
              packet.name,
              packet.beats.size(),
              load.cfg.image_beats()
              ), 1'b1);
        check_zero_tail(packet, load.cfg.n_cce());
        check_reference(load, packet, rnti, n_id);
        board.add(packet);
      end
      command(level, rnti, n_id, 1'b0, what);
      images_run++;
    endtask

    // Waits until every expected packet has ended, then checks the idle
    // image state and IMAGE_DONE.
    task automatic wait_images(string what);
      logic [31:0] value;
      waiting_for = $sformatf("%s: %0d image packets", what, board.expected.size());
      while (!board.idle()) @(posedge vif.clk);
      status(value);
      check(!value[STATUS_IMAGING] && queue_count_of(value) == 0, $sformatf(
            "%s: IMAGING 0 and QUEUE_COUNT 0 after the images (STATUS %08h)", what, value), 1'b1);
      if (board.finished.size() > packets_cleared) begin
        expect_irq(32'(1 << IRQ_IMAGE_DONE), 0, {what, ": IMAGE_DONE"});
        check_irq(what);
        clear_irq(32'(1 << IRQ_IMAGE_DONE));
      end
    endtask

    function int random_level();
      return 1 << rng.range(0, 4);
    endfunction

    // Several images of random levels, and IMAGE_ERROR for a level without
    // a candidate
    task automatic random_images(tb_load load, int count);
      int drops = 0;
      for (int i = 0; i < count; i++) begin
        bit dropped;
        queue_image(load, random_level(), rng.range(0, 65535), rng.range(0, 65535), dropped);
        if (dropped) drops++;
        if (rng.chance(30)) wait_cycles(rng.range(1, 200));
      end
      wait_images(load.name);
      if (drops != 0) begin
        expect_irq(32'(1 << IRQ_IMAGE_ERROR), 0, $sformatf(
                   "%s: IMAGE_ERROR after %0d commands without a candidate", load.name, drops));
        clear_irq(32'(1 << IRQ_IMAGE_ERROR));
      end
    endtask

    // ------------------------------------------------------------------------
    // Flow knobs
    // ------------------------------------------------------------------------

    function void random_flow();
      source.gap_percent   = rng.pick('{0, 0, 10, 30, 60});
      source.gap_max       = rng.range(1, 8);
      sink.ready_percent   = rng.pick('{100, 100, 80, 50, 20});
      sink.holdoff_percent = rng.chance(20) ? 1 : 0;
    endfunction

    function void full_flow();
      source.gap_percent   = 0;
      sink.ready_percent   = 100;
      sink.holdoff_percent = 0;
      sink.hold            = 1'b0;
    endfunction
  endclass

  // ==========================================================================
  // Tests
  // ==========================================================================

  class tb_tests;
    tb_env env;

    function new(tb_env environment);
      env = environment;
    endfunction

    virtual task automatic run(string name);
      case (name)
        "single": test_single();
        "random": test_random();
        "regs":   test_regs();
        default:  check(1'b0, {"unknown test ", name});
      endcase
    endtask

    // Closing checks of every test
    task automatic finish();
      env.waiting_for = "the closing checks";
      env.wait_cycles(20);
      env.check_closed(env.vif.cycle, "end of test");
      check(env.board.idle() && env.board.unexpected == 0, $sformatf(
            "no image packet outstanding and no unexpected output beat (%0d outstanding, %0d unexpected)",
            env.board.expected.size(),
            env.board.unexpected
            ));
      check(env.board.packets_failed == 0, $sformatf(
            "%0d image packets ended, %0d differ from the model",
            env.board.finished.size(),
            env.board.packets_failed
            ));
      check(
          env.reset_violations == 0 && env.ready_violations == 0 && env.irq_violations == 0
            && env.irq_cause_violations == 0,
          $sformatf(
          {
            "port rules held: %0d in reset, %0d s_axis_tready while closed, %0d irq while",
            " disabled, %0d irq apart from the enabled causes of the cycle before"
          },
          env.reset_violations,
          env.ready_violations,
          env.irq_violations,
          env.irq_cause_violations
          ));
      check(env.sink.stability_errors == 0 && env.sink.tlast_errors == 0,
            "output beats held until taken, TLAST only with TVALID");
      info($sformatf("%0d loads, %0d image commands", env.loads_run, env.images_run));
    endtask

    // ------------------------------------------------------------------------
    // single
    // ------------------------------------------------------------------------

    task automatic test_single();
      tb_load load = env.random_load("single load");
      bit     dropped;
      info({load.name, ": ", load.cfg.text(), ", ", load.stimulus});
      env.run_load(load);
      env.queue_image(load, 1, env.rng.range(0, 65535), env.rng.range(0, 65535), dropped);
      env.wait_images(load.name);
    endtask

    // ------------------------------------------------------------------------
    // random
    // ------------------------------------------------------------------------

    // Random legal loads under random flow control on both streams. Commands
    // go in during the load as well as after READY, and the interrupt
    // enables change from load to load.
    task automatic test_random();
      int loads = 40;
      void'($value$plusargs("loads=%d", loads));
      for (int n = 0; n < loads; n++) begin
        tb_load load = env.random_load($sformatf("load %0d", n));
        int     during = env.rng.chance(30) ? env.rng.range(1, 3) : 0;
        int     drops = 0;
        bit     dropped;

        env.random_flow();
        env.set_irq_enable(7'(env.rng.next()));
        info($sformatf(
             "%s: %s, %s, gaps %0d%%, ready %0d%%",
             load.name,
             load.cfg.text(),
             load.stimulus,
             env.source.gap_percent,
             env.sink.ready_percent
             ));
        env.begin_load(load, env.rng.chance(30));
        for (int i = 0; i < during; i++) begin
          env.queue_image(load, env.random_level(), env.rng.range(0, 65535), env.rng.range(0, 65535
                          ), dropped);
          if (dropped) drops++;
        end
        env.end_load(load);
        if (drops != 0) begin
          env.expect_irq(32'(1 << IRQ_IMAGE_ERROR), 0, {load.name, ": IMAGE_ERROR during the load"
                         });
          env.clear_irq(32'(1 << IRQ_IMAGE_ERROR));
        end
        env.random_images(load, env.rng.range(1, 4));
      end
    endtask

    // ------------------------------------------------------------------------
    // regs
    // ------------------------------------------------------------------------

    // Reset values, read-back of every RW field, and the refusals of
    // transfers that need no load
    task automatic test_regs();
      apb_driver apb = env.apb;
      logic [11:0] rw_addr[$] = '{
          ADDR_IRQ_ENABLE,
          ADDR_IMAGE_ID,
          ADDR_MAP_LO,
          ADDR_MAP_HI,
          ADDR_CORESET,
          ADDR_POSITION,
          ADDR_SCRAMBLE,
          ADDR_DEMOD,
          ADDR_FALLBACK
      };
      logic [31:0] rw_mask[$] = '{
          IRQ_ENABLE_MASK,
          IMAGE_ID_MASK,
          MAP_LO_MASK,
          MAP_HI_MASK,
          CORESET_MASK,
          POSITION_MASK,
          SCRAMBLE_MASK,
          DEMOD_MASK,
          FALLBACK_MASK
      };
      logic [31:0] rw_reset[$] = '{0, 0, 0, 0, CORESET_RESET, 0, 0, DEMOD_RESET, 0};
      logic [11:0] read_only[$] = '{
          ADDR_ID,
          ADDR_PARAM,
          ADDR_STATUS,
          ADDR_NOISE_ENERGY_LO,
          ADDR_NOISE_ENERGY_HI,
          ADDR_NOISE_WEIGHT,
          ADDR_SIGNAL_POWER_LO,
          ADDR_SIGNAL_POWER_HI,
          ADDR_PILOT_COUNT,
          ADDR_GAIN
      };
      logic [11:0] unmapped[$] = '{
          12'h03C,
          12'h05C,
          12'h060,
          12'h0FC,
          12'h100,
          12'h400,
          12'h7FC,
          12'hFFC
      };
      logic [31:0] value;
      logic [31:0] pattern;
      int errors = checks_failed;

      // Reset values
      apb.read(ADDR_ID, DEMOD_ID, '1, 1'b0, "ID", 1'b0);
      apb.read(ADDR_PARAM, PARAM_VALUE, '1, 1'b0, "PARAM", 1'b0);
      apb.read(ADDR_STATUS, 0, '1, 1'b0, "STATUS at reset", 1'b0);
      apb.read(ADDR_IRQ_STATUS, 0, '1, 1'b0, "IRQ_STATUS at reset", 1'b0);
      apb.read(ADDR_CTRL, 0, '1, 1'b0, "CTRL reads zero", 1'b0);
      apb.read(ADDR_IMAGE_CMD, 0, '1, 1'b0, "IMAGE_CMD reads zero", 1'b0);
      foreach (rw_addr[i])
        apb.read(rw_addr[i], rw_reset[i], '1, 1'b0, $sformatf("RW 0x%03h at reset", rw_addr[i]));
      for (int i = 3; i < read_only.size(); i++) apb.read(read_only[i], 0);
      check(checks_failed == errors, "every register at its reset value");

      // Read-back of the RW fields, unlisted bits reading zero
      errors = checks_failed;
      repeat (4) begin
        foreach (rw_addr[i]) begin
          pattern = env.rng.next();
          if (rw_addr[i] == ADDR_IRQ_ENABLE) pattern = 32'h0;
          apb.write(rw_addr[i], pattern);
          apb.read(rw_addr[i], pattern & rw_mask[i], '1, 1'b0, $sformatf("RW 0x%03h", rw_addr[i]));
        end
      end
      foreach (rw_addr[i]) begin
        apb.write(rw_addr[i], rw_addr[i] == ADDR_IRQ_ENABLE ? 32'h0 : 32'hFFFF_FFFF);
        apb.read(rw_addr[i], rw_addr[i] == ADDR_IRQ_ENABLE ? 32'h0 : rw_mask[i], '1, 1'b0,
                 $sformatf("RW 0x%03h all ones", rw_addr[i]));
      end
      check(checks_failed == errors, "RW fields read back, other bits zero");

      // Refused writes leave the register alone
      errors = checks_failed;
      apb.write(ADDR_MAP_LO, 32'h1234_5678);
      begin
        logic [3:0] strobes[$] = '{4'b0000, 4'b0001, 4'b0111, 4'b1110, 4'b1011, 4'b1000};
        foreach (strobes[s]) begin
          apb.write(ADDR_MAP_LO, 32'hA5A5_0F0F, 1'b1, "partial pstrb", strobes[s]);
          apb.write(ADDR_CTRL, 32'(1 << CTRL_START), 1'b1, "START with partial pstrb", strobes[s]);
        end
      end
      apb.read(ADDR_MAP_LO, 32'h1234_5678, '1, 1'b0, "MAP_LO kept after partial-strobe writes",
               1'b0);
      apb.read(ADDR_STATUS, 0, '1, 1'b0, "no load started by a partial-strobe START", 1'b0);
      foreach (read_only[i]) begin
        apb.write(read_only[i], 32'hFFFF_FFFF, 1'b1, $sformatf("read-only 0x%03h", read_only[i]));
      end
      apb.read(ADDR_ID, DEMOD_ID, '1, 1'b0, "ID kept");
      apb.read(ADDR_PARAM, PARAM_VALUE, '1, 1'b0, "PARAM kept");
      apb.read(ADDR_STATUS, 0, '1, 1'b0, "STATUS kept");
      for (int i = 3; i < read_only.size(); i++) apb.read(read_only[i], 0);
      foreach (unmapped[i]) begin
        apb.write(unmapped[i], 32'hFFFF_FFFF, 1'b1, $sformatf("unmapped 0x%03h", unmapped[i]));
        apb.read(unmapped[i], 0, '1, 1'b1, $sformatf("unmapped 0x%03h", unmapped[i]));
      end
      apb.write(ADDR_CTRL, 32'h3, 1'b1, "CTRL with START and ABORT");
      apb.write(ADDR_CTRL, 32'h0, 1'b0, "CTRL with no command bit");
      apb.read(ADDR_STATUS, 0, '1, 1'b0, "STATUS idle after the CTRL writes", 1'b0);
      apb.read(ADDR_IRQ_STATUS, 0, '1, 1'b0, "no status bit from refused transfers", 1'b0);
      check(checks_failed == errors, "pstrb, read-only, unmapped and CTRL refusals");

      // Address bits 1:0 are ignored
      apb.write(ADDR_IMAGE_ID | 12'h3, 32'h0000_BEEF);
      apb.read(ADDR_IMAGE_ID | 12'h1, 32'h0000_BEEF, '1, 1'b0, "IMAGE_ID through byte offsets",
               1'b0);

      // IRQ_STATUS bits are set only by events
      apb.write(ADDR_IRQ_STATUS, IRQ_ALL);
      apb.read(ADDR_IRQ_STATUS, 0, '1, 1'b0, "W1C of clear bits sets nothing", 1'b0);
      env.set_irq_enable(7'h7F);
      env.check_irq("all causes enabled, none set");
      env.set_irq_enable(7'h00);
    endtask
  endclass

endpackage
