// ----------------------------------------------------------------------------
// hfs_path_unit.sv : path state of the list decoder
// ----------------------------------------------------------------------------

module hfs_path_unit
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic              clk,
    input logic              rst_n,
          hfs_cfg_if.core    cfg,
          hfs_decide_if.path decide,
          hfs_outcome_if.src outcome
);

  // ==========================================================================
  // Request decode
  // ==========================================================================

  logic accept;
  logic op_start;
  logic op_rate0;
  logic op_select;
  logic op_bit;
  logic op_end;
  logic select_busy;
  logic outcome_valid;

  assign decide.ready = ~select_busy & ~outcome_valid;
  assign accept       = decide.valid & decide.ready;
  assign op_start     = accept & (decide.op == DEC_START);
  assign op_rate0     = accept & (decide.op == DEC_RATE0);
  assign op_select    = accept & ((decide.op == DEC_INFO) | (decide.op == DEC_FORK));
  assign op_bit       = accept & (decide.op == DEC_BIT);
  assign op_end       = accept & (decide.op == DEC_END);

  // ==========================================================================
  // Hypothesis and request registers
  // ==========================================================================

  logic [  DESC_IDX_W-1:0] tag;
  logic                    pbch;
  logic [         A_W-1:0] a_len;
  logic [ LIST_SIZE_W-1:0] list_size;
  logic [RNTI_ENTRIES-1:0] init_mask;
  logic [        PI_W-1:0] pi;
  logic                    leaf;
  logic                    bit_apply;
  logic [       L_MAX-1:0] bit_value;

  assign init_mask = decide.hyp.pbch ? RNTI_ENTRIES'(1'b1) : decide.hyp.rnti_set;

  always_ff @(posedge clk) begin
    if (op_start) begin
      tag <= decide.hyp.tag;
      pbch <= decide.hyp.pbch;
      a_len <= decide.hyp.a_len;
      list_size <= (decide.hyp.list_size > LIST_SIZE_W'(L_MAX)) ? LIST_SIZE_W'(L_MAX) :
          decide.hyp.list_size;
    end
    if (op_select || op_bit) pi <= decide.pi;
    if (op_select) leaf <= (decide.op == DEC_INFO);
    if (op_bit) bit_value <= decide.bits;
  end

  // Rate-1 bits land one cycle after their request, off the lookup path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bit_apply <= 1'b0;
    end else begin
      bit_apply <= op_bit;
    end
  end

  // ==========================================================================
  // Path state
  // ==========================================================================

  logic                                 commit;
  logic [  L_MAX-1:0]                   commit_live;
  logic [  L_MAX-1:0][      LANE_W-1:0] commit_parent;
  logic [  L_MAX-1:0]                   commit_bit;
  logic [2*L_MAX-1:0]                   kept;
  logic                                 stop;
  logic [  L_MAX-1:0]                   live;
  logic [  L_MAX-1:0][    METRIC_W-1:0] metric;
  logic [  L_MAX-1:0][RNTI_ENTRIES-1:0] mask;
  logic [  L_MAX-1:0][       A_MAX-1:0] bits;

  hfs_path_prune #(
      .L_MAX(L_MAX)
  ) u_path_prune (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (op_start),
      .list_size    (list_size),
      .rate0        (op_rate0),
      .penalty      (decide.penalty),
      .select       (op_select),
      .fork_step    (decide.op == DEC_FORK),
      .llr          (decide.llr),
      .busy         (select_busy),
      .commit       (commit),
      .commit_live  (commit_live),
      .commit_parent(commit_parent),
      .commit_bit   (commit_bit),
      .kept         (kept),
      .live         (live),
      .metric       (metric)
  );

  hfs_path_crc #(
      .L_MAX(L_MAX)
  ) u_path_crc (
      .clk          (clk),
      .start        (op_start),
      .init_mask    (init_mask),
      .crc_init     (decide.crc_init),
      .pbch         (pbch),
      .a_len        (a_len),
      .rnti_value   (cfg.rnti_value),
      .pi           (pi),
      .leaf         (leaf),
      .commit       (commit),
      .commit_live  (commit_live),
      .commit_parent(commit_parent),
      .commit_bit   (commit_bit),
      .kept         (kept),
      .stop         (stop),
      .bit_apply    (bit_apply),
      .bit_value    (bit_value),
      .live         (live),
      .mask         (mask)
  );

  hfs_path_bits #(
      .L_MAX(L_MAX)
  ) u_path_bits (
      .clk          (clk),
      .start        (op_start),
      .a_len        (a_len),
      .pi           (pi),
      .leaf         (leaf),
      .commit       (commit),
      .commit_live  (commit_live),
      .commit_parent(commit_parent),
      .commit_bit   (commit_bit),
      .bit_apply    (bit_apply),
      .bit_value    (bit_value),
      .live         (live),
      .bits         (bits)
  );

  // ==========================================================================
  // Selection response
  // ==========================================================================

  logic stopped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide.resp_valid <= 1'b0;
      stopped           <= 1'b0;
    end else begin
      decide.resp_valid <= commit;
      if (op_start) begin
        stopped <= 1'b0;
      end else if (stop) begin
        stopped <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      decide.live    <= commit_live;
      decide.parent  <= commit_parent;
      decide.decided <= commit_bit;
      decide.stop    <= stop;
    end
  end

  // ==========================================================================
  // Outcome
  // ==========================================================================

  // The outcome shows the lane registers themselves, so the next DEC_START
  // waits until the builder has taken them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outcome_valid <= 1'b0;
    end else if (op_end) begin
      outcome_valid <= 1'b1;
    end else if (outcome.ready) begin
      outcome_valid <= 1'b0;
    end
  end

  assign outcome.valid   = outcome_valid;
  assign outcome.tag     = tag;
  assign outcome.pbch    = pbch;
  assign outcome.stopped = stopped;
  assign outcome.live    = live;
  assign outcome.mask    = mask;
  assign outcome.metric  = metric;
  assign outcome.bits    = bits;

endmodule
