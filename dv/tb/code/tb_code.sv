// ----------------------------------------------------------------------------
// tb_code.sv : code constructor against the reference model
// ----------------------------------------------------------------------------

module tb_code;
  import hfs_pkg::*;
  import hfs_model_dpi_pkg::*;

  localparam int RANDOM_CASES = 160;
  localparam int STREAM_CASES = 120;
  localparam int RESET_ROUNDS = 12;
  localparam int HOLD_MAX = 150;
  localparam int REPORT_MAX = 8;
  localparam int TIMEOUT_CYCLES = 2000;
  localparam int AGG_E = 108;

  typedef struct {
    int    a;
    int    e;
    bit    pbch;
    string label;
  } code_case_t;

  // ==========================================================================
  // Clock, reset and device under test
  // ==========================================================================

  logic clk;
  logic rst_n;

  hfs_hyp_if hyp_bus ();
  hfs_code_if code_bus ();

  hfs_code_constructor u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .hyp  (hyp_bus),
      .code (code_bus)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int         passed;
  int         failed;
  int         reports;
  int         seed;
  string      test_name;
  int         observed_fd;

  int         build_count;
  int         build_max;
  int         build_total;
  int         overlap_count;

  code_case_t cases         [$];
  hyp_t       issued        [$];
  rm_mode_e   build_modes   [$];
  int         build_cycles  [$];

  task automatic report(input string text);
    if (reports < REPORT_MAX) $display("  mismatch: %s", text);
    reports++;
  endtask

  // Build length from accept to the first cycle the set could be valid, and
  // the mode of each build, taken from inside the constructor because
  // neither is on its ports.
  int build_start;
  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && u_dut.accept) build_start <= cycle;
    if (rst_n && u_dut.state == u_dut.BUILD_TOP) begin
      build_count <= build_count + 1;
      build_total <= build_total + (cycle + 2 - build_start);
      if (cycle + 2 - build_start > build_max) build_max <= cycle + 2 - build_start;
      build_modes.push_back(u_dut.rm_mode);
      build_cycles.push_back(cycle + 2 - build_start);
    end
    if (rst_n && u_dut.accept && code_bus.valid) overlap_count <= overlap_count + 1;
  end

  // ==========================================================================
  // Cases
  // ==========================================================================

  task automatic add_case(input int a, input int e, input bit pbch, input string label);
    code_case_t item;
    item.a     = a;
    item.e     = e;
    item.pbch  = pbch;
    item.label = label;
    cases.push_back(item);
  endtask

  // Both sides of 16K = 7E for levels 1 and 2, every size class, repetition
  // beyond N and beyond 3N, and both branches of the puncturing front T.
  task automatic add_directed();
    add_case(1, 32, 0, "N32 repetition");
    add_case(8, 32, 0, "N32 repetition");
    add_case(1, 26, 0, "N32 shortening");
    add_case(7, 31, 0, "N32 shortening K=E");
    add_case(1, 58, 0, "N64 puncturing");
    add_case(1, 60, 0, "N64 puncturing");
    add_case(2, 58, 0, "N64 shortening");
    add_case(10, 50, 0, "N64 shortening");
    add_case(3, 64, 0, "N64 repetition E=N");
    add_case(12, 72, 0, "N64 repetition beyond N");
    add_case(16, 72, 0, "N64 repetition beyond N");
    add_case(17, 72, 0, "N128 shortening");
    add_case(12, AGG_E, 0, "AL1 puncturing");
    add_case(23, AGG_E, 0, "AL1 puncturing at switch");
    add_case(24, AGG_E, 0, "AL1 shortening at switch");
    add_case(60, AGG_E, 0, "AL1 shortening");
    add_case(84, AGG_E, 0, "AL1 shortening K=E");
    add_case(5, 80, 0, "N128 puncturing small E");
    add_case(11, 80, 0, "N128 puncturing 16K=7E");
    add_case(10, 96, 0, "N128 puncturing 4E=3N");
    add_case(10, 97, 0, "N128 puncturing T rounded up");
    add_case(140, 387, 0, "N512 puncturing T rounded up");
    add_case(9, 95, 0, "N128 puncturing 4E<3N");
    add_case(56, 144, 0, "N128 repetition E=9/8 2^(c-1)");
    add_case(57, 144, 0, "N256 shortening 16K=9E");
    add_case(16, 144, 0, "N128 repetition beyond N");
    add_case(12, 2 * AGG_E, 0, "AL2 puncturing");
    add_case(70, 2 * AGG_E, 0, "AL2 puncturing at switch");
    add_case(71, 2 * AGG_E, 0, "AL2 shortening at switch");
    add_case(140, 2 * AGG_E, 0, "AL2 shortening");
    add_case(40, 256, 0, "N256 repetition E=N");
    add_case(1, 1728, 0, "N256 repetition 6.75N");
    add_case(1, 800, 0, "N256 repetition");
    add_case(12, 4 * AGG_E, 0, "AL4 puncturing");
    add_case(100, 4 * AGG_E, 0, "AL4 puncturing");
    add_case(140, 4 * AGG_E, 0, "AL4 puncturing");
    add_case(100, 300, 0, "N512 puncturing small E");
    add_case(140, 300, 0, "N512 shortening");
    add_case(12, 8 * AGG_E, 0, "AL8 repetition");
    add_case(140, 8 * AGG_E, 0, "AL8 repetition");
    add_case(12, 16 * AGG_E, 0, "AL16 repetition");
    add_case(140, 16 * AGG_E, 0, "AL16 repetition beyond 3N");
    add_case(PBCH_A, PBCH_E, 1, "PBCH");
  endtask

  // Half of the random cases keep E near K, where every size class and
  // rate-matching mode appears.
  task automatic add_random(input int count);
    int a;
    int e;
    for (int i = 0; i < count; i++) begin
      a = 1 + int'($urandom_range(A_MAX - 1));
      if (i % 2 == 0) begin
        e = a + CRC_W + int'($urandom_range(2 * (a + CRC_W)));
      end else begin
        e = a + CRC_W + int'($urandom_range(16 * AGG_E - a - CRC_W));
      end
      add_case(a, e, 0, "random");
    end
  endtask

  function automatic hyp_t make_hyp(input code_case_t item, input int index);
    hyp_t value;
    value.tag       = DESC_IDX_W'(index % QUEUE_DEPTH);
    value.pbch      = item.pbch;
    value.list_size = LIST_SIZE_W'(1 + $urandom_range(L_LIMIT - 1));
    value.first_cce = 5'($urandom_range(CCE_DEPTH - 1));
    value.agg_level = item.pbch ? 5'(PBCH_CCES) : 5'(item.e / AGG_E);
    value.e_len     = E_W'(item.e);
    value.a_len     = A_W'(item.a);
    value.k_len     = K_W'(item.a + CRC_W);
    value.rnti_set  = item.pbch ? 32'h1 : $urandom;
    return value;
  endfunction

  // ==========================================================================
  // Drivers
  // ==========================================================================

  // Valid is dropped only when a gap follows or the stream ends, so no
  // two assignments to it fall on one time step.
  task automatic issue(input hyp_t value, input int gap, input bit last);
    if (gap > 0) begin
      hyp_bus.valid <= 1'b0;
      repeat (gap) @(posedge clk);
    end
    hyp_bus.valid <= 1'b1;
    hyp_bus.hyp   <= value;
    issued.push_back(value);
    do @(negedge clk); while (!hyp_bus.ready);
    @(posedge clk);
    if (last) hyp_bus.valid <= 1'b0;
  endtask

  task automatic release_set(input int hold);
    repeat (hold) @(posedge clk);
    code_bus.done <= 1'b1;
    @(posedge clk);
    code_bus.done <= 1'b0;
  endtask

  // Ports are sampled at the falling edge, away from the DUT's updates.
  task automatic wait_valid(output bit timed_out);
    int waited = 0;
    timed_out = 0;
    @(negedge clk);
    while (!code_bus.valid) begin
      @(negedge clk);
      waited++;
      if (waited > TIMEOUT_CYCLES) begin
        timed_out = 1;
        return;
      end
    end
  endtask

  // ==========================================================================
  // Check of one table set against the model
  // ==========================================================================

  task automatic look_a(input logic [STAGE_W-1:0] stage, input logic [NODE_W-1:0] index,
                        output int node_type);
    code_bus.node_stage_a = stage;
    code_bus.node_index_a = index;
    #1;
    node_type = int'(code_bus.node_type_a);
  endtask

  // Checked sets by code size and rate-matching mode
  int size_mode_hits[N_LOG2_MAX+1][3];

  task automatic check_set(input code_case_t item, input hyp_t expected, output bit ok);
    int n_log2;
    int size;
    int k;
    int errors;
    int got;
    int want;
    string frozen_text;
    string pi_text;
    rm_mode_e mode;
    int cycles;
    int mirror;

    errors = 0;
    k      = item.a + CRC_W;
    n_log2 = hfs_model_code(item.a, item.e, int'(item.pbch));
    size   = 1 << n_log2;
    mode   = build_modes.size() > 0 ? build_modes.pop_front() : RM_REPETITION;
    cycles = build_cycles.size() > 0 ? build_cycles.pop_front() : -1;

    if (code_bus.hyp !== expected) begin
      report($sformatf("hypothesis tag %0d, expected tag %0d", code_bus.hyp.tag, expected.tag));
      errors++;
    end
    if (int'(code_bus.n_log2) != n_log2) begin
      report($sformatf("n %0d, model %0d", code_bus.n_log2, n_log2));
      errors++;
    end
    if (int'(mode) != hfs_model_code_rm_mode()) begin
      report($sformatf("mode %0d, model %0d", mode, hfs_model_code_rm_mode()));
      errors++;
    end
    if (int'(code_bus.crc_init) != hfs_model_code_crc_init()) begin
      report($sformatf("crc_init %06h, model %06h", code_bus.crc_init, hfs_model_code_crc_init()));
      errors++;
    end

    // Frozen mask from the leaves
    frozen_text = "";
    for (int position = 0; position < size; position++) begin
      look_a('0, NODE_W'(position), got);
      got = int'(got == int'(NODE_RATE0));
      want = hfs_model_code_frozen(position);
      frozen_text = {frozen_text, (got != 0) ? "1" : "0"};
      if (got != want) begin
        report($sformatf("frozen[%0d] %0d, model %0d", position, got, want));
        errors++;
      end
    end

    // Interleaver pattern
    pi_text = "";
    for (int index = 0; index < k; index++) begin
      code_bus.info_index = K_W'(index);
      #1;
      got = int'(code_bus.pi);
      want = hfs_model_code_pi(index);
      pi_text = {pi_text, (index == 0) ? "" : ",", $sformatf("%0d", got)};
      if (got != want) begin
        report($sformatf("pi(%0d) %0d, model %0d", index, got, want));
        errors++;
      end
    end

    // Every node of the tree, port b walking the stage backwards
    for (int stage = 0; stage <= n_log2; stage++) begin
      for (int index = 0; index < (size >> stage); index++) begin
        mirror = (size >> stage) - 1 - index;
        code_bus.node_stage_b = STAGE_W'(stage);
        code_bus.node_index_b = NODE_W'(mirror);
        look_a(STAGE_W'(stage), NODE_W'(index), got);
        want = hfs_model_code_node_type(stage, index);
        if (got != want) begin
          report($sformatf("node (%0d, %0d) type %0d, model %0d", stage, index, got, want));
          errors++;
        end
        got  = int'(code_bus.node_type_b);
        want = hfs_model_code_node_type(stage, mirror);
        if (got != want) begin
          report($sformatf("port b node (%0d, %0d) type %0d, model %0d", stage, mirror, got, want));
          errors++;
        end
      end
    end

    if (observed_fd != 0) begin
      $fdisplay(observed_fd, "case %0d %0d %0d n %0d mode %0d crc %06h frozen %s pi %s", item.a,
                item.e, item.pbch, code_bus.n_log2, mode, code_bus.crc_init, frozen_text, pi_text);
    end

    if (n_log2 >= N_LOG2_MIN && n_log2 <= N_LOG2_MAX && int'(mode) < 3) begin
      size_mode_hits[n_log2][int'(mode)]++;
    end

    ok = (errors == 0);
    $display("%s a=%0d e=%0d pbch=%0d n=%0d mode=%0d cycles=%0d %s", ok ? "pass" : "FAIL", item.a,
             item.e, item.pbch, n_log2, mode, cycles, item.label);
  endtask

  task automatic tally(input bit ok);
    if (ok) passed++;
    else failed++;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // One hypothesis at a time, released as soon as it is checked
  task automatic run_sequential(input int first, input int count);
    bit   ok;
    bit   timed_out;
    hyp_t value;
    for (int i = first; i < first + count; i++) begin
      value = make_hyp(cases[i], i);
      issue(value, int'($urandom_range(3)), 1'b1);
      void'(issued.pop_front());
      wait_valid(timed_out);
      if (timed_out) begin
        $display("FAIL a=%0d e=%0d: no table set", cases[i].a, cases[i].e);
        tally(0);
        continue;
      end
      check_set(cases[i], value, ok);
      tally(ok);
      @(posedge clk);
      release_set(0);
    end
  endtask

  // Back to back: the next hypothesis is built while the core holds a set
  task automatic run_stream(input int first, input int count);
    fork
      begin
        for (int i = first; i < first + count; i++) begin
          issue(make_hyp(cases[i], i), int'($urandom_range(4)), i == first + count - 1);
        end
      end
      begin
        bit   ok;
        bit   timed_out;
        hyp_t expected;
        for (int i = first; i < first + count; i++) begin
          wait_valid(timed_out);
          if (timed_out) begin
            $display("FAIL stream case %0d: no table set", i);
            tally(0);
            break;
          end
          expected = issued.pop_front();
          check_set(cases[i], expected, ok);
          tally(ok);
          @(posedge clk);
          release_set(int'($urandom_range(HOLD_MAX)));
        end
      end
    join
    if (overlap_count == 0) begin
      $display("FAIL stream: no hypothesis was accepted while a table set was held");
      tally(0);
    end else begin
      $display("pass stream: %0d hypotheses accepted while a table set was held", overlap_count);
      tally(1);
    end
  endtask

  // Reset in mid-build or with sets held, then a hypothesis waiting at the
  // first cycle after reset
  task automatic run_reset(input int first, input int count);
    bit   ok;
    bit   timed_out;
    bit   clean;
    hyp_t value;
    for (int round = 0; round < count; round++) begin
      int i = first + round;
      // Two hypotheses, so a late reset meets a held set and a finished build
      fork
        begin
          issue(make_hyp(cases[i], i), 0, 1'b0);
          issue(make_hyp(cases[i], i), 0, 1'b1);
        end
      join_none
      repeat (1 + $urandom_range(round % 2 == 0 ? 60 : 250)) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      disable fork;
      hyp_bus.valid <= 1'b0;
      issued.delete();
      build_modes.delete();
      build_cycles.delete();
      repeat (2) @(posedge clk);
      @(negedge clk);
      clean = !hyp_bus.ready && !code_bus.valid;

      @(posedge clk);
      value = make_hyp(cases[i+1], i + 1);
      hyp_bus.valid <= 1'b1;
      hyp_bus.hyp   <= value;
      rst_n         <= 1'b1;
      @(negedge clk);
      clean = clean && hyp_bus.ready && !code_bus.valid;
      @(posedge clk);
      hyp_bus.valid <= 1'b0;
      if (!clean) begin
        $display("FAIL reset round %0d: ready or valid wrong around reset", round);
        tally(0);
      end
      wait_valid(timed_out);
      if (timed_out) begin
        $display("FAIL reset round %0d: no table set after reset", round);
        tally(0);
        continue;
      end
      check_set(cases[i+1], value, ok);
      tally(ok);
      @(posedge clk);
      release_set(0);
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string observed;
    int directed;

    passed        = 0;
    failed        = 0;
    reports       = 0;
    build_count   = 0;
    build_max     = 0;
    build_total   = 0;
    overlap_count = 0;
    cycle         = 0;
    build_start   = 0;
    observed_fd   = 0;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if ($value$plusargs("observed=%s", observed)) begin
      observed_fd = $fopen(observed, "w");
      if (observed_fd == 0) $fatal(1, "tb_code: cannot write %s", observed);
    end
    void'($urandom(seed));

    add_directed();
    directed = cases.size();
    add_random(RANDOM_CASES);
    add_random(STREAM_CASES);
    add_random(RESET_ROUNDS + 1);

    rst_n                 = 1'b0;
    hyp_bus.valid         = 1'b0;
    hyp_bus.hyp           = '0;
    code_bus.done         = 1'b0;
    code_bus.node_stage_a = '0;
    code_bus.node_index_a = '0;
    code_bus.node_stage_b = '0;
    code_bus.node_index_b = '0;
    code_bus.info_index   = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (test_name == "all" || test_name == "single") begin
      $display("-- directed and random, one at a time");
      run_sequential(0, directed + RANDOM_CASES);
    end
    if (test_name == "all" || test_name == "stream") begin
      $display("-- back to back");
      run_stream(directed + RANDOM_CASES, STREAM_CASES);
    end
    if (test_name == "all" || test_name == "reset") begin
      $display("-- reset");
      run_reset(directed + RANDOM_CASES + STREAM_CASES, RESET_ROUNDS);
    end

    // N = 32 cannot puncture: K >= 25 and 16K <= 7E need E >= 58.
    $display("checked sets by N (repetition, puncturing, shortening):");
    for (int n = N_LOG2_MIN; n <= N_LOG2_MAX; n++) begin
      $display("  N=%0d: %0d %0d %0d", 1 << n, size_mode_hits[n][0], size_mode_hits[n][1],
               size_mode_hits[n][2]);
      for (int mode = 0; mode < 3; mode++) begin
        if (size_mode_hits[n][mode] == 0 && !(n == N_LOG2_MIN && mode == int'(RM_PUNCTURING)) &&
            (test_name == "all" || test_name == "single")) begin
          $display("FAIL coverage: no set with N=%0d and mode %0d", 1 << n, mode);
          tally(0);
        end
      end
    end

    if (observed_fd != 0) $fclose(observed_fd);
    if (build_count > 0) begin
      $display("build cycles: max %0d, mean %0d over %0d builds", build_max,
               build_total / build_count, build_count);
    end
    if (reports > REPORT_MAX) $display("%0d further mismatches not shown", reports - REPORT_MAX);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
