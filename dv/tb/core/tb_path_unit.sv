// ----------------------------------------------------------------------------
// tb_path_unit.sv : path unit against a reference of the selection
// ----------------------------------------------------------------------------

module tb_path_unit
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
);

  localparam int DECODES = 400;
  localparam int MAX_REPORTS = 20;
  localparam int CANDIDATES = 2 * L_MAX;
  localparam logic [CRC_W:0] CRC_POLY = 25'h1B2_B117;

  // ==========================================================================
  // Clock, reset and device under test
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hfs_cfg_if cfg ();
  hfs_decide_if #(.L_MAX(L_MAX)) decide ();
  hfs_outcome_if #(.L_MAX(L_MAX)) outcome ();

  hfs_path_unit #(
      .L_MAX(L_MAX)
  ) u_path_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.core),
      .decide (decide.path),
      .outcome(outcome.src)
  );

  // ==========================================================================
  // Reference path state
  // ==========================================================================

  typedef struct {
    bit                    live;
    int                    metric;
    bit [RNTI_ENTRIES-1:0] mask;
    bit [CRC_W-1:0]        acc;
    bit [A_MAX-1:0]        bits;
  } lane_t;

  lane_t                    ref_lane      [       L_MAX];
  int                       ref_list_size;
  bit                       ref_pbch;
  int                       ref_a_len;
  bit                       ref_stopped;
  bit          [RNTI_W-1:0] rnti_value    [RNTI_ENTRIES];

  // Expected response of the last selection
  bit          [ L_MAX-1:0] exp_live;
  int                       exp_parent    [       L_MAX];
  bit          [ L_MAX-1:0] exp_decided;
  bit                       exp_stop;

  int unsigned              errors;
  int unsigned              checks;
  int unsigned              selections;
  int unsigned              stops;
  int unsigned              ties;
  int unsigned              clones;
  int unsigned              flagged_kept;
  int unsigned              completed;
  int unsigned              passed;
  int unsigned              failed;
  int unsigned              check_errors;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR %0t: %s", $time, text);
  endfunction

  // A check passes when it adds no error.
  function automatic void tally(int unsigned errors_before);
    check_errors += errors - errors_before;
    if (errors == errors_before) passed++;
    else failed++;
  endfunction

  // r(e) = x^e mod g, bit p the coefficient of x^p
  function automatic bit [CRC_W-1:0] crc_row(int exponent);
    bit [CRC_W:0] value;
    value = 1;
    for (int step = 0; step < exponent; step++) begin
      value = value << 1;
      if (value[CRC_W]) value ^= CRC_POLY;
    end
    return value[CRC_W-1:0];
  endfunction

  function automatic void ref_start(int list_size, bit pbch, int a_len,
                                    bit [RNTI_ENTRIES-1:0] rnti_set, bit [CRC_W-1:0] crc_init);
    ref_list_size = list_size;
    ref_pbch      = pbch;
    ref_a_len     = a_len;
    ref_stopped   = 1'b0;
    foreach (ref_lane[lane]) begin
      ref_lane[lane].live   = (lane == 0);
      ref_lane[lane].metric = 0;
      ref_lane[lane].mask   = (lane == 0) ? (pbch ? RNTI_ENTRIES'(1) : rnti_set) : '0;
      ref_lane[lane].acc    = crc_init;
      ref_lane[lane].bits   = '0;
    end
  endfunction

  function automatic void ref_rate0(int penalty[L_MAX]);
    foreach (ref_lane[lane]) begin
      if (ref_lane[lane].live) ref_lane[lane].metric += penalty[lane];
    end
  endfunction

  // Payload bit or parity check of one path
  function automatic lane_t ref_handle(lane_t path, bit u, int pi);
    if (pi < ref_a_len) begin
      path.bits[pi] = u;
      if (u) path.acc ^= crc_row(ref_a_len + 23 - pi);
    end else begin
      int j;
      bit expected;
      j        = pi - ref_a_len;
      expected = path.acc[23-j];
      if (ref_pbch || j < 8) begin
        if (u != expected) path.mask = '0;
      end else begin
        for (int entry = 0; entry < RNTI_ENTRIES; entry++) begin
          if ((expected ^ rnti_value[entry][15-(j-8)]) != u) path.mask[entry] = 1'b0;
        end
      end
    end
    return path;
  endfunction

  // Selection of an information leaf (signed LLRs) or a fork step (magnitudes)
  function automatic void ref_select(bit fork_step, int llr[L_MAX], int pi);
    int    metric     [CANDIDATES];
    bit    kept       [CANDIDATES];
    int    order      [         $];
    int    live_count;
    int    keep;
    lane_t old_lane   [     L_MAX];
    bit    taken      [     L_MAX];
    int    free_lanes [         $];
    int    clone_from [         $];

    live_count = 0;
    foreach (ref_lane[lane]) begin
      old_lane[lane] = ref_lane[lane];
      live_count += int'(ref_lane[lane].live);
      for (int b = 0; b < 2; b++) begin
        int cost;
        if (fork_step) cost = (b != 0) ? llr[lane] : 0;
        else cost = (int'(llr[lane] < 0) != b) ? ((llr[lane] < 0) ? -llr[lane] : llr[lane]) : 0;
        metric[2*lane+b] = ref_lane[lane].metric + cost;
        kept[2*lane+b]   = 1'b0;
        if (ref_lane[lane].live) order.push_back(2 * lane + b);
      end
    end
    keep = (2 * live_count < ref_list_size) ? 2 * live_count : ref_list_size;

    // Insertion sort on (metric, index)
    for (int i = 1; i < order.size(); i++) begin
      int item;
      int at;
      item = order[i];
      at   = i;
      while (at > 0 && (metric[order[at-1]] > metric[item] ||
                        (metric[order[at-1]] == metric[item] && order[at-1] > item))) begin
        order[at] = order[at-1];
        at--;
      end
      order[at] = item;
    end
    for (int i = 0; i < keep; i++) kept[order[i]] = 1'b1;
    if (keep < order.size() && metric[order[keep-1]] == metric[order[keep]]) ties++;

    // Lanes
    exp_decided = '0;
    foreach (ref_lane[lane]) begin
      taken[lane]      = 1'b0;
      exp_parent[lane] = lane;
      if (kept[2*lane] || kept[2*lane+1]) begin
        bit u;
        u                     = !kept[2*lane];
        taken[lane]           = 1'b1;
        exp_decided[lane]     = u;
        ref_lane[lane]        = old_lane[lane];
        ref_lane[lane].live   = 1'b1;
        ref_lane[lane].metric = metric[2*lane+int'(u)];
        if (!fork_step) ref_lane[lane] = ref_handle(ref_lane[lane], u, pi);
        if (kept[2*lane] && kept[2*lane+1]) clone_from.push_back(lane);
      end else begin
        ref_lane[lane].live = 1'b0;
      end
    end
    for (int lane = 0; lane < ref_list_size; lane++) begin
      if (!taken[lane]) free_lanes.push_back(lane);
    end
    if (clone_from.size() > free_lanes.size()) fail("reference: more clones than free lanes");
    foreach (clone_from[i]) begin
      lane_t path;
      path        = old_lane[clone_from[i]];
      path.live   = 1'b1;
      path.metric = metric[2*clone_from[i]+1];
      if (!fork_step) path = ref_handle(path, 1'b1, pi);
      foreach (ref_lane[lane]) begin
        if (lane == free_lanes[i]) begin
          ref_lane[lane]    = path;
          exp_parent[lane]  = clone_from[i];
          exp_decided[lane] = 1'b1;
        end
      end
      clones++;
    end

    exp_live = '0;
    foreach (ref_lane[lane]) exp_live[lane] = ref_lane[lane].live;

    // Stop after a check that flags every live path
    exp_stop = 1'b0;
    if (!fork_step && pi >= ref_a_len) begin
      exp_stop = 1'b1;
      foreach (ref_lane[lane]) begin
        if (ref_lane[lane].live && ref_lane[lane].mask != '0) exp_stop = 1'b0;
        if (ref_lane[lane].live && ref_lane[lane].mask == '0) flagged_kept++;
      end
    end
    if (exp_stop) ref_stopped = 1'b1;
    selections++;
  endfunction

  function automatic void ref_bits(bit [L_MAX-1:0] value, int pi);
    foreach (ref_lane[lane]) begin
      if (ref_lane[lane].live) ref_lane[lane] = ref_handle(ref_lane[lane], value[lane], pi);
    end
  endfunction

  // ==========================================================================
  // Request driver
  // ==========================================================================

  int idle_percent;

  task automatic send(decide_op_e op);
    decide.op    = op;
    decide.valid = 1'b1;
    while (!decide.ready) @(negedge clk);
    @(negedge clk);
    decide.valid = 1'b0;
  endtask

  task automatic idle();
    while ($urandom_range(99) < idle_percent) @(negedge clk);
  endtask

  // The response of a selection comes before the next request.
  task automatic await_response();
    int          waited;
    int unsigned errors_before;
    waited        = 0;
    errors_before = errors;
    while (!decide.resp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 20) begin
        fail("no selection response");
        tally(errors_before);
        return;
      end
    end
    checks++;
    if (decide.live !== exp_live) begin
      fail($sformatf("live %b, expected %b", decide.live, exp_live));
    end
    if (decide.stop !== exp_stop) fail($sformatf("stop %b, expected %b", decide.stop, exp_stop));
    foreach (ref_lane[lane]) begin
      if (exp_live[lane] && (decide.parent[lane] !== LANE_W'(exp_parent[lane]) ||
                             decide.decided[lane] !== exp_decided[lane])) begin
        fail($sformatf(
             "lane %0d parent %0d bit %b, expected %0d %b",
             lane,
             decide.parent[lane],
             decide.decided[lane],
             exp_parent[lane],
             exp_decided[lane]
             ));
      end
    end
    if (exp_stop) stops++;
    tally(errors_before);
  endtask

  // LLR draw with many ties and full-scale values
  function automatic int draw_llr();
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return ($urandom_range(1) != 0) ? 127 : -127;
      2: return $urandom_range(3) - 1;
      default: return int'($urandom_range(254)) - 127;
    endcase
  endfunction

  task automatic select_step(bit fork_step, int pi);
    int llr[L_MAX];
    foreach (llr[lane]) begin
      llr[lane] = fork_step ? ($urandom_range(3) == 0 ? 0 : $urandom_range(127)) : draw_llr();
      decide.llr[lane] = LLR_W'(llr[lane]);
    end
    decide.pi = PI_W'(pi);
    ref_select(fork_step, llr, pi);
    send(fork_step ? DEC_FORK : DEC_INFO);
    await_response();
    idle();
  endtask

  // ==========================================================================
  // Outcome check
  // ==========================================================================

  int ready_percent;

  // Ready changes between the edges, so it is stable at every negedge.
  always @(posedge clk) begin
    #2;
    outcome.ready = ($urandom_range(99) < ready_percent);
  end

  typedef struct {
    lane_t                 lanes[L_MAX];
    bit                    stopped;
    bit                    pbch;
    logic [DESC_IDX_W-1:0] tag;
  } outcome_t;

  outcome_t expected_outcome[$];

  // Outcomes are checked as the builder would take them, so the next decode
  // can be requested while one is still waiting.
  initial
    forever begin
      outcome_t    expected;
      int unsigned errors_before;
      @(negedge clk);
      errors_before = errors;
      if (rst_n && outcome.valid && outcome.ready) begin
        checks++;
        if (expected_outcome.size() == 0) begin
          fail("outcome without a decode");
        end else begin
          expected = expected_outcome.pop_front();
          if (outcome.tag !== expected.tag || outcome.pbch !== expected.pbch) begin
            fail("outcome tag or pbch");
          end
          if (outcome.stopped !== expected.stopped) begin
            fail($sformatf("stopped %b, expected %b", outcome.stopped, expected.stopped));
          end
          foreach (expected.lanes[lane]) begin
            if (outcome.live[lane] !== expected.lanes[lane].live) begin
              fail($sformatf("outcome live lane %0d", lane));
            end
            if (expected.lanes[lane].live) begin
              if (outcome.metric[lane] !== METRIC_W'(expected.lanes[lane].metric)) begin
                fail($sformatf(
                     "lane %0d metric %0d, expected %0d",
                     lane,
                     outcome.metric[lane],
                     expected.lanes[lane].metric
                     ));
              end
              if (outcome.mask[lane] !== expected.lanes[lane].mask) begin
                fail($sformatf(
                     "lane %0d mask %h, expected %h",
                     lane,
                     outcome.mask[lane],
                     expected.lanes[lane].mask
                     ));
              end
              if (outcome.bits[lane] !== expected.lanes[lane].bits) begin
                fail($sformatf(
                     "lane %0d bits %h, expected %h",
                     lane,
                     outcome.bits[lane],
                     expected.lanes[lane].bits
                     ));
              end
            end
          end
        end
        tally(errors_before);
      end
    end

  function automatic void expect_outcome(logic [DESC_IDX_W-1:0] tag);
    outcome_t expected;
    expected.lanes   = ref_lane;
    expected.stopped = ref_stopped;
    expected.pbch    = ref_pbch;
    expected.tag     = tag;
    expected_outcome.push_back(expected);
  endfunction

  // ==========================================================================
  // One decode of random events
  // ==========================================================================

  task automatic run_decode(int index);
    int                      list_size;
    bit                      pbch;
    int                      a_len;
    bit   [RNTI_ENTRIES-1:0] rnti_set;
    bit   [       CRC_W-1:0] crc_init;
    int                      order        [$];
    logic [  DESC_IDX_W-1:0] tag;
    int                      parity_count;

    list_size            = (index < 3 * L_MAX) ? (index % L_MAX) + 1 : $urandom_range(L_MAX, 1);
    pbch                 = ($urandom_range(4) == 0);
    a_len                = pbch ? PBCH_A : $urandom_range(A_MAX, A_MIN);
    rnti_set             = {$urandom()} | RNTI_ENTRIES'(1);
    crc_init             = CRC_W'($urandom());
    tag                  = DESC_IDX_W'($urandom_range(QUEUE_DEPTH - 1));

    decide.hyp           = '0;
    decide.hyp.tag       = tag;
    decide.hyp.pbch      = pbch;
    decide.hyp.list_size = LIST_SIZE_W'(list_size);
    decide.hyp.a_len     = A_W'(a_len);
    decide.hyp.k_len     = K_W'(a_len + CRC_W);
    decide.hyp.rnti_set  = rnti_set;
    decide.crc_init      = crc_init;
    ref_start(list_size, pbch, a_len, rnti_set, crc_init);
    send(DEC_START);

    // Payload bits in a random order, parity bits spread late
    for (int i = 0; i < a_len; i++) order.push_back(i);
    order.shuffle();
    parity_count = (index % 2 == 0) ? CRC_W : $urandom_range(3);
    for (int j = CRC_W - parity_count; j < CRC_W; j++) begin
      order.insert($urandom_range(order.size(), order.size() / 2), a_len + j);
    end

    while (order.size() != 0 && !ref_stopped) begin
      int choice;
      choice = $urandom_range(9);
      if (choice < 2) begin
        int penalty[L_MAX];
        foreach (penalty[lane]) begin
          penalty[lane]        = ($urandom_range(2) == 0) ? 0 : $urandom_range(200);
          decide.penalty[lane] = METRIC_W'(penalty[lane]);
        end
        ref_rate0(penalty);
        send(DEC_RATE0);
        idle();
      end else if (choice < 4 && order[0] < a_len) begin
        // Rate-1 node: forks, then its payload bits
        int forks;
        int node_bits;
        forks = $urandom_range(L_MAX - 1);
        for (int step = 0; step < forks && step < list_size - 1; step++) select_step(1'b1, 0);
        node_bits = $urandom_range(4, 1);
        while (node_bits != 0 && order.size() != 0 && order[0] < a_len) begin
          bit [L_MAX-1:0] value;
          value       = L_MAX'($urandom());
          decide.bits = value;
          decide.pi   = PI_W'(order[0]);
          ref_bits(value, order[0]);
          send(DEC_BIT);
          idle();
          void'(order.pop_front());
          node_bits--;
        end
      end else begin
        select_step(1'b0, order.pop_front());
      end
    end

    expect_outcome(tag);
    send(DEC_END);
    if (!ref_stopped) completed++;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    string       test;
    int unsigned seed;

    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_path_unit: test %s, seed %0d, L_MAX %0d", test, seed, L_MAX);

    if (test != "random") begin
      $display("tb_path_unit: unknown test %s", test);
      $display("0 passed, 1 failed");
      $fatal(1);
    end

    foreach (rnti_value[entry]) begin
      rnti_value[entry]     = RNTI_W'($urandom());
      cfg.rnti_value[entry] = rnti_value[entry];
    end
    // Two entries with one value
    rnti_value[5]     = rnti_value[3];
    cfg.rnti_value[5] = rnti_value[3];

    decide.valid      = 1'b0;
    decide.op         = DEC_START;
    decide.hyp        = '0;
    decide.crc_init   = '0;
    decide.llr        = '0;
    decide.penalty    = '0;
    decide.bits       = '0;
    decide.pi         = '0;
    ready_percent     = 50;
    idle_percent      = 20;

    rst_n             = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < DECODES; index++) begin
      ready_percent = (index % 4 == 0) ? 100 : 40;
      idle_percent  = (index % 3 == 0) ? 0 : 25;
      run_decode(index);
    end

    ready_percent = 100;
    repeat (4) @(negedge clk);
    if (expected_outcome.size() != 0) fail("last outcome not presented");

    $display("tb_path_unit: %0d decodes, %0d checks, %0d selections, %0d ties at the cut", DECODES,
             checks, selections, ties);
    $display("tb_path_unit: %0d clones, %0d stops, %0d completed, %0d flagged lanes kept", clones,
             stops, completed, flagged_kept);
    if (ties < 20 || stops < 20 || completed < 20 ||
        (L_MAX > 1 && (clones < 100 || flagged_kept < 20))) begin
      $display("tb_path_unit: coverage incomplete");
      failed++;
    end
    if (errors > check_errors) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

endmodule
