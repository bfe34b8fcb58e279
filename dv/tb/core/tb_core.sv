// ----------------------------------------------------------------------------
// tb_core.sv : decode core against the reference model
// ----------------------------------------------------------------------------

module tb_core
  import hfs_pkg::*;
  import hfs_model_dpi_pkg::*;
#(
    parameter int L_MAX = 8
);

  localparam int STAGES = N_LOG2_MAX + 1;
  localparam int HYP_BOUND = 2400;
  localparam int STALL_LIMIT = 40000;
  localparam int RATE_OVERHEAD = 4;

  // Channel pattern of a hypothesis
  typedef enum int {
    CHAN_RANDOM,
    CHAN_ZEROS,
    CHAN_FULL_SCALE,
    CHAN_CLEAN,
    CHAN_CLEAN_FULL,
    CHAN_WRONG_RNTI,
    CHAN_KINDS
  } chan_kind_e;

  // ==========================================================================
  // Clock, reset and device under test
  // ==========================================================================

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  hfs_cfg_if cfg ();
  hfs_code_if code ();
  hfs_chan_if chan ();
  hfs_outcome_if #(.L_MAX(L_MAX)) outcome ();
  hfs_bank_if #(.L_MAX(L_MAX)) bank ();
  hfs_store_if store ();

  hfs_scl_core #(
      .L_MAX(L_MAX)
  ) u_scl_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.core),
      .code   (code.dst),
      .chan   (chan.reader),
      .bank   (bank.core),
      .outcome(outcome.src)
  );

  hfs_bank_array #(
      .L_MAX(L_MAX)
  ) u_bank_array (
      .clk  (clk),
      .rst_n(rst_n),
      .bank (bank.array),
      .store(store.array)
  );

  // ==========================================================================
  // CORESET store reader
  // ==========================================================================
  // The store is filled during reset and then locked, and random reads run
  // against the core for the whole test. Every granted read is checked, so a
  // core write that strays into the store rows shows up as well.

  logic        [STORE_ROW_BITS-1:0] store_rows         [STORE_ROWS];
  bit                               store_loaded;
  int                               store_read_percent;
  int unsigned                      store_reads;
  int unsigned                      store_denials;
  int unsigned                      store_errors;

  initial begin
    bit                     granted;
    logic [STORE_ROW_W-1:0] granted_row;

    store.locked       = 1'b0;
    store.we           = 1'b0;
    store.waddr        = '0;
    store.wdata        = '0;
    store.re           = 1'b0;
    store.raddr        = '0;
    store_loaded       = 1'b0;
    store_read_percent = 50;
    store_reads        = 0;
    store_denials      = 0;
    store_errors       = 0;
    granted            = 1'b0;
    granted_row        = '0;

    // Fill
    @(negedge clk);
    for (int row = 0; row < STORE_ROWS; row++) begin
      for (int x = 0; x < ROW_LLRS; x++) begin
        store_rows[row][LLR_IN_W*x+:LLR_IN_W] = LLR_IN_W'($urandom());
      end
      store.we    = 1'b1;
      store.waddr = STORE_ROW_W'(row);
      store.wdata = store_rows[row];
      @(negedge clk);
    end
    store.we     = 1'b0;
    store.locked = 1'b1;
    store_loaded = 1'b1;

    // Reads, each held until granted
    forever begin
      @(negedge clk);
      if (granted) begin
        store_reads++;
        if (store.rdata[0] !== store_rows[granted_row] ||
            store.rdata[1] !== store_rows[granted_row+1]) begin
          store_errors++;
          $error("store rows %0d and %0d read back wrong", granted_row, granted_row + 1);
        end
        store.re = 1'b0;
        granted  = 1'b0;
      end
      if (!store.re && rst_n && ($urandom_range(99) < store_read_percent)) begin
        store.re    = 1'b1;
        store.raddr = STORE_ROW_W'($urandom_range(STORE_ROWS - 2));
      end
      #1;
      if (store.re && !store.grant) store_denials++;
      if (store.grant) begin
        granted     = 1'b1;
        granted_row = store.raddr;
      end
    end
  end

  // Bypass and claim counts
  int unsigned result_bypasses;
  int unsigned late_bypasses;
  int unsigned idle_claims;

  always @(posedge clk) begin
    if (rst_n && bank.re && !u_scl_core.issue_valid) idle_claims <= idle_claims + 1;
    if (rst_n && u_scl_core.u_datapath.exec_valid) begin
      if ((|u_scl_core.u_datapath.exec_bypass_a) || (|u_scl_core.u_datapath.exec_bypass_b))
        result_bypasses <= result_bypasses + 1;
      if ((|u_scl_core.u_datapath.exec_late_a) || (|u_scl_core.u_datapath.exec_late_b))
        late_bypasses <= late_bypasses + 1;
    end
  end

  // Walk waits behind a held outcome
  // A last row is held back when the request queue has no room for the
  // result it would bring, which happens only while an outcome is held.
  localparam logic [3:0] WALK_COMPLETE = 4'd10;
  localparam logic [3:0] WALK_END = 4'd12;

  int unsigned complete_waits;
  int unsigned end_waits;
  int unsigned held_claims;

  always @(posedge clk) begin
    if (rst_n) begin
      if ((u_scl_core.u_sequencer.state == WALK_COMPLETE) && !u_scl_core.u_sequencer.walk_over
          && !u_scl_core.issue_valid)
        complete_waits <= complete_waits + 1;
      if ((u_scl_core.u_sequencer.state == WALK_END) && (u_scl_core.u_sequencer.queue_count != '0))
        end_waits <= end_waits + 1;
      if (bank.re && u_scl_core.issue_last && !u_scl_core.u_sequencer.room)
        held_claims <= held_claims + 1;
    end
  end

  // ==========================================================================
  // Hypotheses
  // ==========================================================================

  class hypothesis;
    int                            index;
    int                            a_len;
    int                            e_len;
    bit                            pbch;
    int                            list_size;
    int                            n_log2;
    int                            rm_mode;
    bit         [RNTI_ENTRIES-1:0] rnti_set;
    bit         [       CRC_W-1:0] crc_init;
    int                            node        [STAGES] [N_MAX];
    int                            pi          [ K_MAX];
    int                            llr         [ N_MAX];
    chan_kind_e                    kind;

    // Transmitted block, for clean codewords
    int                            entry;
    bit         [       A_MAX-1:0] payload;

    // Expected outcome
    bit                            stopped;
    bit         [       L_MAX-1:0] live;
    bit         [RNTI_ENTRIES-1:0] mask        [ L_MAX];
    int                            metric      [ L_MAX];
    bit         [       A_MAX-1:0] bits        [ L_MAX];
    int                            selections;

    // Cycle at which both the tables and the channel were there, and the
    // modelled rate-recovery time of the channel
    int                            start_cycle;
    int                            fill_cycles;

    function string describe();
      return $sformatf(
          "hyp %0d: A %0d E %0d N %0d L %0d %s %s",
          index,
          a_len,
          e_len,
          1 << n_log2,
          list_size,
          pbch ? "pbch" : "pdcch",
          kind.name()
      );
    endfunction
  endclass

  hypothesis                code_queue     [           $];
  hypothesis                chan_queue     [           $];
  hypothesis                outcome_queue  [           $];

  int                       model_job;
  bit          [RNTI_W-1:0] rnti_value     [RNTI_ENTRIES];
  int unsigned              errors;
  int unsigned              passed;
  int unsigned              compare_errors;
  int unsigned              failed;
  int unsigned              made;
  int unsigned              max_reports;

  function automatic void fail(string text);
    errors++;
    if (errors <= max_reports) $display("ERROR %0t: %s", $time, text);
  endfunction

  // ==========================================================================
  // Coverage of the walk
  // ==========================================================================

  int unsigned covered_list     [L_LIMIT + 1] [STAGES];
  int unsigned covered_kind     [ CHAN_KINDS];
  int unsigned covered_stopped;
  int unsigned covered_clean;
  int unsigned rate1_then_leaf;
  int unsigned rate1_then_rate0;
  int unsigned leaf_then_rate1;
  int unsigned rate1_nodes;
  int unsigned rate0_nodes;

  // The walk of rules 1 to 4, by an explicit stack, noting what follows a
  // rate-1 node. Forks only happen for L > 1.
  function automatic void cover_walk(hypothesis hyp);
    int stack_stage[$];
    int stack_index[$];
    int previous;
    previous = -1;
    stack_stage.push_back(hyp.n_log2);
    stack_index.push_back(0);
    while (stack_stage.size() != 0) begin
      int stage;
      int index;
      int kind;
      int node;
      stage = stack_stage.pop_back();
      index = stack_index.pop_back();
      node  = hyp.node[stage][index];
      if (node == int'(NODE_RATE0)) kind = 0;
      else if (stage >= 1 && stage <= 4 && node == int'(NODE_RATE1)) kind = 1;
      else if (stage == 0) kind = 2;
      else kind = 3;

      if (kind == 3) begin
        stack_stage.push_back(stage - 1);
        stack_index.push_back(2 * index + 1);
        stack_stage.push_back(stage - 1);
        stack_index.push_back(2 * index);
      end else begin
        if (hyp.list_size > 1) begin
          if (previous == 1 && kind == 2) rate1_then_leaf++;
          if (previous == 1 && kind == 0 && stage > 0) rate1_then_rate0++;
          if (previous == 2 && kind == 1) leaf_then_rate1++;
        end
        if (kind == 1) rate1_nodes++;
        if (kind == 0 && stage > 0) rate0_nodes++;
        previous = kind;
      end
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Sub-block interleaver pattern
  // verilog_format: off
  localparam int SUBBLOCK_PATTERN[32] = '{
      0,  1,  2,  4,  3,  5,  6,  7,  8, 16,  9, 17, 10, 18, 11, 19,
     12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31
  };
  // verilog_format: on

  function automatic int subblock(int m, int n);
    return SUBBLOCK_PATTERN[(32*m)/n] * (n / 32) + (m % (n / 32));
  endfunction

  function automatic int clip(int value);
    return (value > LLR_MAX) ? LLR_MAX : (value < -LLR_MAX) ? -LLR_MAX : value;
  endfunction

  // Codeword of a payload through the model's tables, as channel LLRs of
  // magnitude level plus noise. Punctured and shortened positions get what
  // rate recovery would give them.
  function automatic void encode(hypothesis hyp, bit [RNTI_W-1:0] rnti, int level, int noise);
    int             n;
    bit [CRC_W-1:0] acc;
    bit             block[K_MAX];
    bit             word [N_MAX];
    int             k;

    n   = 1 << hyp.n_log2;
    acc = hyp.crc_init;
    for (int i = 0; i < hyp.a_len; i++) begin
      hyp.payload[i] = 1'($urandom());
      block[i]       = hyp.payload[i];
      if (hyp.payload[i]) acc ^= CRC_W'(hfs_model_crc_row(hyp.a_len + 23 - i));
    end
    for (int j = 0; j < CRC_W; j++) begin
      block[hyp.a_len+j] = acc[23-j];
      if (!hyp.pbch && j >= 8) block[hyp.a_len+j] ^= rnti[15-(j-8)];
    end

    k = 0;
    for (int position = 0; position < n; position++) begin
      word[position] = 1'b0;
      if (hfs_model_code_frozen(position) == 0) begin
        word[position] = block[hyp.pi[k]];
        k++;
      end
    end
    if (k != hyp.a_len + CRC_W) fail($sformatf("%s: %0d information positions", hyp.describe(), k));

    for (int half = 1; half < n; half *= 2) begin
      for (int base = 0; base < n; base += 2 * half) begin
        for (int x = base; x < base + half; x++) word[x] ^= word[x+half];
      end
    end

    for (int position = 0; position < n; position++) begin
      int value;
      value = level + int'($urandom_range(2 * noise)) - noise;
      hyp.llr[position] = clip(word[position] ? -value : value);
    end
    for (int m = 0; m < n; m++) begin
      if (hyp.rm_mode == int'(RM_PUNCTURING) && m < n - hyp.e_len) hyp.llr[subblock(m, n)] = 0;
      if (hyp.rm_mode == int'(RM_SHORTENING) && m >= hyp.e_len) hyp.llr[subblock(m, n)] = LLR_MAX;
    end
  endfunction

  function automatic hypothesis make(int a_len, int e_len, bit pbch, int list_size,
                                     chan_kind_e kind);
    hypothesis hyp;
    int        n;

    hyp           = new();
    hyp.index     = made++;
    hyp.a_len     = a_len;
    hyp.e_len     = e_len;
    hyp.pbch      = pbch;
    hyp.list_size = list_size;
    hyp.kind      = kind;

    // Tables
    hyp.n_log2    = hfs_model_code(a_len, e_len, int'(pbch));
    hyp.rm_mode   = hfs_model_code_rm_mode();
    hyp.crc_init  = CRC_W'(hfs_model_code_crc_init());
    n             = 1 << hyp.n_log2;
    for (int stage = 0; stage <= hyp.n_log2; stage++) begin
      for (int index = 0; index < (n >> stage); index++) begin
        hyp.node[stage][index] = hfs_model_code_node_type(stage, index);
      end
    end
    for (int k = 0; k < a_len + CRC_W; k++) hyp.pi[k] = hfs_model_code_pi(k);

    // RNTI set, and the entry a clean PDCCH block is sent with
    hyp.entry    = $urandom_range(RNTI_ENTRIES - 1);
    hyp.rnti_set = RNTI_ENTRIES'($urandom()) | (RNTI_ENTRIES'(1) << hyp.entry);

    // Channel
    case (kind)
      CHAN_RANDOM: begin
        for (int p = 0; p < n; p++) hyp.llr[p] = int'($urandom_range(254)) - LLR_MAX;
      end
      CHAN_ZEROS: begin
        for (int p = 0; p < n; p++) begin
          hyp.llr[p] = ($urandom_range(9) < 8) ? 0 : int'($urandom_range(4)) - 2;
        end
      end
      CHAN_FULL_SCALE: begin
        for (int p = 0; p < n; p++) hyp.llr[p] = ($urandom_range(1) != 0) ? LLR_MAX : -LLR_MAX;
      end
      CHAN_CLEAN: encode(hyp, rnti_value[hyp.entry], 24, 20);
      CHAN_CLEAN_FULL: encode(hyp, rnti_value[hyp.entry], LLR_MAX, 0);
      default: begin
        bit [RNTI_W-1:0] wrong;
        bit              clash;
        do begin
          wrong = RNTI_W'($urandom());
          clash = 1'b0;
          foreach (rnti_value[entry]) clash |= (rnti_value[entry] == wrong);
        end while (clash);
        encode(hyp, wrong, 24, 20);
      end
    endcase

    // Reference decode
    for (int p = 0; p < n; p++) hfs_model_chan_set(p, hyp.llr[p]);
    hfs_model_decode(model_job, list_size, int'(hyp.rnti_set), int'(pbch));
    hyp.stopped    = hfs_model_out_stopped() != 0;
    hyp.selections = hfs_model_out_selections();
    for (int lane = 0; lane < L_MAX; lane++) begin
      hyp.live[lane]   = hfs_model_out_live(lane) != 0;
      hyp.mask[lane]   = RNTI_ENTRIES'(hfs_model_out_mask(lane));
      hyp.metric[lane] = hfs_model_out_metric(lane);
      hyp.bits[lane]   = '0;
      for (int i = 0; i < a_len; i++) hyp.bits[lane][i] = hfs_model_out_bit(lane, i) != 0;
    end

    cover_walk(hyp);
    covered_list[list_size][hyp.n_log2]++;
    covered_kind[kind]++;
    if (hyp.stopped) covered_stopped++;

    code_queue.push_back(hyp);
    chan_queue.push_back(hyp);
    outcome_queue.push_back(hyp);
    return hyp;
  endfunction

  // ==========================================================================
  // Code tables, a testbench model of the constructor
  // ==========================================================================

  int node_table[STAGES] [N_MAX];
  int pi_table  [ K_MAX];

  always_comb begin
    code.node_type_a = node_type_e'(node_table[code.node_stage_a][code.node_index_a]);
    code.node_type_b = node_type_e'(node_table[code.node_stage_b][code.node_index_b]);
    code.pi          = PI_W'(pi_table[code.info_index]);
  end

  int code_gap;

  initial begin
    hypothesis hyp;
    code.valid    = 1'b0;
    code.hyp      = '0;
    code.n_log2   = '0;
    code.crc_init = '0;
    forever begin
      while (code_queue.size() == 0) @(negedge clk);
      hyp                = code_queue.pop_front();
      node_table         = hyp.node;
      pi_table           = hyp.pi;
      code.hyp           = '0;
      code.hyp.tag       = DESC_IDX_W'(hyp.index % QUEUE_DEPTH);
      code.hyp.pbch      = hyp.pbch;
      code.hyp.list_size = LIST_SIZE_W'(hyp.list_size);
      code.hyp.agg_level = 5'((hyp.e_len % LLRS_PER_CCE == 0) ? hyp.e_len / LLRS_PER_CCE : 0);
      code.hyp.e_len     = E_W'(hyp.e_len);
      code.hyp.a_len     = A_W'(hyp.a_len);
      code.hyp.k_len     = K_W'(hyp.a_len + CRC_W);
      code.hyp.rnti_set  = hyp.pbch ? RNTI_ENTRIES'(1) : hyp.rnti_set;
      code.n_log2        = N_LOG2_W'(hyp.n_log2);
      code.crc_init      = hyp.crc_init;
      code.valid         = 1'b1;
      if (cycle > hyp.start_cycle) hyp.start_cycle = cycle;

      @(negedge clk);
      // The copy is released at the edge that ends the done pulse.
      while (!code.done) @(negedge clk);
      @(posedge clk);
      #1 code.valid = 1'b0;
      repeat ($urandom_range(code_gap) + 1) @(negedge clk);
    end
  end

  // ==========================================================================
  // Channel buffer
  // ==========================================================================

  logic [LLR_W-1:0] channel[N_MAX];

  // Read data is registered, as in the buffer.
  always @(posedge clk) begin
    if (chan.re) begin
      for (int x = 0; x < ROW_LLRS; x++) begin
        chan.rdata_a[x] <= channel[ROW_LLRS*int'(chan.raddr_a)+x];
        chan.rdata_b[x] <= channel[ROW_LLRS*int'(chan.raddr_b)+x];
      end
    end
  end

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) chan.re |-> chan.full)
  else $error("channel read while the buffer is not full");

  // Rate recovery is modelled by its fill time, one 16-LLR row of the
  // larger of E and N a cycle.
  int chan_released;

  initial begin
    hypothesis hyp;
    chan.full    = 1'b0;
    chan_released = 0;
    foreach (channel[position]) channel[position] = '0;
    forever begin
      int fill;
      while (chan_queue.size() == 0) @(negedge clk);
      hyp = chan_queue.pop_front();
      fill = ((hyp.e_len > (1 << hyp.n_log2) ? hyp.e_len : (1 << hyp.n_log2)) + ROW_LLRS - 1) /
          ROW_LLRS + RATE_OVERHEAD;
      hyp.fill_cycles = fill;
      while (cycle < chan_released + fill) @(negedge clk);
      for (int position = 0; position < (1 << hyp.n_log2); position++) begin
        channel[position] = LLR_W'(hyp.llr[position]);
      end
      chan.full = 1'b1;
      if (cycle > hyp.start_cycle) hyp.start_cycle = cycle;
      @(negedge clk);
      while (!chan.release_buf) @(negedge clk);
      @(posedge clk);
      #1 chan.full = 1'b0;
      chan_released = cycle;
    end
  end

  // ==========================================================================
  // Outcome check
  // ==========================================================================

  int ready_percent;
  int last_outcome_cycle;
  int progress_cycle;
  int selections_seen;
  int worst_latency;
  int worst_period;
  int bound_hypotheses;
  bit bound_check;

  bit ready_hold;

  always @(posedge clk) begin
    #2;
    outcome.ready = !ready_hold && ($urandom_range(99) < ready_percent);
  end

  // Selections counted at the path unit, whose instance name is fixed.
  always @(posedge clk) begin
    if (u_scl_core.u_path_unit.op_start) selections_seen <= 0;
    else if (u_scl_core.u_path_unit.commit) selections_seen <= selections_seen + 1;
  end

  // Selections whose cut falls between two candidates of equal metric
  int unsigned cut_ties;

  initial
    forever begin
      bit tie;
      @(negedge clk);
      if (rst_n && u_scl_core.u_path_unit.commit) begin
        tie = 1'b0;
        for (int kept = 0; kept < 2 * L_MAX; kept++) begin
          for (int dropped = 0; dropped < 2 * L_MAX; dropped++) begin
            if (u_scl_core.u_path_unit.u_path_prune.kept[kept] &&
              !u_scl_core.u_path_unit.u_path_prune.kept[dropped] &&
              u_scl_core.u_path_unit.u_path_prune.candidate_valid[dropped] &&
              u_scl_core.u_path_unit.u_path_prune.candidate_metric[kept] ==
              u_scl_core.u_path_unit.u_path_prune.candidate_metric[dropped])
              tie = 1'b1;
          end
        end
        if (tie) cut_ties++;
      end
    end

  function automatic int winner(hypothesis hyp);
    int best;
    best = -1;
    for (int lane = 0; lane < L_MAX; lane++) begin
      bit qualifies;
      qualifies = outcome.live[lane] &&
          (hyp.pbch ? (outcome.mask[lane] == RNTI_ENTRIES'(1)) : outcome.mask[lane][hyp.entry]);
      if (qualifies && (best < 0 || outcome.metric[lane] < outcome.metric[best])) best = lane;
    end
    return best;
  endfunction

  function automatic void compare(hypothesis hyp);
    int unsigned errors_before;
    int          best;
    errors_before = errors;

    if (outcome.tag !== DESC_IDX_W'(hyp.index % QUEUE_DEPTH) || outcome.pbch !== hyp.pbch) begin
      fail($sformatf("%s: tag %0d pbch %b", hyp.describe(), outcome.tag, outcome.pbch));
    end
    if (outcome.stopped !== hyp.stopped) begin
      fail($sformatf("%s: stopped %b, expected %b", hyp.describe(), outcome.stopped, hyp.stopped));
    end
    if (outcome.live !== hyp.live) begin
      fail($sformatf("%s: live %b, expected %b", hyp.describe(), outcome.live, hyp.live));
    end
    for (int lane = 0; lane < L_MAX; lane++) begin
      if (!hyp.live[lane]) continue;
      if (outcome.metric[lane] !== METRIC_W'(hyp.metric[lane])) begin
        fail($sformatf(
             "%s: lane %0d metric %0d, expected %0d",
             hyp.describe(),
             lane,
             outcome.metric[lane],
             hyp.metric[lane]
             ));
      end
      if (outcome.mask[lane] !== hyp.mask[lane]) begin
        fail($sformatf(
             "%s: lane %0d mask %h, expected %h",
             hyp.describe(),
             lane,
             outcome.mask[lane],
             hyp.mask[lane]
             ));
      end
      if (outcome.bits[lane] !== hyp.bits[lane]) begin
        fail($sformatf(
             "%s: lane %0d bits %h, expected %h",
             hyp.describe(),
             lane,
             outcome.bits[lane],
             hyp.bits[lane]
             ));
      end
    end
    if (selections_seen != hyp.selections) begin
      fail($sformatf(
           "%s: %0d selections, expected %0d", hyp.describe(), selections_seen, hyp.selections));
    end

    // A clean block decodes to its payload, whatever the model says.
    if (hyp.kind == CHAN_CLEAN || hyp.kind == CHAN_CLEAN_FULL) begin
      best = winner(hyp);
      if (best < 0) begin
        fail($sformatf("%s: clean block not found", hyp.describe()));
      end else if (outcome.bits[best] !== hyp.payload) begin
        fail($sformatf(
             "%s: clean block decoded to %h, sent %h",
             hyp.describe(),
             outcome.bits[best],
             hyp.payload
             ));
      end else begin
        covered_clean++;
      end
    end

    compare_errors += errors - errors_before;
    if (errors == errors_before) passed++;
    else failed++;
  endfunction

  initial begin
    hypothesis hyp;
    bit        valid_before;
    valid_before = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && outcome.valid && !valid_before) begin
        if (outcome_queue.size() != 0) begin
          int latency;
          int period;
          latency = cycle - outcome_queue[0].start_cycle;
          period = cycle - last_outcome_cycle;
          last_outcome_cycle = cycle;
          if (bound_check) begin
            bound_hypotheses++;
            if (latency + outcome_queue[0].fill_cycles > worst_latency) begin
              worst_latency = latency + outcome_queue[0].fill_cycles;
            end
            if (bound_hypotheses > 1 && period > worst_period) worst_period = period;
          end
        end
      end
      valid_before = outcome.valid && !outcome.ready;
      if (rst_n && outcome.valid && outcome.ready) begin
        progress_cycle = cycle;
        if (outcome_queue.size() == 0) begin
          fail("outcome without a hypothesis");
        end else begin
          hyp = outcome_queue.pop_front();
          compare(hyp);
        end
      end
    end
  end

  // ==========================================================================
  // Test phases
  // ==========================================================================

  // Code points: A, E for every mother code size and rate-matching mode
  localparam int POINTS = 16;
  // verilog_format: off
  localparam int POINT_A[POINTS] = '{
        1,  6,  8, 30, 20,  12,  40, 25,  12,  60, 100, 140, 140,  140,  32,  64
  };
  localparam int POINT_E[POINTS] = '{
       32, 32, 64, 60, 64, 108, 108, 90, 216, 216, 216, 432, 864, 1728, 864, 432
  };
  // verilog_format: on

  task automatic drain();
    progress_cycle = cycle;
    while (outcome_queue.size() != 0) begin
      @(negedge clk);
      if (cycle - progress_cycle > STALL_LIMIT) begin
        fail($sformatf(
             "no outcome for %0d cycles, %0d hypotheses left, next %s",
             STALL_LIMIT,
             outcome_queue.size(),
             outcome_queue[0].describe()
             ));
        failed += outcome_queue.size();
        outcome_queue.delete();
        return;
      end
    end
  endtask

  // Every list size, every code point, every channel kind
  task automatic run_sweep();
    for (int list_size = 1; list_size <= L_MAX; list_size++) begin
      for (int point = 0; point < POINTS; point++) begin
        for (int kind = 0; kind < int'(CHAN_KINDS); kind++) begin
          bit pbch;
          pbch = (POINT_A[point] == PBCH_A && POINT_E[point] == PBCH_E && kind % 2 == 0);
          void'(make(POINT_A[point], POINT_E[point], pbch, list_size, chan_kind_e'(kind)));
        end
      end
      drain();
    end
  endtask

  // Random code points, list sizes and channels
  task automatic run_random(int count);
    for (int i = 0; i < count; i++) begin
      int a_len;
      int e_len;
      bit pbch;
      pbch = ($urandom_range(7) == 0);
      if (pbch) begin
        a_len = PBCH_A;
        e_len = PBCH_E;
      end else begin
        case ($urandom_range(
            2
        ))
          0: begin
            e_len = $urandom_range(120, 32);
            a_len = $urandom_range(e_len - CRC_W < 40 ? e_len - CRC_W : 40, 1);
          end
          1: begin
            e_len = LLRS_PER_CCE << $urandom_range(4);
            a_len = $urandom_range(A_MAX, A_MIN);
            if (a_len + CRC_W > e_len) a_len = e_len - CRC_W;
          end
          default: begin
            e_len = $urandom_range(1728, 100);
            a_len = $urandom_range(A_MAX, A_MIN);
            if (a_len + CRC_W > e_len) a_len = e_len - CRC_W;
          end
        endcase
      end
      void'(make(
          a_len,
          e_len,
          pbch,
          $urandom_range(
              L_MAX, 1
          ),
          chan_kind_e'($urandom_range(
              int'(CHAN_KINDS) - 1))
      ));
      if (code_queue.size() > 16) drain();
    end
    drain();
  endtask

  // Worst-case hypotheses back to back with the output always ready
  task automatic run_bound();
    int list_size;
    list_size     = L_MAX;
    ready_percent = 100;
    code_gap      = 0;
    drain();
    bound_check = 1'b1;
    for (int i = 0; i < 12; i++) begin
      int e_len;
      e_len = (i % 3 == 0) ? 432 : (i % 3 == 1) ? 864 : 1728;
      void'(make(A_MAX, e_len, 1'b0, list_size, (i % 2 == 0) ? CHAN_CLEAN : CHAN_RANDOM));
    end
    drain();
    bound_check = 1'b0;
  endtask

  // Outcomes held for hundreds of cycles, so that the next decode queues its
  // requests behind them. The A = 6, 22, 38, 64, 82 and 94 points begin with
  // a rate-0 node and a rate-1 node of two payload bits, whose bits fill the
  // queue at L = 1. The level-4 points begin with rate-0 nodes at stages 7, 6
  // and 5, which fill it at every list size.
  localparam int HOLD_POINTS = 6;
  // verilog_format: off
  localparam int HOLD_A[HOLD_POINTS] = '{ 6, 22, 38, 64,  82,  94};
  localparam int HOLD_E[HOLD_POINTS] = '{32, 48, 64, 90, 108, 120};
  // verilog_format: on

  bit hold_active;

  // Each outcome waits 100 to 900 cycles and is then taken at once.
  initial
    forever begin
      @(negedge clk);
      if (hold_active && ready_hold && outcome.valid) begin
        repeat ($urandom_range(900, 100)) @(negedge clk);
        ready_hold = 1'b0;
        do @(negedge clk); while (!(outcome.valid && outcome.ready));
        ready_hold = 1'b1;
      end
    end

  task automatic run_holdoff();
    ready_percent = 100;
    ready_hold    = 1'b1;
    hold_active   = 1'b1;
    for (int round = 0; round < 4; round++) begin
      chan_kind_e kind;
      int         a_len;
      for (int point = 0; point < HOLD_POINTS; point++) begin
        kind = chan_kind_e'($urandom_range(int'(CHAN_KINDS) - 1));
        void'(make(HOLD_A[point], HOLD_E[point], 1'b0, 1, kind));
      end
      for (int list_size = 1; list_size <= L_MAX; list_size *= 2) begin
        kind  = chan_kind_e'($urandom_range(int'(CHAN_KINDS) - 1));
        a_len = $urandom_range(40, 12);
        void'(make(a_len, 432, 1'b0, list_size, kind));
      end
      drain();
    end
    hold_active = 1'b0;
    ready_hold  = 1'b0;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    string       test;
    int unsigned seed;
    bit          covered;

    if (!$value$plusargs("test=%s", test)) test = "sweep";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reports=%d", max_reports)) max_reports = 12;
    process::self().srandom(seed);
    $display("tb_core: test %s, seed %0d, L_MAX %0d", test, seed, L_MAX);

    model_job = hfs_model_new();
    foreach (rnti_value[entry]) begin
      rnti_value[entry]     = RNTI_W'($urandom());
      cfg.rnti_value[entry] = rnti_value[entry];
      hfs_model_set_rnti(model_job, entry, int'(rnti_value[entry]), 1);
    end
    cfg.rnti_value[9] = rnti_value[2];
    rnti_value[9]     = rnti_value[2];
    hfs_model_set_rnti(model_job, 9, int'(rnti_value[2]), 1);

    ready_percent   = 50;
    ready_hold      = 1'b0;
    hold_active     = 1'b0;
    complete_waits  = 0;
    end_waits       = 0;
    held_claims     = 0;
    code_gap        = 3;
    bound_check     = 1'b0;
    cycle           = 0;
    rst_n           = 1'b0;
    result_bypasses = 0;
    late_bypasses   = 0;
    idle_claims     = 0;
    repeat (4) @(negedge clk);
    wait (store_loaded);
    @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "sweep": begin
        run_sweep();
        covered = 1'b1;
        for (int list_size = 1; list_size <= L_MAX; list_size++) begin
          for (int n_log2 = N_LOG2_MIN; n_log2 <= N_LOG2_MAX; n_log2++) begin
            if (covered_list[list_size][n_log2] == 0) begin
              $display("tb_core: no hypothesis with L %0d and N %0d", list_size, 1 << n_log2);
              covered = 1'b0;
            end
          end
        end
        for (int kind = 0; kind < int'(CHAN_KINDS); kind++) begin
          if (covered_kind[kind] == 0) covered = 1'b0;
        end
        if (covered_stopped == 0 || covered_clean == 0 || rate1_nodes == 0 || rate0_nodes == 0 ||
            (L_MAX > 1 && cut_ties == 0))
          covered = 1'b0;
        if (late_bypasses == 0 || result_bypasses == 0) covered = 1'b0;
        if (L_MAX > 1 && (rate1_then_leaf == 0 || rate1_then_rate0 == 0 || leaf_then_rate1 == 0))
          covered = 1'b0;
      end
      "random": begin
        run_random(240);
        covered = covered_stopped != 0 && covered_clean != 0 && late_bypasses != 0;
      end
      "bound": begin
        run_bound();
        $display("tb_core: N 512, L %0d, A 140: worst %0d cycles a hypothesis back to back", L_MAX,
                 worst_period);
        $display("tb_core: N 512, L %0d, A 140: worst %0d cycles from rate recovery to outcome",
                 L_MAX, worst_latency);
        covered = bound_hypotheses == 12;
        if (L_MAX == L_LIMIT && (worst_period > HYP_BOUND || worst_latency > HYP_BOUND)) begin
          fail($sformatf("hypothesis takes more than %0d cycles", HYP_BOUND));
        end
      end
      "holdoff": begin
        run_holdoff();
        $display("tb_core: %0d complete waits, %0d end waits, %0d read claims with a row held",
                 complete_waits, end_waits, held_claims);
        covered = complete_waits != 0 && held_claims != 0;
        if (end_waits != 0) fail("a request queued at the end of a decode");
      end
      default: begin
        $display("tb_core: unknown test %s", test);
        $display("0 passed, 1 failed");
        $fatal(1);
      end
    endcase

    $display("tb_core: %0d stopped, %0d clean blocks found, %0d ties at the cut", covered_stopped,
             covered_clean, cut_ties);
    $display("tb_core: %0d rate-1 and %0d rate-0 nodes", rate1_nodes, rate0_nodes);
    $display("tb_core: %0d result and %0d late bypasses, %0d read claims without issue",
             result_bypasses, late_bypasses, idle_claims);
    $display("tb_core: %0d store reads checked, %0d cycles denied, %0d wrong", store_reads,
             store_denials, store_errors);
    if (store_reads == 0 || store_denials == 0) covered = 1'b0;
    $display("tb_core: rate-1 then leaf %0d, rate-1 then rate-0 %0d, leaf then rate-1 %0d",
             rate1_then_leaf, rate1_then_rate0, leaf_then_rate1);
    // Coverage holes and errors outside any comparison count as failures.
    if (!covered) begin
      $display("tb_core: coverage incomplete");
      failed++;
    end
    if (errors > compare_errors) failed++;
    if (store_errors != 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1);
    $finish;
  end

endmodule
