// ----------------------------------------------------------------------------
// hfs_sc_datapath.sv : bank port, f/g elements and node results
// ----------------------------------------------------------------------------

module hfs_sc_datapath
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8,
    localparam int ROW_INDEX_W = $clog2(N_MAX / (2 * ROW_LLRS)),
    localparam int PENDING_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Decode state
    input logic [N_LOG2_W-1:0]             n_log2,
    input logic                            start,
    input logic [   L_MAX-1:0]             live,
    input logic                            remap_valid,
    input logic                            remap_flip,
    input logic [   L_MAX-1:0][LANE_W-1:0] remap_parent,
    input logic [   L_MAX-1:0]             remap_decided,

    // Operation issue
    input logic                   issue_valid,
    input logic                   issue_g,
    input logic [    STAGE_W-1:0] issue_stage,
    input logic [ROW_INDEX_W-1:0] issue_row,
    input logic                   issue_first,
    input logic                   issue_last,

    // Class of the node whose last row executes
    input logic target_rate0,
    input logic target_leaf,
    input logic target_rate1,

    // Macro read claim, a flop of the sequencer
    input logic macro_read,

    // Channel buffer
    output logic                             chan_re,
    output logic [CHAN_ROW_W-1:0]            chan_raddr_a,
    output logic [CHAN_ROW_W-1:0]            chan_raddr_b,
    input  logic [  ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_a,
    input  logic [  ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_b,

    // LLR banks in the bank array
    hfs_bank_if.core bank,

    // Partial sums for g
    input logic [L_MAX-1:0][PE_COUNT-1:0] g_beta,

    // Pipeline occupancy for request credits
    output logic [PENDING_W-1:0] pending,

    // Rate-0 and leaf requests
    output logic                           rate0_push,
    output logic [L_MAX-1:0][METRIC_W-1:0] rate0_penalty,
    output logic                           info_push,
    output logic [L_MAX-1:0][   LLR_W-1:0] info_llr,

    // Rate-1 node
    input  logic                           fork_take,
    output logic                           fork_ready,
    output logic [L_MAX-1:0][   LLR_W-1:0] fork_llr,
    output logic [L_MAX-1:0][PE_COUNT-1:0] rate1_beta,
    output logic [L_MAX-1:0][PE_COUNT-1:0] rate1_bits
);

  localparam int FLOP_STAGE_MAX = $clog2(ROW_LLRS);
  localparam int MACRO_STAGE_MIN = FLOP_STAGE_MAX + 1;
  localparam int HALF_ROWS = (1 << (N_LOG2_MAX - MACRO_STAGE_MIN)) - 1;
  localparam int ROW_W = $clog2(HALF_ROWS);
  localparam int STAGES = N_LOG2_MAX;
  localparam int MAG_W = LLR_W - 1;
  localparam int POS_W4 = $clog2(PE_COUNT);
  localparam int ROW_SUM_W = MAG_W + POS_W4;

  typedef logic [ROW_LLRS-1:0][LLR_W-1:0] row_t;

  // ==========================================================================
  // Issue decode
  // ==========================================================================

  logic [   STAGE_W-1:0] in_stage;
  logic                  in_chan;
  logic                  in_macro;
  logic [     ROW_W-1:0] read_row;
  logic                  out_macro;
  logic                  out_flops;
  logic                  out_half_b;
  logic [     ROW_W-1:0] write_row;
  logic [CHAN_ROW_W-1:0] chan_half;

  always_comb begin
    logic [ROW_W-1:0] half_rows;

    in_stage = issue_stage + STAGE_W'(1);
    in_chan = (in_stage == n_log2);
    in_macro = !in_chan && (in_stage >= STAGE_W'(MACRO_STAGE_MIN));

    read_row = ROW_W'((1 << (in_stage - STAGE_W'(MACRO_STAGE_MIN))) - 1) + issue_row;

    out_macro = (issue_stage >= STAGE_W'(MACRO_STAGE_MIN));
    out_flops = !out_macro && (issue_stage != '0);
    half_rows = ROW_W'(1 << (issue_stage - STAGE_W'(MACRO_STAGE_MIN)));
    out_half_b = (issue_row >= half_rows);
    write_row = (half_rows - ROW_W'(1)) + (issue_row & (half_rows - ROW_W'(1)));
  end

  assign chan_re = issue_valid && in_chan;
  assign chan_raddr_a = CHAN_ROW_W'(issue_row);
  assign chan_half    = CHAN_ROW_W'(1 << (n_log2 - N_LOG2_W'(MACRO_STAGE_MIN)));
  assign chan_raddr_b = CHAN_ROW_W'(issue_row) + chan_half;

  // ==========================================================================
  // LLR pointers
  // ==========================================================================

  logic [L_MAX-1:0][STAGES-1:0][LANE_W-1:0] llr_pointer;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          llr_pointer[lane][stage] <= LANE_W'(lane);
        end
      end
    end else if (remap_valid) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        llr_pointer[lane] <= llr_pointer[remap_parent[lane]];
      end
    end else if (issue_valid && issue_first) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        llr_pointer[lane][issue_stage] <= LANE_W'(lane);
      end
    end
  end

  // ==========================================================================
  // Execute stage registers
  // ==========================================================================

  logic                           exec_valid;
  logic [STAGE_W-1:0]             exec_stage;
  logic                           exec_g;
  logic                           exec_first;
  logic                           exec_last;
  logic                           exec_chan;
  logic                           exec_flops_in;
  logic [STAGE_W-1:0]             exec_in_stage;
  logic                           exec_macro_out;
  logic                           exec_flops_out;
  logic                           exec_half_b;
  logic [  ROW_W-1:0]             exec_write_row;
  logic [  L_MAX-1:0][LANE_W-1:0] exec_select;
  logic [  L_MAX-1:0]             exec_bypass_a;
  logic [  L_MAX-1:0]             exec_bypass_b;
  logic [  L_MAX-1:0]             exec_late_a;
  logic [  L_MAX-1:0]             exec_late_b;
  logic [  L_MAX-1:0][       1:0] late_we;
  logic [  ROW_W-1:0]             late_write_row;

  logic                           hit_a;
  logic                           hit_b;

  // The executing row reaches the macro only in the next cycle, so a read of
  // the same row issued now takes it from the result register.
  assign hit_a = exec_valid && exec_macro_out && !exec_half_b && (exec_write_row == read_row);
  assign hit_b = exec_valid && exec_macro_out && exec_half_b && (exec_write_row == read_row);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_valid <= 1'b0;
    end else begin
      exec_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      exec_g         <= issue_g;
      exec_stage     <= issue_stage;
      exec_first     <= issue_first;
      exec_last      <= issue_last;
      exec_chan      <= in_chan;
      exec_flops_in  <= !in_chan && !in_macro;
      exec_in_stage  <= in_stage;
      exec_macro_out <= out_macro;
      exec_flops_out <= out_flops;
      exec_half_b    <= out_half_b;
      exec_write_row <= write_row;
      for (int lane = 0; lane < L_MAX; lane++) begin
        exec_select[lane]   <= llr_pointer[lane][in_stage];
        exec_bypass_a[lane] <= in_macro && hit_a && live[lane];
        exec_bypass_b[lane] <= in_macro && hit_b && live[lane];
        exec_late_a[lane]   <= in_macro && late_we[lane][0] && (late_write_row == read_row);
        exec_late_b[lane]   <= in_macro && late_we[lane][1] && (late_write_row == read_row);
      end
    end
  end

  // ==========================================================================
  // Late macro write
  // ==========================================================================
  // A macro row is written one cycle after its execute cycle, from the result
  // register, because f/g straight into the bank array's write mux does not
  // meet the clock. The macro returns the old row to a read issued in that
  // cycle, so the row is also kept one more cycle for the late bypass.

  row_t [L_MAX-1:0] result;
  row_t [L_MAX-1:0] late_copy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_we <= '0;
    end else begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        late_we[lane][0] <= exec_valid && exec_macro_out && !exec_half_b && live[lane];
        late_we[lane][1] <= exec_valid && exec_macro_out && exec_half_b && live[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (exec_valid) begin
      late_write_row <= exec_write_row;
    end
  end

  always_ff @(posedge clk) begin
    if (|late_we) begin
      late_copy <= result;
    end
  end

  // ==========================================================================
  // Bank port
  // ==========================================================================

  assign bank.re    = macro_read;
  assign bank.raddr = LLR_ROW_W'(read_row);
  assign bank.we    = late_we;
  assign bank.waddr = LLR_ROW_W'(late_write_row);
  assign bank.wdata = result;

  row_t [L_MAX-1:0] bank_a;
  row_t [L_MAX-1:0] bank_b;
  row_t [L_MAX-1:0] pe_out;

  for (genvar lane = 0; lane < L_MAX; lane++) begin : g_bank
    hfs_llr_mem u_llr_mem (
        .clk      (clk),
        .src_flops(exec_flops_in),
        .src_stage(exec_in_stage),
        .macro_a  (bank.rdata[lane][0]),
        .macro_b  (bank.rdata[lane][1]),
        .bypass_a (exec_bypass_a[lane]),
        .bypass_b (exec_bypass_b[lane]),
        .last_row (result[lane]),
        .late_a   (exec_late_a[lane]),
        .late_b   (exec_late_b[lane]),
        .late_row (late_copy[lane]),
        .data_a   (bank_a[lane]),
        .data_b   (bank_b[lane]),
        .we_flops (exec_valid && exec_flops_out && live[lane]),
        .wr_stage (exec_stage),
        .wr_data  (pe_out[lane])
    );
  end

  // ==========================================================================
  // Elements
  // ==========================================================================

  for (genvar lane = 0; lane < L_MAX; lane++) begin : g_lane
    row_t alpha_a;
    row_t alpha_b;

    assign alpha_a = exec_chan ? chan_rdata_a : bank_a[exec_select[lane]];
    assign alpha_b = exec_chan ? chan_rdata_b : bank_b[exec_select[lane]];

    for (genvar element = 0; element < PE_COUNT; element++) begin : g_element
      hfs_sc_pe u_pe (
          .g_op     (exec_g),
          .alpha_a  (alpha_a[element]),
          .alpha_b  (alpha_b[element]),
          .beta     (g_beta[lane][element]),
          .alpha_out(pe_out[lane][element])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (exec_valid) begin
      result <= pe_out;
    end
  end

  // ==========================================================================
  // Node results
  // ==========================================================================

  logic               post_valid;
  logic               post_first;
  logic               post_last;
  logic [STAGE_W-1:0] post_stage;
  logic               post_rate0;
  logic               post_leaf;
  logic               post_rate1;
  logic               final_rate0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_valid  <= 1'b0;
      post_rate0  <= 1'b0;
      post_leaf   <= 1'b0;
      post_rate1  <= 1'b0;
      final_rate0 <= 1'b0;
    end else begin
      post_valid  <= exec_valid;
      post_rate0  <= exec_valid && exec_last && target_rate0;
      post_leaf   <= exec_valid && exec_last && target_leaf;
      post_rate1  <= exec_valid && exec_last && target_rate1;
      final_rate0 <= post_rate0 && (post_stage != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (exec_valid) begin
      post_first <= exec_first;
      post_last  <= exec_last;
      post_stage <= exec_stage;
    end
  end

  assign pending = PENDING_W'(exec_valid && exec_last) + PENDING_W'(post_valid && post_last)
                 + PENDING_W'(final_rate0);

  // Rate-0 penalty
  // Every row is summed, because the node class is known only when the
  // last row executes. A single frozen leaf is sent straight from the result.
  logic [L_MAX-1:0][METRIC_W-1:0] penalty;

  for (genvar lane = 0; lane < L_MAX; lane++) begin : g_penalty
    logic [2*PE_COUNT-2:0][ROW_SUM_W-1:0] sum;
    logic [ ROW_SUM_W-1:0]                row_sum;

    // Balanced adder tree, leaves at PE_COUNT-1 .. 2*PE_COUNT-2
    for (genvar element = 0; element < PE_COUNT; element++) begin : g_leaf
      assign sum[PE_COUNT-1+element] =
          (result[lane][element][LLR_W-1] && (element < (1 << post_stage)))
          ? ROW_SUM_W'(MAG_W'(-result[lane][element])) : '0;
    end

    for (genvar node = PE_COUNT - 2; node >= 0; node--) begin : g_node
      assign sum[node] = sum[2*node+1] + sum[2*node+2];
    end

    assign row_sum = sum[0];

    always_ff @(posedge clk) begin
      if (post_valid) begin
        penalty[lane] <= (post_first ? '0 : penalty[lane]) + METRIC_W'(row_sum);
      end
    end

    logic [METRIC_W-1:0] leaf_penalty;

    assign leaf_penalty = result[lane][0][LLR_W-1] ? METRIC_W'(MAG_W'(-result[lane][0])) : '0;
    assign rate0_penalty[lane] = final_rate0 ? penalty[lane] : leaf_penalty;
    assign info_llr[lane] = result[lane][0];
  end

  assign rate0_push = final_rate0 || (post_rate0 && (post_stage == '0));
  assign info_push  = post_leaf;

  // ==========================================================================
  // Rate-1 node
  // ==========================================================================
  // Magnitudes and fork positions belong to the lane whose LLRs the node
  // received (its origin), because a clone has its parent's alpha. Only the
  // origin pointer and the hard decisions move with the lanes.

  logic [L_MAX-1:0][PE_COUNT-1:0][MAG_W-1:0] magnitude;
  logic [L_MAX-1:0][PE_COUNT-1:0]            used;
  logic [L_MAX-1:0][  POS_W4-1:0]            fork_pos;
  logic [L_MAX-1:0][   MAG_W-1:0]            cand_mag;
  logic [L_MAX-1:0][  POS_W4-1:0]            cand_pos;
  logic [L_MAX-1:0][   MAG_W-1:0]            tree_mag;
  logic [L_MAX-1:0][  POS_W4-1:0]            tree_pos;
  logic                                      cand_valid;
  logic [L_MAX-1:0][  LANE_W-1:0]            origin;
  logic [L_MAX-1:0][PE_COUNT-1:0]            hard;

  // Least reliable free position of each origin
  for (genvar source = 0; source < L_MAX; source++) begin : g_tree
    logic [2*PE_COUNT-2:0][MAG_W:0] key;
    logic [2*PE_COUNT-2:0][POS_W4-1:0] pos;

    // Leaves at PE_COUNT-1 .. 2*PE_COUNT-2, root at 0. A used position loses
    // to every free one, and ties keep the lower position.
    for (genvar element = 0; element < PE_COUNT; element++) begin : g_leaf
      assign key[PE_COUNT-1+element] = {used[source][element], magnitude[source][element]};
      assign pos[PE_COUNT-1+element] = POS_W4'(element);
    end

    for (genvar node = PE_COUNT - 2; node >= 0; node--) begin : g_node
      logic take_right;

      assign take_right = key[2*node+2] < key[2*node+1];
      assign key[node]  = take_right ? key[2*node+2] : key[2*node+1];
      assign pos[node]  = take_right ? pos[2*node+2] : pos[2*node+1];
    end

    assign tree_mag[source] = key[0][MAG_W-1:0];
    assign tree_pos[source] = pos[0];
  end

  // Origin state
  always_ff @(posedge clk) begin
    if (post_rate1) begin
      for (int source = 0; source < L_MAX; source++) begin
        for (int element = 0; element < PE_COUNT; element++) begin
          magnitude[source][element] <= result[source][element][LLR_W-1]
                                      ? MAG_W'(-result[source][element])
                                      : result[source][element][MAG_W-1:0];
          used[source][element] <= (element >= (1 << post_stage));
        end
      end
    end else if (fork_take) begin
      for (int source = 0; source < L_MAX; source++) begin
        fork_pos[source]               <= cand_pos[source];
        used[source][cand_pos[source]] <= 1'b1;
      end
    end
  end

  // The candidates are valid once the origin state has stood still for a cycle.
  always_ff @(posedge clk) begin
    cand_mag <= tree_mag;
    cand_pos <= tree_pos;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
    end else begin
      cand_valid <= !(post_rate1 || fork_take);
    end
  end

  assign fork_ready = cand_valid;

  // Lane state. A clone that took b = 1 flips its parent's decision at the
  // fork position.
  logic [L_MAX-1:0][PE_COUNT-1:0] flip;

  always_comb begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      flip[lane] = PE_COUNT'(remap_flip && remap_decided[lane])
                << fork_pos[origin[remap_parent[lane]]];
    end
  end

  always_ff @(posedge clk) begin
    if (post_rate1) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        origin[lane] <= LANE_W'(lane);
        for (int element = 0; element < PE_COUNT; element++) begin
          hard[lane][element] <= result[lane][element][LLR_W-1] && (element < (1 << post_stage));
        end
      end
    end else if (remap_valid) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        origin[lane] <= origin[remap_parent[lane]];
        hard[lane]   <= hard[remap_parent[lane]] ^ flip[lane];
      end
    end
  end

  for (genvar lane = 0; lane < L_MAX; lane++) begin : g_rate1_out
    logic [PE_COUNT-1:0] transform;

    assign fork_llr[lane]   = LLR_W'(cand_mag[origin[lane]]);
    assign rate1_beta[lane] = hard[lane];

    // u = beta G. The positions above the node size are zero, so the
    // sixteen-point transform holds the node's own transform in its low bits.
    always_comb begin
      transform = hard[lane];
      for (int span = 1; span < PE_COUNT; span = span * 2) begin
        for (int element = 0; element < PE_COUNT; element++) begin
          if ((element & span) == 0) begin
            transform[element] = transform[element] ^ transform[element+span];
          end
        end
      end
    end

    assign rate1_bits[lane] = transform;
  end

endmodule
