// ----------------------------------------------------------------------------
// hfs_tb_pkg.sv : top-level testbench classes and tests
// ----------------------------------------------------------------------------

package hfs_tb_pkg;

  import hfs_pkg::*;
  import hfs_model_dpi_pkg::*;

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

  localparam logic [31:0] JOB_CFG_MASK = 32'h003F_0F03;
  localparam logic [31:0] JOB_CFG_RESET = 32'h0030_0100;
  localparam logic [31:0] RNTI_MASK = 32'h0001_FFFF;
  localparam logic [31:0] DESC_MASK = 32'h03FF_1F1F;
  localparam logic [31:0] DESC_KEY_MASK = 32'h00FF_1F1F;

  localparam int STATUS_BUSY = 0;
  localparam int STATUS_LOADED = 1;
  localparam int STATUS_RECEIVING = 2;

  localparam longint unsigned BOUND_HYPOTHESIS = 2400;
  localparam longint unsigned BOUND_PER_RECORD = 16;
  localparam longint unsigned BOUND_FIXED = 200;
  localparam longint unsigned BOUND_END = 8;
  localparam longint unsigned BOUND_JOB_48 = 120_000;

  // Hypotheses under the 2,400-cycle bound
  localparam int BOUND_N_LOG2 = 9;
  localparam int BOUND_LIST_SIZE = 8;
  localparam int BOUND_PAYLOAD = 140;

  function automatic logic [APB_ADDR_W-1:0] rnti_addr(int entry);
    return REG_RNTI_BASE + APB_ADDR_W'(4 * entry);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] desc_addr(int index);
    return REG_DESC_BASE + APB_ADDR_W'(4 * index);
  endfunction

  function automatic logic [APB_ADDR_W-1:0] counter_addr(int which);
    return REG_CNT_DECODED + APB_ADDR_W'(4 * which);
  endfunction

  function automatic int cce_count_of(logic [31:0] status);
    return int'(status[13:8]);
  endfunction

  function automatic int queue_count_of(logic [31:0] status);
    return int'(status[21:16]);
  endfunction

  function automatic logic [31:0] job_cfg_word(int mode, int list_size, int budget);
    return (32'(mode) & 32'h3) | ((32'(list_size) & 32'hF) << 8) | ((32'(budget) & 32'h3F) << 16);
  endfunction

  function automatic logic [31:0] desc_word(int first_cce, int agg_level, int payload, int list);
    return (32'(first_cce) & 32'h1F) | ((32'(agg_level) & 32'h1F) << 8)
        | ((32'(payload) & 32'hFF) << 16) | ((32'(list) & 32'h3) << 24);
  endfunction

  function automatic string status_name(logic [1:0] status);
    case (status)
      2'd0: return "FOUND";
      2'd1: return "NOT_FOUND";
      2'd2: return "SKIPPED";
      default: return "INVALID";
    endcase
  endfunction

  function automatic string header_text(logic [63:0] header);
    return $sformatf(
        {
          "index %0d %s first %0d list %0d entry %0d pbch %0d A %0d AL %0d cce %0d",
          " metric %0d rsvd %0h"
        },
        header[5:0],
        status_name(
            header[7:6]
        ),
        header[13:8],
        header[15:14],
        header[18:16],
        header[19],
        header[27:20],
        header[36:32],
        header[44:40],
        header[63:48],
        {
          header[47:45], header[39:37], header[31:28]
        }
    );
  endfunction

  function automatic int ceil_log2(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  // log2 of the mother code length of a PDCCH hypothesis
  function automatic int mother_log2(int payload, int agg_level);
    int k = payload + CRC_W;
    int e = LLRS_PER_CCE * agg_level;
    int c = ceil_log2(e);
    int n1 = (8 * e <= 9 * (1 << (c - 1)) && 16 * k < 9 * e) ? c - 1 : c;
    int n2 = ceil_log2(8 * k);
    int n = n1 < n2 ? n1 : n2;
    if (n > N_LOG2_MAX) n = N_LOG2_MAX;
    return n < N_LOG2_MIN ? N_LOG2_MIN : n;
  endfunction

  // Decoded PDCCH record with N = 512 and A = 140
  function automatic bit bounded_record(logic [63:0] header);
    int payload = int'(header[27:20]);
    int level = int'(header[36:32]);
    if (header[7:6] > 2'd1 || header[19] || payload != BOUND_PAYLOAD) return 1'b0;
    return mother_log2(payload, level) == BOUND_N_LOG2;
  endfunction

  // Beats of a record: the header, plus ceil(A/64) payload beats when FOUND
  function automatic int record_beats(logic [63:0] header);
    if (header[7:6] != 2'd0) return 1;
    return 1 + (int'(header[27:20]) + 63) / 64;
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
  endclass

  // ==========================================================================
  // Job
  // ==========================================================================

  class tb_job;
    string name;
    int    mode;
    int    list_size;
    int    budget;
    int    rnti[RNTI_ENTRIES];
    int    desc[$];
    int    llr[$];
    int    handle = -1;
    bit    has_truth;

    function new(string label);
      name      = label;
      mode      = 0;
      list_size = 1;
      budget    = QUEUE_DEPTH;
      foreach (rnti[e]) rnti[e] = 0;
    endfunction

    // Contents of a model job, for jobs read from a file
    function void from_model(int h);
      handle    = h;
      mode      = hfs_model_mode(h);
      list_size = hfs_model_list_size(h);
      budget    = hfs_model_budget(h);
      foreach (rnti[e]) rnti[e] = hfs_model_rnti(h, e);
      desc.delete();
      for (int i = 0; i < hfs_model_desc_count(h); i++) desc.push_back(hfs_model_desc(h, i));
      llr.delete();
      for (int i = 0; i < hfs_model_llr_count(h); i++) llr.push_back(hfs_model_llr(h, i));
      has_truth = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) if (hfs_model_truth_kind(h, i) != 0) has_truth = 1'b1;
    endfunction

    // Model job from the contents, replacing any earlier one
    function void build_model();
      release_model();
      handle = hfs_model_new();
      if (handle < 0) $fatal(1, "hfs_model_new failed");
      hfs_model_set_cfg(handle, mode, list_size, budget);
      foreach (rnti[e]) hfs_model_set_rnti(handle, e, rnti[e] & 'hFFFF, (rnti[e] >> 16) & 1);
      foreach (desc[i]) hfs_model_push_desc(handle, desc[i]);
      foreach (llr[i]) hfs_model_push_llr(handle, llr[i]);
      has_truth = 1'b0;
    endfunction

    function void release_model();
      if (handle >= 0) hfs_model_free(handle);
      handle = -1;
    endfunction

    function int beats();
      return (llr.size() + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
    endfunction

    function int cce_count();
      int count = LLRS_PER_BEAT * beats() / LLRS_PER_CCE;
      return count > CCE_DEPTH ? CCE_DEPTH : count;
    endfunction

    // A PDCCH job with an empty queue never takes the buffer
    function bit takes_buffer();
      return mode != 0 || desc.size() != 0;
    endfunction
  endclass

  // ==========================================================================
  // APB4 driver
  // ==========================================================================

  class apb_driver;
    virtual tb_top_if       vif;
    tb_rng                  rng;
    semaphore               lock;
    int                     idle_percent = 20;
    // pstrb driven on reads, which the slave must ignore
    logic             [3:0] read_strb    = 4'b0000;
    // Edge of the last write's access phase; reads leave it alone, so a
    // polling thread does not disturb the timing of a START.
    longint unsigned        last_edge;

    function new(virtual tb_top_if ports, tb_rng random);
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
    task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, input logic [3:0] strb,
                            output logic [31:0] rdata, output bit err, output bit done,
                            input bit setup_in_reset = 1'b0);
      int waits = 0;
      lock.get();
      rdata = '0;
      err   = 1'b0;
      done  = 1'b0;

      // Setup
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr[APB_ADDR_W-1:0];
      vif.pwdata  <= write ? wdata : rng.next();
      vif.pstrb   <= write ? strb : read_strb;
      vif.pprot   <= 3'(rng.next());
      @(posedge vif.clk);
      if (!vif.rst_n && !setup_in_reset) begin
        idle();
        lock.put();
        return;
      end

      // Access
      vif.penable <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          idle();
          lock.put();
          return;
        end
        if (vif.pready) break;
        waits++;
        if (waits > 16) begin
          check(1'b0, $sformatf("APB: pready low for 16 cycles at 0x%03h", addr));
          idle();
          lock.put();
          return;
        end
      end
      check(waits == 0, $sformatf("APB: wait state at 0x%03h", addr), 1'b1);
      rdata = vif.prdata;
      err   = vif.pslverr;
      done  = 1'b1;
      if (write) last_edge = vif.cycle;
      idle();
      lock.put();

      if (rng.chance(idle_percent)) begin
        repeat (rng.range(1, 3)) @(posedge vif.clk);
      end
    endtask

    task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'b1111, input bit expect_err = 1'b0,
                         input string what = "", input bit quiet = 1'b0);
      logic [31:0] rdata;
      bit err, done;
      transfer(1'b1, addr, data, strb, rdata, err, done);
      check(done && err == expect_err, $sformatf(
            "%swrite 0x%03h = 0x%08h strb %b: pslverr %0d, expected %0d%s",
            what == "" ? "" : {what, ": "},
            addr,
            data,
            strb,
            err,
            expect_err,
            done ? "" : " (cut by reset)"
            ), quiet || what == "");
    endtask

    task automatic read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                        input logic [31:0] mask = '1, input bit expect_err = 1'b0,
                        input string what = "", input bit quiet = 1'b0);
      logic [31:0] rdata;
      bit err, done;
      transfer(1'b0, addr, '0, 4'b0000, rdata, err, done);
      check(done && err == expect_err && ((rdata & mask) == (expected & mask)), $sformatf(
            "%sread 0x%03h = 0x%08h (mask %08h), expected 0x%08h, pslverr %0d/%0d",
            what == "" ? "" : {what, ": "},
            addr,
            rdata,
            mask,
            expected,
            err,
            expect_err
            ), quiet || what == "");
    endtask

    task automatic read_value(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
      bit err, done;
      transfer(1'b0, addr, '0, 4'b0000, data, err, done);
      check(done && !err, $sformatf("read 0x%03h without pslverr", addr), 1'b1);
    endtask
  endclass

  // ==========================================================================
  // CORESET stream source
  // ==========================================================================

  class axis_source;
    virtual tb_top_if vif;
    tb_rng            rng;
    int               gap_percent         = 20;
    int               gap_max             = 4;
    bit               hold_through_reset;
    int               pause_before        = -1;
    longint unsigned  resume_at;
    bit               paused;
    int               taken;
    bit               active;
    longint unsigned  first_edge;
    longint unsigned  last_edge;

    function new(virtual tb_top_if ports, tb_rng random);
      vif = ports;
      rng = random;
    endfunction

    task automatic idle();
      vif.s_axis_tvalid <= 1'b0;
      vif.s_axis_tlast  <= 1'b0;
      vif.s_axis_tdata  <= '0;
    endtask

    static function logic [IN_BEAT_W-1:0] beat_data(int llr[$], int beat);
      logic [IN_BEAT_W-1:0] data = '0;
      for (int m = 0; m < LLRS_PER_BEAT; m++) begin
        int index = LLRS_PER_BEAT * beat + m;
        if (index < llr.size()) data[LLR_IN_W*m+:LLR_IN_W] = LLR_IN_W'(llr[index]);
      end
      return data;
    endfunction

    // Streams the LLRs, or only the first beat_limit beats (no TLAST then).
    task automatic send(input int llr[$], output bit aborted, input int beat_limit = -1);
      int beats = (llr.size() + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
      int count = (beat_limit >= 0 && beat_limit < beats) ? beat_limit : beats;
      logic [IN_BEAT_W-1:0] words[$];
      for (int beat = 0; beat < count; beat++) words.push_back(beat_data(llr, beat));
      aborted = 1'b0;
      taken   = 0;
      active  = 1'b1;
      for (int beat = 0; beat < count; beat++) begin
        if (beat != 0 && rng.chance(gap_percent)) begin
          idle();
          for (int gap = rng.range(1, gap_max); gap > 0 && !aborted; gap--) begin
            @(posedge vif.clk);
            if (!vif.rst_n) aborted = 1'b1;
          end
          if (aborted) break;
        end

        // Held back until a chosen edge, then valid from that cycle on
        if (beat == pause_before) begin
          idle();
          paused = 1'b1;
          while (vif.cycle < resume_at && !aborted) begin
            @(posedge vif.clk);
            if (!vif.rst_n) aborted = 1'b1;
          end
          paused = 1'b0;
          if (aborted) break;
        end
        vif.s_axis_tvalid <= 1'b1;
        vif.s_axis_tdata  <= words[beat];
        vif.s_axis_tlast  <= (beat == beats - 1);
        forever begin
          @(posedge vif.clk);
          if (!vif.rst_n && !(hold_through_reset && beat == 0)) begin
            aborted = 1'b1;
            break;
          end
          if (vif.rst_n && vif.s_axis_tready) break;
        end
        if (aborted) break;
        if (beat == 0) first_edge = vif.cycle;
        taken++;
        last_edge = vif.cycle;
      end
      idle();
      active = 1'b0;
    endtask
  endclass

  // ==========================================================================
  // Record stream sink
  // ==========================================================================

  class axis_sink;
    virtual tb_top_if        vif;
    tb_rng                   rng;
    int                      ready_percent         = 100;
    int                      holdoff_percent       = 0;
    int                      holdoff_min           = 50;
    int                      holdoff_max           = 400;
    bit                      hold;
    longint unsigned         hold_until;
    logic             [63:0] data             [$];
    bit                      last             [$];
    longint unsigned         when             [$];
    longint unsigned         ready_cycles;
    longint unsigned         last_stall;
    int                      stability_errors;

    function new(virtual tb_top_if ports, tb_rng random);
      vif = ports;
      rng = random;
    endfunction

    function bit always_ready();
      return ready_percent >= 100 && holdoff_percent == 0 && !hold;
    endfunction

    task automatic run();
      bit          pending = 1'b0;
      logic [63:0] pending_data;
      bit          pending_last;
      int          holdoff = 0;
      bit          ready;
      vif.m_axis_tready <= 1'b0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          pending = 1'b0;
        end else begin
          // Stability of a beat not yet taken
          if (pending) begin
            if (!vif.m_axis_tvalid || vif.m_axis_tdata != pending_data
                || vif.m_axis_tlast != pending_last) begin
              stability_errors++;
              check(1'b0, $sformatf(
                    {
                      "output stream: beat %016h last %0d changed to valid %0d %016h last %0d",
                      " before it was taken"
                    },
                    pending_data,
                    pending_last,
                    vif.m_axis_tvalid,
                    vif.m_axis_tdata,
                    vif.m_axis_tlast
                    ));
            end
          end
          if (vif.m_axis_tvalid && vif.m_axis_tready) begin
            data.push_back(vif.m_axis_tdata);
            last.push_back(vif.m_axis_tlast);
            when.push_back(vif.cycle);
            pending = 1'b0;
          end else begin
            pending      = vif.m_axis_tvalid;
            pending_data = vif.m_axis_tdata;
            pending_last = vif.m_axis_tlast;
          end
        end

        // Next ready
        if (holdoff > 0) holdoff--;
        else if (holdoff_percent > 0 && rng.chance(holdoff_percent))
          holdoff = rng.range(holdoff_min, holdoff_max);
        ready = !hold && vif.cycle >= hold_until && holdoff == 0 && rng.chance(ready_percent);
        vif.m_axis_tready <= ready;
        if (ready) ready_cycles++;
        else last_stall = vif.cycle;
      end
    endtask
  endclass

  // ==========================================================================
  // Environment and job flow
  // ==========================================================================

  typedef enum int {
    ORDER_BEFORE,
    ORDER_AFTER,
    ORDER_DURING
  } order_e;

  class tb_env;
    virtual tb_top_if vif;
    int               l_max_param;
    int               l_max;
    tb_rng            rng;
    tb_rng            apb_rng;
    tb_rng            source_rng;
    tb_rng            sink_rng;
    apb_driver        apb;
    axis_source       source;
    axis_sink         sink;
    bit               reset_watch           = 1'b1;
    int               reset_violations;
    longint unsigned  ready_edges      [$];
    int               jobs_run;

    // Timing of the job in flight
    longint unsigned  start_edge;
    longint unsigned  done_edge;
    longint unsigned  take_edge;
    int               sink_mark;

    // Bounded records of the job in flight
    int               spacing_pairs;
    longint unsigned  spacing_max;
    int               single_checks;
    longint unsigned  single_latency;

    // Flow knobs pinned from the command line, or -1
    int               pin_ready             = -1;
    int               pin_holdoff           = -1;
    int               pin_gap               = -1;

    // Committed jobs, as LLR and RNTI sources of random jobs
    tb_job            committed        [$];
    string            cases_dir             = "dv/tests/cases";

    function new(virtual tb_top_if ports, int seed, int l_max_build);
      vif         = ports;
      l_max_param = l_max_build;
      l_max       = l_max_build;
      rng         = new(seed, 1);
      apb_rng     = new(seed, 2);
      source_rng  = new(seed, 3);
      sink_rng    = new(seed, 4);
      apb         = new(vif, apb_rng);
      source      = new(vif, source_rng);
      sink        = new(vif, sink_rng);
    endfunction

    // ------------------------------------------------------------------------
    // Reset and monitors
    // ------------------------------------------------------------------------

    task automatic start_threads();
      fork
        sink.run();
        reset_monitor();
      join_none
    endtask

    // While rst_n is low no port may complete a transfer and irq is low.
    task automatic reset_monitor();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n && vif.s_axis_tready) ready_edges.push_back(vif.cycle);
        if (!vif.rst_n && reset_watch) begin
          if (vif.pready || vif.s_axis_tready || vif.m_axis_tvalid || vif.irq) begin
            reset_violations++;
            if (reset_violations <= 5)
              check(1'b0, $sformatf(
                    {
                      "in reset: pready %0d s_axis_tready %0d m_axis_tvalid %0d irq %0d,",
                      " all must be low"
                    },
                    vif.pready,
                    vif.s_axis_tready,
                    vif.m_axis_tvalid,
                    vif.irq
                    ));
          end
        end
      end
    endtask

    // Returns on the edge after which rst_n is high again
    task automatic reset(int cycles);
      vif.rst_n <= 1'b0;
      repeat (cycles) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
    endtask

    task automatic initial_reset();
      apb.idle();
      source.idle();
      vif.rst_n <= 1'b0;
      repeat (8) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      repeat (2) @(posedge vif.clk);
    endtask

    task automatic read_param();
      logic [31:0] param;
      apb.read_value(REG_PARAM, param);
      l_max = int'(param[3:0]);
      check(l_max == l_max_param, $sformatf(
            "PARAM.L_MAX %0d equals the build's %0d", l_max, l_max_param));
    endtask

    // ------------------------------------------------------------------------
    // Committed jobs
    // ------------------------------------------------------------------------

    function tb_job load_job(string path);
      tb_job job;
      int    h = hfs_model_load(path);
      string name = path;
      if (h < 0) return null;
      for (int i = path.len() - 1; i >= 0; i--)
      if (path[i] == "/") begin
        name = path.substr(i + 1, path.len() - 1);
        break;
      end
      job = new(name);
      job.from_model(h);
      return job;
    endfunction

    function void load_library();
      string names[$] = '{"blind_l1", "blind_lN", "blind_l4", "pbch_l1", "pbch_l8"};
      foreach (names[i]) begin
        tb_job job = load_job({cases_dir, "/", names[i], ".job"});
        if (job != null) begin
          committed.push_back(job);
          job.release_model();
        end
      end
      check(committed.size() == names.size(), $sformatf(
            "%0d of %0d committed jobs read from %s", committed.size(), names.size(), cases_dir));
    endfunction

    // ------------------------------------------------------------------------
    // Register helpers
    // ------------------------------------------------------------------------

    task automatic status(output logic [31:0] value);
      apb.read_value(REG_STATUS, value);
    endtask

    task automatic clear_irq(logic [2:0] bits);
      apb.write(REG_IRQ_STATUS, 32'(bits));
    endtask

    task automatic wait_cycles(int cycles);
      repeat (cycles) @(posedge vif.clk);
    endtask

    // RNTI table, queue and JOB_CFG of a job, on an idle block
    task automatic configure(tb_job job);
      logic [31:0] value;
      status(value);
      check(!value[STATUS_BUSY] && queue_count_of(value) == 0, $sformatf(
            "%s: block idle with an empty queue before programming (STATUS %08h)", job.name, value),
            1'b1);
      for (int e = 0; e < RNTI_ENTRIES; e++) apb.write(rnti_addr(e), 32'(job.rnti[e]));
      foreach (job.desc[i]) apb.write(REG_DESC_PUSH, 32'(job.desc[i]));
      apb.write(REG_JOB_CFG, job_cfg_word(job.mode, job.list_size, job.budget));
      apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_JOB_DONE_BIT));
    endtask

    task automatic send_stream(tb_job job);
      bit aborted;
      source.send(job.llr, aborted);
      check(!aborted && source.taken == job.beats(), $sformatf(
            "%s: stream of %0d beats taken (%0d)", job.name, job.beats(), source.taken), 1'b1);
    endtask

    // Stream alone, into an idle block, checking LOADED and CCE_COUNT
    task automatic load_stream(tb_job job);
      logic [31:0] value;
      send_stream(job);
      status(value);
      check(value[STATUS_LOADED] && !value[STATUS_RECEIVING] && cce_count_of(value
            ) == job.cce_count(), $sformatf(
            "%s: after TLAST LOADED 1, RECEIVING 0, CCE_COUNT %0d (STATUS %08h)",
            job.name,
            job.cce_count(),
            value
            ), 1'b1);
    endtask

    // START, keeping the edge of its access phase in start_edge
    // The label is built first, because a conditional string handed straight
    // to a suspending task crashed the simulation under Verilator 5.052.
    task automatic start(tb_job job, bit expect_err);
      string what = "";
      if (expect_err) what = {job.name, ": refused START"};
      apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, expect_err, what);
      start_edge = apb.last_edge;
    endtask

    // ------------------------------------------------------------------------
    // One job from programming to the last check
    // ------------------------------------------------------------------------

    // Runs the job in the model, drives it and checks it. The CORESET goes in
    // before START, after it or across it.
    task automatic run_job(tb_job job, order_e order);
      int          beats;
      logic [31:0] value;
      bit          aborted;

      if (job.handle < 0) job.build_model();
      beats = hfs_model_run(job.handle, l_max);
      jobs_run++;
      configure(job);
      sink_mark = sink.data.size();

      // Refused configuration
      if (beats < 0) begin
        start(job, 1'b1);
        apb.read(REG_IRQ_STATUS, 32'(1 << IRQ_CONFIG_ERR_BIT), 32'(1 << IRQ_CONFIG_ERR_BIT), 1'b0, {
                 job.name, ": CONFIG_ERR after the refused START"});
        status(value);
        check(!value[STATUS_BUSY] && queue_count_of(value) == job.desc.size(), $sformatf(
              "%s: refused START leaves BUSY 0 and the queue (STATUS %08h)", job.name, value));
        clear_irq(3'b111);
        apb.write(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT));
        return;
      end

      // An empty PDCCH job leaves a loaded CORESET alone, so it gets none.
      if (!job.takes_buffer()) order = ORDER_AFTER;

      case (order)
        ORDER_BEFORE: begin
          load_stream(job);
          start(job, 1'b0);
          take_edge = start_edge;
        end
        ORDER_AFTER: begin
          start(job, 1'b0);
          if (job.takes_buffer()) begin
            wait_cycles(rng.range(0, 40));
            status(value);
            check(value[STATUS_BUSY] && !value[STATUS_LOADED], $sformatf(
                  "%s: BUSY 1 while the job waits for its stream (STATUS %08h)", job.name, value),
                  1'b1);
            send_stream(job);
            take_edge = source.last_edge;
          end
        end
        default: begin
          int half = job.beats() / 2;
          fork
            source.send(job.llr, aborted);
            begin
              while (source.taken < half || !source.active) @(posedge vif.clk);
              status(value);
              check(value[STATUS_RECEIVING] || source.taken == job.beats(), $sformatf(
                    "%s: RECEIVING 1 in a half-received stream (STATUS %08h)", job.name, value),
                    1'b1);
              start(job, 1'b0);
            end
          join
          check(!aborted && source.taken == job.beats(), $sformatf(
                "%s: stream of %0d beats taken across START", job.name, job.beats()), 1'b1);
          take_edge = source.last_edge > start_edge ? source.last_edge : start_edge;
        end
      endcase

      wait_done(job);
      check_job(job, beats);
    endtask

    // Waits for irq (JOB_DONE enabled). The limit counts only cycles in which
    // the sink is ready, because the bounds hold while the output is ready.
    task automatic wait_done(tb_job job);
      int              decoded = hfs_model_cnt(job.handle, 0);
      int              count = job.mode == 1 ? 1 : job.desc.size();
      longint unsigned bound;
      longint unsigned limit;
      longint unsigned ready_start = sink.ready_cycles;
      longint unsigned waited = 0;

      if (!job.takes_buffer()) bound = BOUND_END;
      else
        bound = BOUND_HYPOTHESIS * decoded + BOUND_PER_RECORD * (longint'(count) + 1) + BOUND_FIXED;
      limit = bound + bound / 4 + 500;
      forever begin
        @(posedge vif.clk);
        if (vif.irq) break;
        waited++;
        if (sink.ready_cycles - ready_start > limit) begin
          logic [31:0] value;
          check(1'b0, $sformatf(
                {
                  "%s: watchdog, no JOB_DONE after %0d cycles (%0d with the output ready,",
                  " bound %0d), %0d of %0d beats seen"
                },
                job.name,
                waited,
                sink.ready_cycles - ready_start,
                bound,
                sink.data.size() - sink_mark,
                hfs_model_run(
                    job.handle, l_max
                )
                ));
          status(value);
          info($sformatf("STATUS %08h", value));
          close_test();
        end
      end
      done_edge = vif.cycle;
    endtask

    // ------------------------------------------------------------------------
    // Job checks
    // ------------------------------------------------------------------------

    task automatic check_job(tb_job job, int beats);
      int got = sink.data.size() - sink_mark;
      int mismatches = 0;
      int records = 0;
      int decoded = hfs_model_cnt(job.handle, 0);
      int busy_cycles = int'(done_edge - start_edge) - 2;
      bit output_ready = sink.always_ready() && sink.last_stall < take_edge;
      logic [31:0] value;
      int seen[int];
      longint unsigned first_done[int];
      string names[4] = '{"CNT_DECODED", "CNT_DUPLICATE", "CNT_SKIPPED", "CNT_INVALID"};

      // Records against the model, beat for beat
      check(got == beats, $sformatf("%s: %0d record beats, model %0d", job.name, got, beats), 1'b1);
      for (int j = 0; j < beats && j < got; j++) begin
        logic [63:0] dut = sink.data[sink_mark+j];
        logic [63:0] ref_data = hfs_model_beat(job.handle, j);
        bit          ref_last = hfs_model_beat_last(job.handle, j) != 0;
        if (dut != ref_data || sink.last[sink_mark+j] != ref_last) begin
          mismatches++;
          if (mismatches <= 8)
            check(1'b0, $sformatf(
                  "%s: beat %0d is %016h last %0d, model %016h last %0d",
                  job.name,
                  j,
                  dut,
                  sink.last[sink_mark+j],
                  ref_data,
                  ref_last
                  ));
        end
      end
      for (int j = 0; j < got; j++) if (sink.last[sink_mark+j]) records++;
      check(mismatches == 0 && got == beats && records == hfs_model_record_count(job.handle),
            $sformatf("%s: %0d records (%0d beats) equal the model", job.name, records, got));
      if (mismatches != 0 || got != beats) dump_records(job, beats);

      // One record per descriptor, and the record timing bound
      begin
        int j = 0;
        int hypotheses = 0;
        int first_members  [int];
        while (j < got) begin
          logic [63:0] header = sink.data[sink_mark+j];
          int length = record_beats(header);
          int index = int'(header[5:0]);
          seen[index] = seen.exists(index) ? seen[index] + 1 : 1;
          if (header[7:6] <= 2'd1) first_members[int'(header[13:8])] = 1;
          if (j + length - 1 < got) first_done[index] = sink.when[sink_mark+j+length-1];
          j += length;
        end
        if (job.mode == 0) begin
          check_one_record_each(job, seen);
        end
        if (output_ready && job.takes_buffer()) begin
          int late = 0;
          foreach (first_done[index]) begin
            longint unsigned limit;
            hypotheses = 0;
            foreach (first_members[f]) if (f <= index) hypotheses++;
            limit = BOUND_HYPOTHESIS * hypotheses + BOUND_FIXED
                + BOUND_PER_RECORD * (longint'(index) + 1);
            if (first_done[index] - take_edge > limit) begin
              late++;
              if (late <= 4)
                check(1'b0, $sformatf(
                      {
                        "%s: record %0d complete %0d cycles after the buffer was taken,",
                        " bound %0d (H %0d)"
                      },
                      job.name,
                      index,
                      first_done[index] - take_edge,
                      limit,
                      hypotheses
                      ));
            end
          end
          check(late == 0, $sformatf("%s: every record within its cycle bound", job.name));
        end
      end
      check_spacing(job, output_ready && job.takes_buffer());

      // The buffer is held from the take to the end of the job, so
      // s_axis_tready stays low in between.
      if (job.takes_buffer()) begin
        int ready = 0;
        foreach (ready_edges[k])
        if (ready_edges[k] > take_edge && ready_edges[k] + 2 <= done_edge) ready++;
        check(ready == 0, $sformatf(
              "%s: s_axis_tready low from the take to JOB_DONE (%0d cycles high)", job.name, ready),
              1'b1);
      end
      ready_edges.delete();

      // End of job
      status(value);
      check(!value[STATUS_BUSY] && queue_count_of(value) == 0, $sformatf(
            "%s: BUSY 0 and queue emptied after the job (STATUS %08h)", job.name, value), 1'b1);
      apb.read(desc_addr(0), 0, '1, 1'b0, {job.name, ": DESC[0] zero after the job"}, 1'b1);
      apb.read(REG_IRQ_STATUS, 32'(1 << IRQ_JOB_DONE_BIT), 32'(1 << IRQ_JOB_DONE_BIT), 1'b0, {
               job.name, ": JOB_DONE set"}, 1'b1);
      if (got != 0) begin
        longint unsigned after = done_edge - sink.when[sink.when.size()-1] - 1;
        check(after <= BOUND_END, $sformatf(
              "%s: JOB_DONE %0d cycles after the last beat was taken (at most %0d)",
              job.name,
              after,
              BOUND_END
              ), 1'b1);
      end else if (!job.takes_buffer()) begin
        check(done_edge - start_edge - 1 <= BOUND_END, $sformatf(
              "%s: empty job ends %0d cycles after START (at most %0d)",
              job.name,
              done_edge - start_edge - 1,
              BOUND_END
              ));
      end

      // Counters
      for (int which = 0; which < 4; which++) begin
        apb.read(counter_addr(which), 32'(hfs_model_cnt(job.handle, which)), '1, 1'b0, {
                 job.name, ": ", names[which]}, 1'b1);
      end
      apb.read(REG_CNT_CYCLES, 32'(busy_cycles), '1, 1'b0, {
               job.name, ": CNT_CYCLES equals the cycles between START and JOB_DONE"}, 1'b1);
      begin
        string counts = "";
        int    kinds[4] = '{0, 0, 0, 0};
        for (int which = 0; which < 4; which++)
        counts = {counts, $sformatf(" %s %0d", names[which], hfs_model_cnt(job.handle, which))};
        for (int j = 0; j < got; j += record_beats(sink.data[sink_mark+j]))
        kinds[sink.data[sink_mark+j][7:6]]++;
        info($sformatf(
             "%s:%s, records FOUND %0d NOT_FOUND %0d SKIPPED %0d INVALID %0d",
             job.name,
             counts,
             kinds[0],
             kinds[1],
             kinds[2],
             kinds[3]
             ));
      end

      // Truth of the stimulus
      if (job.has_truth) check_truth(job);

      // Cycles
      info($sformatf(
           "%s: %0d cycles from START to JOB_DONE, %0d hypotheses decoded%s",
           job.name,
           busy_cycles,
           decoded,
           decoded > 0 ? $sformatf(
               ", %0d cycles per hypothesis", busy_cycles / decoded
           ) : ""
           ));

      // JOB_DONE clears, and irq follows one cycle after the register
      clear_irq(3'(1 << IRQ_JOB_DONE_BIT));
      @(posedge vif.clk);
      @(posedge vif.clk);
      check(!vif.irq, $sformatf("%s: irq low after JOB_DONE is cleared", job.name), 1'b1);
    endtask

    // Records of hypotheses with N = 512, L = 8 and A = 140. A job of one
    // descriptor is bounded from the take to its last beat, a longer job
    // between the last beats of two such records that follow each other.
    // Edge differences count both end cycles, the stricter reading.
    function void check_spacing(tb_job job, bit output_ready);
      longint unsigned bound = BOUND_HYPOTHESIS;
      int              got = sink.data.size() - sink_mark;
      int              j = 0;
      int              records = 0;
      int              late = 0;
      bit              previous_bounded = 1'b0;
      longint unsigned previous_edge = 0;
      longint unsigned first_latency = 0;

      spacing_pairs  = 0;
      spacing_max    = 0;
      single_checks  = 0;
      single_latency = 0;
      if (job.mode != 0 || job.list_size != BOUND_LIST_SIZE) return;

      while (j < got) begin
        logic [63:0] header = sink.data[sink_mark+j];
        int length = record_beats(header);
        bit bounded = bounded_record(header);
        longint unsigned end_edge;
        if (j + length > got) break;
        end_edge = sink.when[sink_mark+j+length-1];

        if (bounded) records++;
        if (bounded && records == 1) first_latency = end_edge - take_edge;
        if (bounded && output_ready) begin

          // One descriptor
          if (job.desc.size() == 1) begin
            single_checks++;
            single_latency = end_edge - take_edge;
            check(single_latency <= bound, $sformatf(
                  {
                    "%s: record of its one N = 512, L = 8, A = 140 descriptor ends %0d cycles",
                    " after the take (bound %0d)"
                  },
                  job.name,
                  single_latency,
                  bound
                  ));
          end

          // Consecutive records
          if (previous_bounded) begin
            longint unsigned gap = end_edge - previous_edge;
            spacing_pairs++;
            if (gap > spacing_max) spacing_max = gap;
            if (gap > bound) begin
              late++;
              if (late <= 4)
                check(1'b0, $sformatf(
                      "%s: record %0d ends %0d cycles after the record before it (bound %0d)",
                      job.name,
                      header[5:0],
                      gap,
                      bound
                      ));
            end
          end
        end
        previous_bounded = bounded;
        previous_edge = end_edge;
        j += length;
      end

      if (records == 0) return;
      if (!output_ready) begin
        info($sformatf(
             "%s: %0d N = 512, L = 8, A = 140 records not timed, the output was held",
             job.name,
             records
             ));
        return;
      end
      if (spacing_pairs != 0)
        check(late == 0, $sformatf(
              {
                "%s: %0d pairs of consecutive N = 512, L = 8, A = 140 records end at most",
                " %0d cycles apart (bound %0d)"
              },
              job.name,
              spacing_pairs,
              spacing_max,
              bound
              ));
      info($sformatf(
           "%s: first N = 512, L = 8, A = 140 record ends %0d cycles after the take",
           job.name,
           first_latency
           ));
    endfunction

    function void check_one_record_each(tb_job job, int seen[int]);
      int bad = 0;
      for (int i = 0; i < job.desc.size(); i++) begin
        if (!seen.exists(i) || seen[i] != 1) bad++;
      end
      foreach (seen[index]) if (index >= job.desc.size()) bad++;
      check(bad == 0, $sformatf(
            "%s: each of %0d descriptors has exactly one record", job.name, job.desc.size()), 1'b1);
    endfunction

    // Found truths must be FOUND with their RNTI and payload, absent ones not FOUND.
    function void check_truth(tb_job job);
      int j = 0;
      int found = 0;
      int absent = 0;
      int bad = 0;
      int got = sink.data.size() - sink_mark;
      while (j < got) begin
        logic [63:0] header = sink.data[sink_mark+j];
        int          length = record_beats(header);
        int          index = job.mode == 1 ? 0 : int'(header[5:0]);
        int          kind = hfs_model_truth_kind(job.handle, index);
        if (kind == 1) begin
          int entry = 8 * int'(header[15:14]) + int'(header[18:16]);
          int value = job.rnti[entry] & 'hFFFF;
          bit ok = header[7:6] == 2'd0 && j + length <= got;
          if (ok && job.mode == 0) ok = value == hfs_model_truth_rnti(job.handle, index);
          for (int i = 0; ok && i < int'(header[27:20]); i++) begin
            logic [63:0] payload = sink.data[sink_mark+j+1+i/64];
            if (int'(payload[i%64]) != hfs_model_truth_bit(job.handle, index, i)) ok = 1'b0;
          end
          if (!ok) begin
            bad++;
            check(1'b0, $sformatf(
                  "%s: descriptor %0d carries a clean DCI under %04h, record %s",
                  job.name,
                  index,
                  hfs_model_truth_rnti(
                      job.handle, index
                  ),
                  header_text(
                      header
                  )
                  ));
          end
          found++;
        end else if (kind == 2) begin
          if (header[7:6] == 2'd0) begin
            bad++;
            check(1'b0, $sformatf(
                  "%s: descriptor %0d has nothing decodable, record %s",
                  job.name,
                  index,
                  header_text(
                      header
                  )
                  ));
          end
          absent++;
        end
        j += length;
      end
      check(bad == 0, $sformatf(
            "%s: truth of %0d found and %0d absent descriptors", job.name, found, absent));
    endfunction

    function void dump_records(tb_job job, int beats);
      int j = 0;
      int shown = 0;
      while (j < beats && shown < 60) begin
        logic [63:0] header = hfs_model_beat(job.handle, j);
        info($sformatf("  model record: %s", header_text(header)));
        j += record_beats(header);
        shown++;
      end
      j = 0;
      shown = 0;
      while (j < sink.data.size() - sink_mark && shown < 60) begin
        logic [63:0] header = sink.data[sink_mark+j];
        info($sformatf("  DUT record:   %s", header_text(header)));
        j += record_beats(header);
        shown++;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Random jobs
    // ------------------------------------------------------------------------

    function void random_llrs(tb_job job, int count);
      int profile = rng.range(0, 3);
      job.llr.delete();
      for (int i = 0; i < count; i++) begin
        case (profile)
          0: job.llr.push_back(rng.range(-32, 31));
          1: job.llr.push_back(rng.range(-3, 3));
          2: job.llr.push_back(rng.chance(50) ? -32 : 31);
          default:
          job.llr.push_back(rng.chance(85) ? (rng.chance(50) ? -32 : 31) : rng.range(-32, 31));
        endcase
      end
    endfunction

    function int random_descriptor(tb_job job, int cce_count, tb_job base);
      int kind = rng.range(0, 99);
      int level;
      int first;
      int payload;
      int list = rng.range(0, 3);
      int levels[5] = '{1, 2, 4, 8, 16};
      int word;

      if (kind < 12 && job.desc.size() != 0) begin
        // Same hypothesis key as an earlier descriptor
        word = job.desc[rng.range(0, job.desc.size()-1)];
        return (word & DESC_KEY_MASK) | (list << 24);
      end
      if (kind < 55 && base != null && base.desc.size() != 0) begin
        word = base.desc[rng.range(0, base.desc.size()-1)];
        if (rng.chance(20)) word = (word & DESC_KEY_MASK) | (list << 24);
        return word;
      end

      level   = levels[rng.range(0, 4)];
      first   = rng.chance(75) ? level * rng.range(0, (CCE_DEPTH / level) - 1) : rng.range(0, 31);
      payload = rng.range(A_MIN, (108 * level - 24) < A_MAX ? 108 * level - 24 : A_MAX);
      if (kind >= 88) begin
        // Invalid on purpose
        case (rng.range(
            0, 4
        ))
          0: level = rng.chance(50) ? 0 : 3 + 2 * rng.range(0, 13);
          1: payload = rng.chance(50) ? rng.range(0, A_MIN - 1) : rng.range(A_MAX + 1, 255);
          2: first = cce_count > level ? rng.range(cce_count - level + 1, 31) : rng.range(0, 31);
          3: begin
            level   = 1;
            payload = rng.range(85, 140);
          end
          default: first = rng.range(0, 31);
        endcase
      end
      word = desc_word(first, level, payload, list);

      // Bits outside the fields are ignored on write
      if (rng.chance(10)) word = word | (rng.next() & ~DESC_MASK);
      return word;
    endfunction

    function tb_job random_job(string name, bit any_list);
      tb_job job = new(name);
      tb_job base = null;
      int    cce_count;
      int    count;
      int    pick;

      if (committed.size() != 0 && rng.chance(50))
        base = committed[rng.range(0, committed.size()-1)];

      // Configuration, now and then one that START refuses
      job.mode      = rng.chance(6) ? 1 : 0;
      job.list_size = any_list ? rng.range(1, l_max) : 1;
      pick          = rng.range(0, 99);
      if (pick < 50) job.budget = QUEUE_DEPTH;
      else if (pick < 65) job.budget = rng.range(0, 63);
      else if (pick < 80) job.budget = rng.range(0, 3);
      else job.budget = rng.range(4, 47);
      if (rng.chance(3)) job.list_size = rng.chance(50) ? 0 : rng.range(l_max + 1, 15);
      if (rng.chance(2)) job.mode = rng.range(2, 3);

      // CORESET
      if (base != null && rng.chance(85)) begin
        job.llr = base.llr;
        if (rng.chance(15)) begin
          int keep = rng.range(1, job.llr.size());
          while (job.llr.size() > keep) void'(job.llr.pop_back());
        end
      end else begin
        cce_count = rng.chance(5) ? rng.range(33, 34) : rng.range(0, 32);
        count = LLRS_PER_CCE * cce_count + rng.range(-7, 7);
        if (count < 1) count = rng.range(1, 107);
        random_llrs(job, count);
      end
      cce_count = job.cce_count();

      // RNTI table
      if (base != null && rng.chance(90)) begin
        job.rnti = base.rnti;
        if (rng.chance(30)) job.rnti[rng.range(0, 31)] = int'(rng.next() & RNTI_MASK);
      end else begin
        for (int list = 0; list < RNTI_LISTS; list++) begin
          int enabled = rng.chance(15) ? 0 : rng.range(1, RNTI_PER_LIST);
          for (int k = 0; k < RNTI_PER_LIST; k++) begin
            int entry = RNTI_PER_LIST * list + k;
            int value = int'(rng.next() & 'hFFFF);
            if (k > 0 && rng.chance(10)) value = job.rnti[entry-1] & 'hFFFF;
            job.rnti[entry] = value | ((k < enabled || rng.chance(10)) ? 'h10000 : 0);
          end
        end
      end

      // Queue
      if (job.mode == 0) begin
        pick  = rng.range(0, 99);
        count = pick < 10 ? QUEUE_DEPTH : pick < 20 ? rng.range(0, 3) : rng.range(1, 20);
        for (int i = 0; i < count; i++) job.desc.push_back(random_descriptor(job, cce_count, base));
      end else if (rng.chance(5)) begin
        job.desc.push_back(random_descriptor(job, cce_count, base));
      end
      return job;
    endfunction

    function order_e random_order();
      return order_e'(rng.range(0, 2));
    endfunction

    function void randomize_flow();
      source.gap_percent   = rng.range(0, 50);
      source.gap_max       = rng.range(1, 8);
      sink.ready_percent   = rng.range(30, 100);
      sink.holdoff_percent = rng.chance(30) ? 1 : 0;
      sink.holdoff_min     = 20;
      sink.holdoff_max     = 600;
      apb.idle_percent     = rng.range(0, 50);
      apply_pins();
    endfunction

    function void apply_pins();
      if (pin_ready >= 0) sink.ready_percent = pin_ready;
      if (pin_holdoff >= 0) sink.holdoff_percent = pin_holdoff;
      if (pin_gap >= 0) source.gap_percent = pin_gap;
    endfunction
  endclass

  // ==========================================================================
  // Tests
  // ==========================================================================

  class tb_tests;
    tb_env env;
    bit    polling;
    bit    poll_running;

    function new(tb_env environment);
      env = environment;
    endfunction

    task automatic run(string name, string job_path);
      env.apply_pins();
      case (name)
        "job_file":     test_job_file(job_path);
        "regs":         test_regs();
        "empty_job":    test_empty_job();
        "random_job":   test_random(1'b0);
        "random_list":  test_random(1'b1);
        "start_order":  test_start_order();
        "reset_mid":    test_reset_mid();
        "backpressure": test_backpressure();
        "timing":       test_timing();
        "irq_race":     test_irq_race();
        default: begin
          // job_<case> runs dv/tests/cases/<case>.job
          if (name.len() > 4 && name.substr(0, 3) == "job_")
            test_job_file({env.cases_dir, "/", name.substr(4, name.len() - 1), ".job"});
          else check(1'b0, {"unknown test ", name});
        end
      endcase
    endtask

    // ------------------------------------------------------------------------
    // job_file
    // ------------------------------------------------------------------------

    task automatic test_job_file(string path);
      tb_job job = env.load_job(path);
      check(job != null, {"job file ", path, " read by the model"});
      if (job == null) return;
      env.source.gap_percent = 10;
      env.sink.ready_percent = 100;
      env.apply_pins();
      env.run_job(job, ORDER_AFTER);
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // regs
    // ------------------------------------------------------------------------

    task automatic test_regs();
      apb_driver apb = env.apb;
      logic [31:0] value;
      logic [31:0] words[$];
      logic [APB_ADDR_W-1:0] unmapped[$] = '{
          12'h034,
          12'h038,
          12'h07C,
          12'h0FC,
          12'h180,
          12'h1FC,
          12'h2C0,
          12'h2FC,
          12'h300,
          12'h800,
          12'hFFC
      };
      logic [APB_ADDR_W-1:0] read_only[$] = '{
          REG_ID,
          REG_PARAM,
          REG_STATUS,
          REG_CNT_DECODED,
          REG_CNT_DUPLICATE,
          REG_CNT_SKIPPED,
          REG_CNT_INVALID,
          REG_CNT_CYCLES,
          desc_addr(0),
          desc_addr(47)
      };
      logic [31:0] param = 32'(env.l_max_param) | (32'(QUEUE_DEPTH) << 16) | (32'(CCE_DEPTH) << 24);
      int refused[$];
      tb_job job;
      int errors;

      // Reset values
      apb.read(REG_ID, BLOCK_ID, '1, 1'b0, "ID");
      apb.read(REG_PARAM, param, '1, 1'b0, "PARAM");
      apb.read(REG_CTRL, 0, '1, 1'b0, "CTRL reads zero");
      apb.read(REG_JOB_CFG, JOB_CFG_RESET, '1, 1'b0, "JOB_CFG reset value");
      apb.read(REG_STATUS, 0, '1, 1'b0, "STATUS reset value");
      apb.read(REG_IRQ_STATUS, 0, '1, 1'b0, "IRQ_STATUS reset value");
      apb.read(REG_IRQ_ENABLE, 0, '1, 1'b0, "IRQ_ENABLE reset value");
      apb.read(REG_DESC_PUSH, 0, '1, 1'b0, "DESC_PUSH reads zero");
      for (int which = 0; which < 5; which++)
        apb.read(counter_addr(which), 0, '1, 1'b0, $sformatf("CNT %0d reset value", which));
      errors = checks_failed;
      for (int e = 0; e < RNTI_ENTRIES; e++) apb.read(rnti_addr(e), 0);
      for (int i = 0; i < QUEUE_DEPTH; i++) apb.read(desc_addr(i), 0);
      check(checks_failed == errors, "RNTI[0..31] and DESC[0..47] reset to zero");

      // Byte address bits 1:0 are ignored
      for (int low = 1; low < 4; low++)
        apb.read(REG_ID + 12'(low), BLOCK_ID, '1, 1'b0, $sformatf("ID at offset %0d", low));

      // RNTI table, with bits outside the fields
      errors = checks_failed;
      for (int e = 0; e < RNTI_ENTRIES; e++) words.push_back(env.rng.next());
      for (int e = 0; e < RNTI_ENTRIES; e++) apb.write(rnti_addr(e), words[e]);
      for (int e = 0; e < RNTI_ENTRIES; e++) apb.read(rnti_addr(e), words[e] & RNTI_MASK);
      apb.write(rnti_addr(7) + 2, 32'h0001_ABCD);
      apb.read(rnti_addr(7), 32'h0001_ABCD);
      check(checks_failed == errors, "RNTI[0..31] write and read back, unlisted bits zero");

      // JOB_CFG and IRQ_ENABLE
      value = env.rng.next();
      apb.write(REG_JOB_CFG, value);
      apb.read(REG_JOB_CFG, value & JOB_CFG_MASK, '1, 1'b0, "JOB_CFG read back");
      apb.write(REG_JOB_CFG, JOB_CFG_RESET);
      apb.write(REG_IRQ_ENABLE, 32'hFFFF_FFF8);
      apb.read(REG_IRQ_ENABLE, 0, '1, 1'b0, "IRQ_ENABLE ignores bits 31:3");
      apb.write(REG_IRQ_ENABLE, 32'h5);
      apb.read(REG_IRQ_ENABLE, 32'h5, '1, 1'b0, "IRQ_ENABLE read back");
      apb.write(REG_IRQ_ENABLE, 0);

      // Unmapped addresses
      errors = checks_failed;
      foreach (unmapped[i]) begin
        apb.read(unmapped[i], 0, '1, 1'b1);
        apb.write(unmapped[i], env.rng.next(), 4'b1111, 1'b1);
      end
      check(
          checks_failed == errors, $sformatf(
          "%0d unmapped addresses end reads and writes with pslverr and read zero", unmapped.size()
          ));

      // Partial strobes
      apb.write(REG_JOB_CFG, job_cfg_word(1, 3, 5), 4'b0111, 1'b1, "JOB_CFG strb 0111");
      apb.write(REG_JOB_CFG, job_cfg_word(1, 3, 5), 4'b0001, 1'b1, "JOB_CFG strb 0001");
      apb.write(REG_JOB_CFG, job_cfg_word(1, 3, 5), 4'b0000, 1'b1, "JOB_CFG strb 0000");
      apb.read(REG_JOB_CFG, JOB_CFG_RESET, '1, 1'b0, "JOB_CFG unchanged by refused writes");
      apb.write(rnti_addr(3), 32'h0001_1234, 4'b0011, 1'b1, "RNTI strb 0011");
      apb.read(rnti_addr(3), words[3] & RNTI_MASK, '1, 1'b0, "RNTI unchanged by a refused write");
      apb.write(REG_IRQ_ENABLE, 32'h7, 4'b1110, 1'b1, "IRQ_ENABLE strb 1110");
      apb.read(REG_IRQ_ENABLE, 0, '1, 1'b0, "IRQ_ENABLE unchanged");
      apb.write(REG_DESC_PUSH, desc_word(0, 1, 40, 0), 4'b1011, 1'b1, "DESC_PUSH strb 1011");
      apb.read(REG_STATUS, 0, 32'h003F_0000, 1'b0, "QUEUE_COUNT unchanged by a refused push");
      apb.write(REG_CTRL, 32'h1, 4'b0001, 1'b1, "CTRL.START with strb 0001");
      apb.read(REG_STATUS, 0, 32'h1, 1'b0, "no job after a refused START");

      // Read-only registers
      foreach (read_only[i]) begin
        logic [31:0] previous;
        apb.read_value(read_only[i], previous);
        apb.write(read_only[i], ~previous, 4'b1111, 1'b1, $sformatf(
                  "write to RO 0x%03h", read_only[i]));
        apb.read(read_only[i], previous, '1, 1'b0, "");
      end

      // CTRL commands
      apb.write(REG_CTRL, 0, 4'b1111, 1'b0, "CTRL with no command bit");
      apb.write(REG_CTRL, 32'hFFFF_FFF8, 4'b1111, 1'b0, "CTRL with only unlisted bits");
      apb.read(REG_STATUS, 0, '1, 1'b0, "STATUS unchanged by empty commands");
      refused = '{3, 5, 6, 7};
      foreach (refused[i])
        apb.write(REG_CTRL, 32'(refused[i]), 4'b1111, 1'b1, $sformatf("CTRL = %0d", refused[i]));
      apb.read(REG_STATUS, 0, '1, 1'b0, "STATUS unchanged by refused commands");
      apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, "DISCARD with nothing loaded");
      apb.read(REG_IRQ_STATUS, 0, '1, 1'b0, "no interrupt cause so far");

      // Queue push, read back, full queue and clear
      words.delete();
      errors = checks_failed;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        words.push_back(env.rng.next());
        apb.write(REG_DESC_PUSH, words[i]);
        apb.read(REG_STATUS, 32'(i + 1) << 16, 32'h003F_0000);
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) apb.read(desc_addr(i), words[i] & DESC_MASK);
      check(checks_failed == errors, "48 pushes read back in DESC[i] with QUEUE_COUNT counting");
      apb.write(REG_DESC_PUSH, 32'h0208_0103, 4'b1111, 1'b1, "49th push refused");
      apb.read(REG_STATUS, 32'(QUEUE_DEPTH) << 16, 32'h003F_0000, 1'b0, "QUEUE_COUNT stays 48");
      apb.read(desc_addr(47), words[47] & DESC_MASK, '1, 1'b0, "DESC[47] kept by the full queue");
      apb.write(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT), 4'b1111, 1'b0, "CLEAR_QUEUE");
      apb.read(REG_STATUS, 0, 32'h003F_0000, 1'b0, "QUEUE_COUNT 0 after CLEAR_QUEUE");
      errors = checks_failed;
      for (int i = 0; i < QUEUE_DEPTH; i++) apb.read(desc_addr(i), 0);
      check(checks_failed == errors, "DESC[i] zero after CLEAR_QUEUE");
      apb.write(REG_DESC_PUSH, words[5], 4'b1111, 1'b0, "push after CLEAR_QUEUE");
      apb.read(desc_addr(0), words[5] & DESC_MASK, '1, 1'b0, "push lands at position 0");
      apb.read(desc_addr(1), 0, '1, 1'b0, "DESC[1] zero past the count");
      apb.write(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT));

      // Refused STARTs raise CONFIG_ERR
      refused_start(job_cfg_word(0, 0, 48), 0, "LIST_SIZE 0");
      if (env.l_max_param < 15)
        refused_start(job_cfg_word(0, env.l_max_param + 1, 48), 0, "LIST_SIZE above L_MAX");
      refused_start(job_cfg_word(0, 15, 48), 0, "LIST_SIZE 15");
      refused_start(job_cfg_word(2, 1, 48), 0, "MODE 2");
      refused_start(job_cfg_word(3, 1, 48), 0, "MODE 3");
      refused_start(job_cfg_word(1, 1, 48), 1, "PBCH with a queued descriptor");
      apb.write(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT));
      apb.write(REG_JOB_CFG, JOB_CFG_RESET);

      // W1C and irq timing
      test_irq();

      // Locks while a job waits for its CORESET, then the job itself
      job = lock_job();
      test_locks(job);
      job.release_model();
    endtask

    task automatic refused_start(logic [31:0] cfg, int pushes, string what);
      logic [31:0] value;
      apb_driver apb = env.apb;
      for (int i = 0; i < pushes; i++) apb.write(REG_DESC_PUSH, desc_word(0, 8, 40, 0));
      apb.write(REG_JOB_CFG, cfg);
      apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, {"START refused, ", what});
      env.status(value);
      check(!value[STATUS_BUSY] && queue_count_of(value) == pushes, $sformatf(
            "%s: no job, queue kept (STATUS %08h)", what, value));
      apb.read(REG_IRQ_STATUS, 32'(1 << IRQ_CONFIG_ERR_BIT), '1, 1'b0, {what, ": CONFIG_ERR"});
      apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_CONFIG_ERR_BIT));
      apb.read(REG_IRQ_STATUS, 0, '1, 1'b0, "");
    endtask

    task automatic test_irq();
      apb_driver apb = env.apb;
      int        idle_percent = apb.idle_percent;
      apb.idle_percent = 0;
      check_irq_level(0, "irq low with nothing enabled");

      // A cause with its enable off
      apb.write(REG_JOB_CFG, job_cfg_word(0, 0, 48));
      apb.write(REG_CTRL, 32'h1, 4'b1111, 1'b1);
      apb.write(REG_JOB_CFG, JOB_CFG_RESET);
      check_irq_level(0, "irq low while CONFIG_ERR is not enabled");

      // Writes of zero and of other bits leave a W1C bit alone
      apb.write(REG_IRQ_STATUS, 0);
      apb.write(REG_IRQ_STATUS, 32'h3);
      apb.read(REG_IRQ_STATUS, 32'h4, '1, 1'b0, "CONFIG_ERR kept by writes of zero and other bits");

      // irq follows IRQ_ENABLE one cycle after the register
      apb.write(REG_IRQ_ENABLE, 32'h4);
      irq_after_write(1'b1, "irq rises one cycle after IRQ_ENABLE is set");
      apb.write(REG_IRQ_ENABLE, 32'h3);
      irq_after_write(1'b0, "irq falls one cycle after the enable is cleared");
      apb.write(REG_IRQ_ENABLE, 32'h4);
      irq_after_write(1'b1, "irq rises again");
      apb.write(REG_IRQ_STATUS, 32'h4);
      irq_after_write(1'b0, "irq falls one cycle after the W1C write");
      apb.read(REG_IRQ_STATUS, 0, '1, 1'b0, "CONFIG_ERR cleared by W1C");

      // A refused START with the enable on
      apb.write(REG_JOB_CFG, job_cfg_word(2, 1, 48));
      apb.write(REG_CTRL, 32'h1, 4'b1111, 1'b1);
      irq_after_write(1'b1, "irq rises one cycle after CONFIG_ERR is set by a refused START");
      apb.write(REG_IRQ_STATUS, 32'h7);
      irq_after_write(1'b0, "irq falls after clearing");
      apb.write(REG_IRQ_ENABLE, 0);
      apb.write(REG_JOB_CFG, JOB_CFG_RESET);
      apb.idle_percent = idle_percent;
    endtask

    // The write completed on the last edge, so the register holds its new
    // value in the next cycle and irq in the one after.
    task automatic irq_after_write(bit level, string what);
      bit previous;
      @(posedge env.vif.clk);
      previous = env.vif.irq;
      @(posedge env.vif.clk);
      check(previous == !level && env.vif.irq == level, $sformatf(
            "%s (irq %0d then %0d)", what, previous, env.vif.irq));
    endtask

    task automatic check_irq_level(bit level, string what);
      @(posedge env.vif.clk);
      check(env.vif.irq == level, what);
    endtask

    // Two valid descriptors over a small CORESET of random LLRs
    function tb_job lock_job();
      tb_job job = new("lock job");
      job.rnti[0]  = 'h1_1234;
      job.rnti[9]  = 'h1_BEEF;
      job.list_size = 1;
      job.budget    = 48;
      job.desc.push_back(desc_word(0, 2, 30, 0));
      job.desc.push_back(desc_word(2, 1, 20, 1));
      job.desc.push_back(desc_word(0, 2, 30, 1));
      env.random_llrs(job, LLRS_PER_CCE * 4);
      return job;
    endfunction

    task automatic test_locks(tb_job job);
      apb_driver        apb = env.apb;
      logic      [31:0] value;
      int               beats;

      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);
      env.configure(job);
      env.sink_mark = env.sink.data.size();
      env.start(job, 1'b0);
      env.wait_cycles(20);
      env.status(value);
      check(value[STATUS_BUSY] && !value[STATUS_LOADED] && queue_count_of(value) == 3, $sformatf(
            "job waits for its CORESET with BUSY 1 (STATUS %08h)", value));

      // Locked registers
      apb.write(REG_CTRL, 32'(1 << CTRL_START_BIT), 4'b1111, 1'b1, "START while busy");
      apb.read(REG_IRQ_STATUS, 0, 32'(1 << IRQ_CONFIG_ERR_BIT), 1'b0, "no CONFIG_ERR for it");
      apb.write(REG_JOB_CFG, job_cfg_word(1, 2, 7), 4'b1111, 1'b1, "JOB_CFG locked");
      apb.read(REG_JOB_CFG, job_cfg_word(job.mode, job.list_size, job.budget), '1, 1'b0,
               "JOB_CFG unchanged");
      apb.write(rnti_addr(0), 32'h0001_5555, 4'b1111, 1'b1, "RNTI locked");
      apb.read(rnti_addr(0), 32'h0001_1234, '1, 1'b0, "RNTI unchanged");
      apb.write(REG_DESC_PUSH, desc_word(4, 4, 50, 0), 4'b1111, 1'b1, "DESC_PUSH locked");
      apb.write(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT), 4'b1111, 1'b1, "CLEAR_QUEUE locked");
      apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b1, "DISCARD locked");
      apb.read(REG_STATUS, 32'(3) << 16, 32'h003F_0000, 1'b0, "queue unchanged while locked");
      apb.read(desc_addr(2), job.desc[2], '1, 1'b0, "DESC[2] readable while busy");

      // Still writable
      apb.write(REG_IRQ_ENABLE, 32'h3, 4'b1111, 1'b0, "IRQ_ENABLE writable while busy");
      apb.read(REG_IRQ_ENABLE, 32'h3, '1, 1'b0, "IRQ_ENABLE read back while busy");
      apb.write(REG_IRQ_STATUS, 32'h7, 4'b1111, 1'b0, "IRQ_STATUS writable while busy");
      apb.write(REG_IRQ_ENABLE, 32'h1);

      // Now the CORESET, and the job runs to the end
      env.send_stream(job);
      env.take_edge = env.source.last_edge;
      env.wait_done(job);
      env.check_job(job, beats);
    endtask

    // ------------------------------------------------------------------------
    // empty_job
    // ------------------------------------------------------------------------

    task automatic test_empty_job();
      tb_job        empty = new("empty job");
      tb_job        job;
      logic  [31:0] value;
      int           beats_before;

      // Right after reset, nothing loaded
      empty.list_size = env.l_max;
      empty.budget    = 0;
      env.run_job(empty, ORDER_AFTER);
      env.status(value);
      check(value[2:0] == 3'b000, $sformatf("empty job leaves STATUS idle (%08h)", value));

      // With a CORESET loaded, which the empty job leaves alone
      job           = env.random_job("job after empty jobs", 1'b0);
      job.mode      = 0;
      job.list_size = 1;
      job.budget    = 48;
      if (job.desc.size() == 0) job.desc.push_back(desc_word(0, 1, 20, 0));
      job.rnti[0] = 'h1_0042;
      env.load_stream(job);
      empty.release_model();
      empty.list_size = 1;
      empty.budget    = 48;
      beats_before    = env.sink.data.size();
      env.run_job(empty, ORDER_AFTER);
      env.wait_cycles(50);
      check(env.sink.data.size() == beats_before, "no record from the empty jobs");
      env.status(value);
      check(value[STATUS_LOADED] && cce_count_of(value
            ) == job.cce_count() && !env.vif.s_axis_tready, $sformatf(
            "empty job leaves LOADED and CCE_COUNT %0d, tready low (STATUS %08h)",
            job.cce_count(),
            value
            ));

      // A normal job takes the loaded CORESET
      job.build_model();
      begin
        int beats = hfs_model_run(job.handle, env.l_max);
        env.configure(job);
        env.sink_mark = env.sink.data.size();
        env.start(job, 1'b0);
        env.take_edge = env.start_edge;
        env.wait_done(job);
        env.check_job(job, beats);
      end
      job.release_model();
      empty.release_model();
    endtask

    // ------------------------------------------------------------------------
    // random_job
    // ------------------------------------------------------------------------

    task automatic test_random(bit any_list);
      int jobs = 16;
      void'($value$plusargs("jobs=%d", jobs));
      env.load_library();
      for (int n = 0; n < jobs; n++) begin
        tb_job  job = env.random_job($sformatf("random job %0d", n), any_list);
        order_e order = env.random_order();
        env.randomize_flow();
        info($sformatf(
             "%s: mode %0d L %0d budget %0d, %0d descriptors, %0d LLRs (%0d CCEs), order %s",
             job.name,
             job.mode,
             job.list_size,
             job.budget,
             job.desc.size(),
             job.llr.size(),
             job.cce_count(),
             order.name()
             ));
        env.run_job(job, order);
        job.release_model();
      end
    endtask

    // ------------------------------------------------------------------------
    // start_order
    // ------------------------------------------------------------------------

    task automatic test_start_order();
      tb_job                  first;
      tb_job                  second;
      tb_job                  third;
      logic            [31:0] value;
      bit                     aborted;
      int                     beats;
      longint unsigned        discard_edge;

      env.load_library();
      env.sink.ready_percent = 80;

      // START before the stream, then during it
      first = ordered_job("START before the stream");
      env.run_job(first, ORDER_AFTER);
      first.release_model();
      first = ordered_job("START during the stream");
      env.run_job(first, ORDER_DURING);
      first.release_model();

      // A second stream waits while a CORESET is loaded and unused
      first  = ordered_job("loaded CORESET");
      second = ordered_job("held-off CORESET");
      env.load_stream(first);
      fork
        env.source.send(second.llr, aborted);
      join_none
      env.wait_cycles(300);
      check(env.source.taken == 0 && env.source.active && !env.vif.s_axis_tready, $sformatf(
            "second stream held off while a CORESET is loaded (%0d beats taken)", env.source.taken
            ));
      env.status(value);
      check(value[STATUS_LOADED] && !value[STATUS_RECEIVING], $sformatf(
            "LOADED 1, RECEIVING 0 with the second stream held off (STATUS %08h)", value));

      // The first job takes its CORESET, the second stream waits for the job to end
      first.build_model();
      beats = hfs_model_run(first.handle, env.l_max);
      env.configure(first);
      env.sink_mark = env.sink.data.size();
      env.start(first, 1'b0);
      env.take_edge = env.start_edge;
      env.wait_done(first);
      check(env.source.taken == 0 || env.source.first_edge >= env.done_edge - 1, $sformatf(
            "no beat of the second stream taken before JOB_DONE (%0d taken)", env.source.taken));
      env.check_job(first, beats);
      while (env.source.active) @(posedge env.vif.clk);
      check(env.source.taken == second.beats(), "second stream taken after the job");
      env.status(value);
      check(value[STATUS_LOADED] && cce_count_of(value) == second.cce_count(), $sformatf(
            "second CORESET loaded, CCE_COUNT %0d (STATUS %08h)", second.cce_count(), value));

      // Two jobs back to back: the next CORESET is offered while a job runs
      second.build_model();
      beats = hfs_model_run(second.handle, env.l_max);
      third = ordered_job("back-to-back CORESET");
      env.configure(second);
      env.sink_mark = env.sink.data.size();
      env.start(second, 1'b0);
      env.take_edge = env.start_edge;
      fork
        env.source.send(third.llr, aborted);
      join_none
      env.wait_done(second);
      env.check_job(second, beats);
      while (env.source.active) @(posedge env.vif.clk);
      third.build_model();
      beats = hfs_model_run(third.handle, env.l_max);
      env.configure(third);
      env.sink_mark = env.sink.data.size();
      env.start(third, 1'b0);
      env.take_edge = env.start_edge;
      env.wait_done(third);
      env.check_job(third, beats);
      first.release_model();
      second.release_model();
      third.release_model();

      // DISCARD drops a loaded CORESET
      first  = ordered_job("discarded CORESET");
      second = ordered_job("CORESET after DISCARD");
      env.load_stream(first);
      env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0, "DISCARD");
      env.status(value);
      check(!value[STATUS_LOADED] && cce_count_of(value) == 0, $sformatf(
            "DISCARD clears LOADED and CCE_COUNT (STATUS %08h)", value));
      env.run_job(second, ORDER_BEFORE);
      first.release_model();
      second.release_model();

      // DISCARD during a stream has no effect on it. The DISCARD is written
      // after the fourth beat, so a drawn stream shorter than 16 beats is
      // redrawn longer, or its TLAST beat can be taken before the DISCARD.
      first = ordered_job("DISCARD during the stream");
      if (first.beats() < 16) env.random_llrs(first, LLRS_PER_BEAT * env.rng.range(16, 64));
      fork
        env.source.send(first.llr, aborted);
        begin
          while (env.source.taken < 4 && env.source.active) @(posedge env.vif.clk);
          env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, 1'b0,
                        "DISCARD during a stream");
          discard_edge = env.apb.last_edge;
        end
      join
      check(env.source.last_edge > discard_edge, $sformatf(
            "TLAST beat taken after the DISCARD (edges %0d and %0d)",
            env.source.last_edge,
            discard_edge
            ));
      env.status(value);
      check(value[STATUS_LOADED] && cce_count_of(value) == first.cce_count(), $sformatf(
            "stream in progress survives DISCARD (STATUS %08h)", value));
      first.build_model();
      beats = hfs_model_run(first.handle, env.l_max);
      env.configure(first);
      env.sink_mark = env.sink.data.size();
      env.start(first, 1'b0);
      env.take_edge = env.start_edge;
      env.wait_done(first);
      env.check_job(first, beats);
      first.release_model();

      // DISCARD swept across the TLAST beat
      discard_race();

      // A stream beyond 32 CCEs
      first = ordered_job("stream beyond 32 CCEs");
      env.random_llrs(first, CORESET_LLRS + 8 * env.rng.range(1, 20) + env.rng.range(0, 7));
      env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_STREAM_ERR_BIT));
      env.send_stream(first);
      env.status(value);
      check(value[STATUS_LOADED] && cce_count_of(value) == CCE_DEPTH, $sformatf(
            "long stream: LOADED, CCE_COUNT 32 (STATUS %08h)", value));
      env.apb.read(REG_IRQ_STATUS, 32'(1 << IRQ_STREAM_ERR_BIT), '1, 1'b0,
                   "long stream sets STREAM_ERR");
      check(env.vif.irq, "irq with STREAM_ERR enabled");
      env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_STREAM_ERR_BIT));
      first.build_model();
      beats = hfs_model_run(first.handle, env.l_max);
      env.configure(first);
      env.sink_mark = env.sink.data.size();
      env.start(first, 1'b0);
      env.take_edge = env.start_edge;
      env.wait_done(first);
      env.check_job(first, beats);
      first.release_model();
    endtask

    // DISCARD before TLAST or in its cycle leaves the stream loaded, and
    // DISCARD after it drops the CORESET.
    task automatic discard_race();
      tb_job                  job = ordered_job("DISCARD race");
      logic            [31:0] rdata;
      logic            [31:0] value;
      bit                     err;
      bit                     done;
      bit                     aborted;
      longint unsigned        tlast_at;

      for (int offset = -1; offset <= 1; offset++) begin
        env.source.pause_before = job.beats() - 1;
        env.source.resume_at    = '1;
        fork
          env.source.send(job.llr, aborted);
        join_none
        while (!env.source.paused) @(posedge env.vif.clk);
        tlast_at = env.vif.cycle + 4;
        env.source.resume_at = tlast_at;

        // Access phase in cycle tlast_at + offset
        while (env.vif.cycle + 1 < tlast_at + longint'(offset)) @(posedge env.vif.clk);
        env.apb.transfer(1'b1, REG_CTRL, 32'(1 << CTRL_DISCARD_BIT), 4'b1111, rdata, err, done);
        while (env.source.active) @(posedge env.vif.clk);
        env.source.pause_before = -1;
        env.status(value);
        check(done && !err && !aborted && env.source.last_edge == tlast_at + 1, $sformatf(
              "DISCARD offset %0d: DISCARD and TLAST taken as placed", offset), 1'b1);
        if (offset < 0)
          check(value[STATUS_LOADED] && cce_count_of(value) == job.cce_count(), $sformatf(
                "DISCARD a cycle before TLAST leaves the stream loaded (STATUS %08h)", value));
        else if (offset == 0)
          check(value[STATUS_LOADED] && cce_count_of(value) == job.cce_count(), $sformatf(
                "DISCARD in the TLAST cycle leaves the stream loaded (STATUS %08h)", value));
        else
          check(!value[STATUS_LOADED] && cce_count_of(value) == 0, $sformatf(
                "DISCARD a cycle after TLAST drops the CORESET (STATUS %08h)", value));
        if (value[STATUS_LOADED]) env.apb.write(REG_CTRL, 32'(1 << CTRL_DISCARD_BIT));
      end
      job.release_model();
    endtask

    // A PDCCH job over a committed CORESET with a few random descriptors
    function tb_job ordered_job(string name);
      tb_job job = env.random_job(name, 1'b0);
      job.mode      = 0;
      job.list_size = 1;
      job.budget    = 48;
      if (job.desc.size() == 0) job.desc.push_back(desc_word(0, 1, 20, 0));
      while (job.desc.size() > 12) void'(job.desc.pop_back());
      return job;
    endfunction

    // ------------------------------------------------------------------------
    // reset_mid
    // ------------------------------------------------------------------------

    task automatic test_reset_mid();
      tb_job        job;
      tb_job        next;
      logic  [31:0] value;
      bit           aborted;
      int           beats;

      env.load_library();

      // Reset in a job with traffic on all three ports
      job  = ordered_job("job cut by reset");
      next = ordered_job("stream cut by reset");
      job.desc.push_back(desc_word(0, 1, 20, 0));
      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);
      env.configure(job);
      env.sink.ready_percent = 50;
      env.load_stream(job);
      env.sink_mark = env.sink.data.size();
      env.start(job, 1'b0);
      fork
        env.source.send(next.llr, aborted);
      join_none
      polling = 1'b1;
      fork
        poll_status();
      join_none
      // The reset falls after some but not all record beats
      begin
        int target = env.sink_mark + env.rng.range(1, beats - 1);
        while (env.sink.data.size() < target) @(posedge env.vif.clk);
      end
      check(!env.vif.irq && env.source.active, $sformatf(
            "reset comes with the job and the next stream in flight (irq %0d, stream %0d)",
            env.vif.irq,
            env.source.active
            ));
      env.reset(env.rng.range(1, 6));
      polling = 1'b0;
      while (poll_running) @(posedge env.vif.clk);
      while (env.source.active) @(posedge env.vif.clk);
      check(aborted, "input stream cut by the reset");
      env.wait_cycles(2);
      after_reset("after a reset mid-job");
      job.release_model();
      next.release_model();

      // Reset in a half-received stream, with an access and an input beat in
      // the first cycle after it
      // A one-beat stream never shows RECEIVING, so such a draw is repeated
      job = ordered_job("half-received stream");
      while (job.beats() < 2) begin
        job.release_model();
        job = ordered_job("half-received stream");
      end
      env.source.gap_percent = 0;
      fork
        env.source.send(job.llr, aborted);
      join_none
      while (env.source.taken < job.beats() / 2) @(posedge env.vif.clk);
      env.status(value);
      check(value[STATUS_RECEIVING], $sformatf("RECEIVING in a half stream (STATUS %08h)", value));
      first_cycle_reset();
      job.release_model();

      // Reset with records held off at the output
      job = ordered_job("records held at reset");
      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);
      env.configure(job);
      env.sink.hold = 1'b1;
      env.load_stream(job);
      env.sink_mark = env.sink.data.size();
      env.start(job, 1'b0);
      while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
      env.wait_cycles(100);
      env.sink.hold          = 1'b0;
      env.sink.ready_percent = 100;
      env.reset(3);
      env.wait_cycles(200);
      check(env.sink.data.size() == env.sink_mark, "no record beat after the reset");
      after_reset("after a reset with records held");
      job.release_model();

      // A normal job
      job = ordered_job("job after the resets");
      env.run_job(job, ORDER_BEFORE);
      job.release_model();
    endtask

    // STATUS reads until told to stop; a reset may cut any of them short
    task automatic poll_status();
      logic [31:0] rdata;
      bit          err;
      bit          done;
      poll_running = 1'b1;
      while (polling) env.apb.transfer(1'b0, REG_STATUS, '0, 4'b0000, rdata, err, done);
      poll_running = 1'b0;
    endtask

    // Registers back at reset values, and no records left
    task automatic after_reset(string what);
      int errors = checks_failed;
      env.sink_mark = env.sink.data.size();
      env.apb.read(REG_STATUS, 0);
      env.apb.read(REG_JOB_CFG, JOB_CFG_RESET);
      env.apb.read(REG_IRQ_STATUS, 0);
      env.apb.read(REG_IRQ_ENABLE, 0);
      for (int which = 0; which < 5; which++) env.apb.read(counter_addr(which), 0);
      for (int e = 0; e < RNTI_ENTRIES; e++) env.apb.read(rnti_addr(e), 0);
      env.apb.read(desc_addr(0), 0);
      check(checks_failed == errors, {what, ": registers, queue and RNTI table at reset values"});
    endtask

    // A reset whose last cycle holds an APB setup phase and the first beat of
    // a new stream, so both complete in the first cycle after it. Without a
    // job, a random one over a committed CORESET follows the reset.
    task automatic first_cycle_reset(tb_job next = null);
      tb_job                  job = next != null ? next : ordered_job("stream after the reset");
      logic            [31:0] rdata;
      logic            [31:0] value;
      bit                     err;
      bit                     done;
      bit                     aborted;
      int                     cycles = env.rng.range(3, 6);
      longint unsigned        reset_edge;
      longint unsigned        release_edge;
      longint unsigned        access_edge;
      int                     beats;

      env.sink.ready_percent = 100;
      reset_edge = env.vif.cycle;
      fork
        env.reset(cycles);
        begin
          // The cut stream ends on the first reset edge
          @(posedge env.vif.clk);
          while (env.source.active) @(posedge env.vif.clk);
          fork
            begin
              env.source.hold_through_reset = 1'b1;
              env.source.send(job.llr, aborted);
              env.source.hold_through_reset = 1'b0;
            end
          join_none
          while (env.vif.cycle < reset_edge + longint'(cycles) - 1) @(posedge env.vif.clk);
          env.apb.transfer(1'b1, rnti_addr(0), 32'h0001_0042, 4'b1111, rdata, err, done, 1'b1);
          access_edge = env.apb.last_edge;
        end
      join
      release_edge = reset_edge + longint'(cycles);
      while (env.source.taken == 0) @(posedge env.vif.clk);
      check(done && !err && access_edge == release_edge + 1, $sformatf(
            "APB write completes in the first cycle after reset (edge %0d, release %0d)",
            access_edge,
            release_edge
            ));
      check(env.source.first_edge == release_edge + 1, $sformatf(
            "input beat taken in the first cycle after reset (edge %0d, release %0d)",
            env.source.first_edge,
            release_edge
            ));
      check(env.sink.data.size() == env.sink_mark && !env.vif.m_axis_tvalid,
            "output idle and ready after the reset, the cut job left no record");
      env.apb.read(rnti_addr(0), 32'h0001_0042, '1, 1'b0, "RNTI[0] written in that cycle");
      while (env.source.active) @(posedge env.vif.clk);
      check(!aborted && env.source.taken == job.beats(), "stream after the reset taken whole");
      env.status(value);
      check(value[STATUS_LOADED] && cce_count_of(value) == job.cce_count(), $sformatf(
            "only the new stream is loaded, CCE_COUNT %0d (STATUS %08h)", job.cce_count(), value));

      // The job over the new stream; the sink has been ready since the reset
      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);
      env.configure(job);
      env.sink_mark = env.sink.data.size();
      env.start(job, 1'b0);
      env.take_edge = env.start_edge;
      env.wait_done(job);
      env.check_job(job, beats);
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // backpressure
    // ------------------------------------------------------------------------

    task automatic test_backpressure();
      tb_job        job;
      logic  [31:0] value;
      int           beats;
      int           hold_cycles = 5000;

      env.load_library();
      void'($value$plusargs("hold=%d", hold_cycles));
      job = env.load_job({env.cases_dir, "/blind_l1.job"});
      if (job == null) begin
        job = env.random_job("held-off job", 1'b0);
        job.mode = 0;
        job.list_size = 1;
        if (job.desc.size() == 0) job.desc.push_back(desc_word(0, 1, 20, 0));
        job.build_model();
      end
      job.name = "held-off job";
      beats = hfs_model_run(job.handle, env.l_max);
      check(beats > 0, $sformatf("model gives %0d beats for the held-off job", beats));
      env.configure(job);
      env.sink.hold = 1'b1;
      env.load_stream(job);
      env.sink_mark = env.sink.data.size();
      env.start(job, 1'b0);
      env.take_edge = env.start_edge;
      env.wait_cycles(hold_cycles);
      env.status(value);
      check(value[STATUS_BUSY] && env.vif.m_axis_tvalid && env.sink.data.size() == env.sink_mark,
            $sformatf(
            "after %0d held cycles: BUSY 1, a beat waiting, none taken (STATUS %08h)",
            hold_cycles,
            value
            ));
      env.apb.read(REG_IRQ_STATUS, 0, 32'(1 << IRQ_JOB_DONE_BIT), 1'b0,
                   "no JOB_DONE while records are held");

      // Random ready with long hold-offs
      env.sink.hold            = 1'b0;
      env.sink.ready_percent   = 25;
      env.sink.holdoff_percent = 2;
      env.sink.holdoff_min     = 100;
      env.sink.holdoff_max     = 2000;
      env.wait_done(job);
      env.check_job(job, beats);
      check(env.sink.stability_errors == 0, "output beats stable under backpressure");
      job.release_model();

      // A random job under the same backpressure
      job = env.random_job("random job under backpressure", 1'b0);
      job.mode = 0;
      job.list_size = 1;
      env.run_job(job, ORDER_DURING);
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // irq_race
    // ------------------------------------------------------------------------

    // A W1C write of JOB_DONE is swept across the cycle in which the job ends.
    // The record beat is released on a known edge and the write's access
    // phase falls a chosen number of cycles later. The bit must end set when
    // the write takes effect before or with the event, and clear after it.
    task automatic test_irq_race();
      tb_job            job = new("race job");
      int               beats;
      int               ends                  [int];
      apb_driver        apb = env.apb;
      logic      [31:0] rdata;
      bit               err;
      bit               done;

      apb.idle_percent = 0;
      job.rnti[0]      = 'h1_0001;
      job.desc.push_back(desc_word(0, 3, 40, 0));
      env.random_llrs(job, LLRS_PER_BEAT);
      job.build_model();
      beats = hfs_model_run(job.handle, env.l_max);

      for (int offset = -2; offset <= 12; offset++) begin
        longint unsigned        release_at;
        longint unsigned        access_at;
        longint unsigned        irq_at = 0;
        logic            [31:0] status_after;
        bit                     expected;

        env.configure(job);
        env.load_stream(job);
        env.sink.hold_until = '1;
        env.sink_mark = env.sink.data.size();
        env.start(job, 1'b0);
        env.take_edge = env.start_edge;
        while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
        release_at = env.vif.cycle + 4;
        env.sink.hold_until = release_at;

        // Write issued so that its access phase is interval release_at + offset
        fork
          begin
            while (env.vif.cycle + 1 < release_at + longint'(offset)) @(posedge env.vif.clk);
            apb.transfer(1'b1, REG_IRQ_STATUS, 32'(1 << IRQ_JOB_DONE_BIT), 4'b1111, rdata, err,
                         done);
            access_at = apb.last_edge;
          end
          begin
            for (int wait_count = 0; wait_count < 40 && irq_at == 0; wait_count++) begin
              @(posedge env.vif.clk);
              if (env.vif.irq) irq_at = env.vif.cycle;
            end
          end
        join
        env.sink.hold_until = 0;
        apb.read_value(REG_IRQ_STATUS, status_after);
        check(irq_at != 0, $sformatf(
              "offset %0d: irq rises after the job ends (JOB_DONE must survive a W1C in its cycle)",
              offset
              ));

        // Access phase in interval access_at - 1, write effective at edge
        // access_at; JOB_DONE visible from interval irq_at - 2.
        expected = access_at <= irq_at - 2;
        if (irq_at != 0) begin
          ends[int'(irq_at-2-release_at)] = 1;
          check(status_after[IRQ_JOB_DONE_BIT] == expected && done && !err, $sformatf(
                {
                  "offset %0d: W1C effective at edge %0d, JOB_DONE set at edge %0d,",
                  " bit %0d expected %0d"
                },
                offset,
                access_at,
                irq_at - 2,
                status_after[IRQ_JOB_DONE_BIT],
                expected
                ));
        end
        apb.write(REG_IRQ_STATUS, 32'h7);
        check(env.sink.data.size() - env.sink_mark == beats, $sformatf(
              "offset %0d: the record came out", offset), 1'b1);
      end
      check(ends.size() == 1, $sformatf(
            "the job ends a fixed number of cycles after its last beat (%0d distinct)", ends.size()
            ));

      // A DESC_PUSH swept across the same cycle. BUSY in its access phase
      // decides, and a push that ends without pslverr must land.
      for (int offset = -2; offset <= 12; offset++) begin
        longint unsigned        release_at;
        longint unsigned        access_at;
        longint unsigned        irq_at = 0;
        logic            [31:0] word = desc_word(5, 2, 33, 1);
        logic            [31:0] status_after;
        bit                     refused;

        env.configure(job);
        env.load_stream(job);
        env.sink.hold_until = '1;
        env.sink_mark = env.sink.data.size();
        env.start(job, 1'b0);
        while (!env.vif.m_axis_tvalid) @(posedge env.vif.clk);
        release_at = env.vif.cycle + 4;
        env.sink.hold_until = release_at;
        fork
          begin
            while (env.vif.cycle + 1 < release_at + longint'(offset)) @(posedge env.vif.clk);
            apb.transfer(1'b1, REG_DESC_PUSH, word, 4'b1111, rdata, err, done);
            access_at = apb.last_edge;
          end
          begin
            for (int wait_count = 0; wait_count < 40 && irq_at == 0; wait_count++) begin
              @(posedge env.vif.clk);
              if (env.vif.irq) irq_at = env.vif.cycle;
            end
          end
        join
        env.sink.hold_until = 0;
        env.status(status_after);
        check(irq_at != 0, $sformatf("push offset %0d: the job ends", offset), 1'b1);

        // Access phase in interval access_at - 1, BUSY clear from irq_at - 2
        refused = access_at - 1 < irq_at - 2;
        check(done && err == refused && queue_count_of(status_after) == (err ? 0 : 1), $sformatf(
              {
                "push offset %0d: access phase in cycle %0d, job ends in cycle %0d,",
                " pslverr %0d expected %0d, QUEUE_COUNT %0d"
              },
              offset,
              access_at - 1,
              irq_at - 2,
              err,
              refused,
              queue_count_of(
                  status_after
              )
              ));
        if (!err) apb.read(desc_addr(0), word, '1, 1'b0, "pushed descriptor kept", 1'b1);
        apb.write(REG_CTRL, 32'(1 << CTRL_CLEAR_QUEUE_BIT));
        apb.write(REG_IRQ_STATUS, 32'h7);
      end
      job.release_model();
    endtask

    // ------------------------------------------------------------------------
    // timing
    // ------------------------------------------------------------------------

    // timing_worst.job holds 48 hypotheses with N = 512, L = 8 and A = 140,
    // eight level-4 DCIs and 40 candidates whose decodes run furthest. The
    // whole queue runs first, then each descriptor in a job of its own.
    task automatic test_timing();
      tb_job           job;
      int              words           [$];
      int              beats;
      int              singles = 0;
      longint unsigned worst = 0;
      int              worst_index = 0;

      job = env.load_job({env.cases_dir, "/timing_worst.job"});
      check(job != null, "timing_worst.job read for the timing job");
      if (job == null) return;
      check(env.l_max >= BOUND_LIST_SIZE && job.list_size == BOUND_LIST_SIZE, $sformatf(
            "timing job at list size %0d in a build of L_MAX %0d", job.list_size, env.l_max));
      if (env.l_max < job.list_size) return;
      job.name = "timing job";
      env.sink.ready_percent = 100;
      env.sink.holdoff_percent = 0;
      env.source.gap_percent = 0;

      // Whole queue
      beats = hfs_model_run(job.handle, env.l_max);
      check(hfs_model_cnt(job.handle, 0) == 48, "timing job decodes 48 hypotheses in the model");
      env.configure(job);
      env.load_stream(job);
      env.sink_mark = env.sink.data.size();
      env.start(job, 1'b0);
      env.take_edge = env.start_edge;
      env.wait_done(job);
      env.check_job(job, beats);
      check(env.done_edge - env.take_edge <= BOUND_JOB_48, $sformatf(
            "48 hypotheses end %0d cycles after the buffer was taken (bound %0d)",
            env.done_edge - env.take_edge,
            BOUND_JOB_48
            ));
      check(env.spacing_pairs == 47, $sformatf(
            "timing job: spacing timed between all 48 records (%0d pairs)", env.spacing_pairs));

      // One descriptor a job
      words = job.desc;
      foreach (words[i]) begin
        job.name = $sformatf("timing descriptor %0d", i);
        job.desc = '{words[i]};
        job.build_model();
        beats = hfs_model_run(job.handle, env.l_max);
        env.configure(job);
        env.load_stream(job);
        env.sink_mark = env.sink.data.size();
        env.start(job, 1'b0);
        env.take_edge = env.start_edge;
        env.wait_done(job);
        env.check_job(job, beats);
        singles += env.single_checks;
        if (env.single_checks != 0 && env.single_latency > worst) begin
          worst       = env.single_latency;
          worst_index = i;
        end
      end
      check(singles == words.size(), $sformatf(
            "%0d of %0d single-descriptor jobs timed from the take", singles, words.size()));
      info($sformatf(
           "timing: longest single-descriptor job, descriptor %0d, ends %0d cycles after the take",
           worst_index,
           worst
           ));
      job.release_model();
    endtask
  endclass

endpackage
