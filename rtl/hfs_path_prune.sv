// ----------------------------------------------------------------------------
// hfs_path_prune.sv : path metrics, list selection and lane assignment
// ----------------------------------------------------------------------------

module hfs_path_prune
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // Decision events
    input logic                                 start,
    input logic [LIST_SIZE_W-1:0]               list_size,
    input logic                                 rate0,
    input logic [      L_MAX-1:0][METRIC_W-1:0] penalty,
    input logic                                 select,
    input logic                                 fork_step,
    input logic [      L_MAX-1:0][   LLR_W-1:0] llr,

    // Selection outcome, valid with commit
    output logic                           busy,
    output logic                           commit,
    output logic [  L_MAX-1:0]             commit_live,
    output logic [  L_MAX-1:0][LANE_W-1:0] commit_parent,
    output logic [  L_MAX-1:0]             commit_bit,
    output logic [2*L_MAX-1:0]             kept,

    // Lane state
    output logic [L_MAX-1:0]               live,
    output logic [L_MAX-1:0][METRIC_W-1:0] metric
);

  localparam int CANDIDATES = 2 * L_MAX;
  localparam int RANK_W = $clog2(CANDIDATES + 1);

  // ==========================================================================
  // Pipeline control
  // ==========================================================================

  logic rank_valid;
  logic assign_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_valid   <= 1'b0;
      assign_valid <= 1'b0;
    end else begin
      rank_valid   <= select;
      assign_valid <= rank_valid;
    end
  end

  assign busy   = rank_valid | assign_valid;
  assign commit = assign_valid;

  // ==========================================================================
  // Candidate metrics
  // ==========================================================================

  // Candidate 2l+b is bit b of lane l. An information leaf charges |a| to the
  // bit against the hard decision, a fork step charges its magnitude to b = 1.
  logic [CANDIDATES-1:0][METRIC_W-1:0] candidate_sum;
  logic [CANDIDATES-1:0][METRIC_W-1:0] candidate_metric;
  logic [CANDIDATES-1:0]               candidate_valid;
  logic [    RANK_W-1:0]               keep_count;
  logic [    RANK_W-1:0]               live_count;
  logic [    RANK_W-1:0]               list_limit;
  logic [    RANK_W-1:0]               double_live;

  always_comb begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      logic signed [LLR_W-1:0] value;
      logic        [LLR_W-1:0] magnitude;
      logic        [LLR_W-1:0] cost_zero;
      logic        [LLR_W-1:0] cost_one;

      value     = llr[lane];
      magnitude = value[LLR_W-1] ? -value : value;
      if (fork_step) begin
        cost_zero = '0;
        cost_one  = llr[lane];
      end else begin
        cost_zero = value[LLR_W-1] ? magnitude : '0;
        cost_one  = value[LLR_W-1] ? '0 : magnitude;
      end

      candidate_sum[2*lane]   = metric[lane] + METRIC_W'(cost_zero);
      candidate_sum[2*lane+1] = metric[lane] + METRIC_W'(cost_one);
    end
  end

  // Keep count min(2S, L)
  always_comb begin
    live_count = '0;
    for (int lane = 0; lane < L_MAX; lane++) live_count += RANK_W'(live[lane]);
    list_limit  = RANK_W'(list_size);
    double_live = live_count << 1;
  end

  always_ff @(posedge clk) begin
    if (select) begin
      candidate_metric <= candidate_sum;
      for (int lane = 0; lane < L_MAX; lane++) begin
        candidate_valid[2*lane]   <= live[lane];
        candidate_valid[2*lane+1] <= live[lane];
      end
      keep_count <= (double_live < list_limit) ? double_live : list_limit;
    end
  end

  // ==========================================================================
  // Rank
  // ==========================================================================

  // ahead[c][d]: candidate d sorts before candidate c. One comparator serves
  // each pair, ties going to the lower index.
  logic [CANDIDATES-1:0][CANDIDATES-1:0] ahead;
  logic [CANDIDATES-1:0][    RANK_W-1:0] rank;
  logic [CANDIDATES-1:0]                 kept_next;

  always_comb begin
    ahead = '0;
    for (int low = 0; low < CANDIDATES; low++) begin
      for (int high = low + 1; high < CANDIDATES; high++) begin
        logic low_first;
        low_first        = candidate_metric[low] <= candidate_metric[high];
        ahead[high][low] = candidate_valid[low] & low_first;
        ahead[low][high] = candidate_valid[high] & ~low_first;
      end
    end

    for (int cand = 0; cand < CANDIDATES; cand++) begin
      rank[cand] = '0;
      for (int other = 0; other < CANDIDATES; other++) begin
        rank[cand] += RANK_W'(ahead[cand][other]);
      end
      kept_next[cand] = candidate_valid[cand] & (rank[cand] < keep_count);
    end
  end

  always_ff @(posedge clk) begin
    if (rank_valid) kept <= kept_next;
  end

  // ==========================================================================
  // Lane assignment
  // ==========================================================================

  // A lane with both candidates kept keeps b = 0 and clones b = 1. Clones in
  // parent order fill free lanes in lane order, matched by running counts.
  logic [L_MAX-1:0]               stay;
  logic [L_MAX-1:0]               stay_bit;
  logic [L_MAX-1:0]               clone;
  logic [L_MAX-1:0]               free;
  logic [L_MAX-1:0][    LANE_W:0] clone_order;
  logic [L_MAX-1:0][    LANE_W:0] free_order;
  logic [L_MAX-1:0][   L_MAX-1:0] take;
  logic [L_MAX-1:0][METRIC_W-1:0] metric_next;

  always_comb begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      stay[lane]     = kept[2*lane] | kept[2*lane+1];
      stay_bit[lane] = ~kept[2*lane];
      clone[lane]    = kept[2*lane] & kept[2*lane+1];
      free[lane]     = ~stay[lane] & (lane < int'(list_size));
    end

    for (int lane = 0; lane < L_MAX; lane++) begin
      clone_order[lane] = '0;
      free_order[lane]  = '0;
      for (int below = 0; below < lane; below++) begin
        clone_order[lane] += (LANE_W + 1)'(clone[below]);
        free_order[lane] += (LANE_W + 1)'(free[below]);
      end
    end

    for (int lane = 0; lane < L_MAX; lane++) begin
      for (int source = 0; source < L_MAX; source++) begin
        take[lane][source] = free[lane] & clone[source] & (free_order[lane] == clone_order[source]);
      end
    end

    for (int lane = 0; lane < L_MAX; lane++) begin
      commit_live[lane]   = stay[lane] | (|take[lane]);
      commit_parent[lane] = LANE_W'(lane);
      commit_bit[lane]    = stay_bit[lane];
      metric_next[lane]   = candidate_metric[2*lane+int'(stay_bit[lane])];
      for (int source = 0; source < L_MAX; source++) begin
        if (take[lane][source]) begin
          commit_parent[lane] = LANE_W'(source);
          commit_bit[lane]    = 1'b1;
          metric_next[lane]   = candidate_metric[2*source+1];
        end
      end
    end
  end

  // ==========================================================================
  // Lane state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
    end else if (start) begin
      live <= L_MAX'(1);
    end else if (commit) begin
      live <= commit_live;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      metric <= '0;
    end else if (commit) begin
      metric <= metric_next;
    end else if (rate0) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        if (live[lane]) metric[lane] <= metric[lane] + penalty[lane];
      end
    end
  end

endmodule
