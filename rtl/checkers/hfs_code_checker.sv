// ----------------------------------------------------------------------------
// hfs_code_checker.sv : code constructor handshakes and build invariants
// ----------------------------------------------------------------------------

module hfs_code_checker
  import hfs_pkg::*;
#(
    parameter int GROUP = 16
) (
    input logic clk,
    input logic rst_n,

    // Hypothesis intake
    input logic hyp_valid,
    input logic hyp_ready,
    input hyp_t hyp_data,

    // Table set hand-off
    input logic                code_valid,
    input logic                code_done,
    input hyp_t                code_hyp,
    input logic [N_LOG2_W-1:0] code_log2,
    input logic [   CRC_W-1:0] code_crc,

    // Build progress
    input logic           accept,
    input logic           building,
    input logic           transfer,
    input logic           mask_done,
    input logic           scan_exhausted,
    input logic [K_W-1:0] info_count,
    input logic [K_W-1:0] build_k,

    // Leaf types and node lookups
    input logic                                   build_mode,
    input logic                                   leaf_write,
    input logic       [$clog2(N_MAX / GROUP)-1:0] leaf_group,
    input node_type_e [                GROUP-1:0] leaf_type,
    input logic       [              STAGE_W-1:0] stage_a,
    input logic       [               NODE_W-1:0] index_a,
    input node_type_e                             type_a,
    input logic       [              STAGE_W-1:0] stage_b,
    input logic       [               NODE_W-1:0] index_b,
    input node_type_e                             type_b
);

  // Accept to complete build copy, the specification's construction bound
  localparam int BUILD_CYCLES_MAX = 100;
  localparam int CYCLE_W = 8;

  logic [CYCLE_W-1:0] build_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      build_cycles <= '0;
    end else if (building && build_cycles != '1) begin
      build_cycles <= build_cycles + CYCLE_W'(1);
    end
  end

  // ==========================================================================
  // Hypothesis handshake
  // ==========================================================================

  hyp_held :
  assert property (@(posedge clk) disable iff (!rst_n) hyp_valid && !hyp_ready |=> hyp_valid)
  else $error("hfs_code_checker: hypothesis valid dropped before ready");

  hyp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hyp_valid && !hyp_ready |=> $stable(
      hyp_data
  ))
  else $error("hfs_code_checker: hypothesis changed while waiting");

  ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hyp_ready |-> !building)
  else $error("hfs_code_checker: ready during a build");

  // ==========================================================================
  // Table set hand-off
  // ==========================================================================

  done_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) code_done |-> code_valid)
  else $error("hfs_code_checker: done without a valid table set");

  valid_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid && !code_done |=> code_valid)
  else $error("hfs_code_checker: table set withdrawn before done");

  read_copy_stable :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid && !code_done |=> $stable(
      code_hyp
  ) && $stable(
      code_log2
  ) && $stable(
      code_crc
  ))
  else $error("hfs_code_checker: read copy changed while in use");

  transfer_into_free_copy :
  assert property (@(posedge clk) disable iff (!rst_n) transfer |-> !code_valid || code_done)
  else $error("hfs_code_checker: transfer over a read copy in use");

  size_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    code_valid |-> code_log2 >= N_LOG2_W'(N_LOG2_MIN) && code_log2 <= N_LOG2_W'(N_LOG2_MAX))
  else $error("hfs_code_checker: code size out of range");

  // ==========================================================================
  // Parity leaves
  // ==========================================================================
  // Every table set holds the 24 CRC bits as parity leaves, and every node
  // above one looks up as mixed. The proof of the walk's end relies on both.

  logic [N_MAX-1:0] build_parity_q;
  logic [N_MAX-1:0] read_parity_q;

  always_ff @(posedge clk) begin
    if (build_mode) begin
      build_parity_q <= '0;
    end else if (leaf_write) begin
      for (int lane = 0; lane < GROUP; lane++) begin
        build_parity_q[int'(leaf_group)*GROUP+lane] <= (leaf_type[lane] == NODE_MIXED);
      end
    end
    if (transfer) begin
      read_parity_q <= build_parity_q;
    end
  end

  function automatic logic parity_below(logic [STAGE_W-1:0] stage, logic [NODE_W-1:0] index);
    for (int position = 0; position < N_MAX; position++) begin
      if (read_parity_q[position] && ((position >> stage) == int'(index))) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic parity_count_ok;
  logic parity_node_a;
  logic parity_node_b;

  assign parity_count_ok = $countones(read_parity_q) == CRC_W;
  assign parity_node_a   = (stage_a < STAGE_W'(code_log2)) && parity_below(stage_a, index_a);
  assign parity_node_b   = (stage_b < STAGE_W'(code_log2)) && parity_below(stage_b, index_b);

  parity_leaf_count :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid |-> parity_count_ok)
  else $error("hfs_code_checker: table set without %0d parity leaves", CRC_W);

  parity_node_mixed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    code_valid && parity_node_a |-> type_a == NODE_MIXED)
  else $error("hfs_code_checker: node above a parity leaf not mixed");

  parity_node_mixed_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    code_valid && parity_node_b |-> type_b == NODE_MIXED)
  else $error("hfs_code_checker: node above a parity leaf not mixed");

  // ==========================================================================
  // Build
  // ==========================================================================

  threshold_reached :
  assert property (@(posedge clk) disable iff (!rst_n) !scan_exhausted)
  else $error("hfs_code_checker: fewer eligible positions than K");

  information_count :
  assert property (@(posedge clk) disable iff (!rst_n) mask_done |-> info_count == build_k)
  else $error("hfs_code_checker: information set size differs from K");

  build_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    building |-> build_cycles < CYCLE_W'(BUILD_CYCLES_MAX))
  else $error("hfs_code_checker: build longer than %0d cycles", BUILD_CYCLES_MAX);

endmodule

bind hfs_code_constructor hfs_code_checker #(
    .GROUP(GROUP)
) u_code_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .hyp_valid     (hyp.valid),
    .hyp_ready     (hyp.ready),
    .hyp_data      (hyp.hyp),
    .code_valid    (code.valid),
    .code_done     (code.done),
    .code_hyp      (code.hyp),
    .code_log2     (code.n_log2),
    .code_crc      (code.crc_init),
    .accept        (accept),
    .building      (building),
    .transfer      (transfer),
    .mask_done     (mask_done),
    .scan_exhausted(scan_exhausted),
    .info_count    (info_count),
    .build_k       (build_hyp.k_len),
    .build_mode    (state == BUILD_MODE),
    .leaf_write    (leaf_valid),
    .leaf_group    (leaf_group),
    .leaf_type     (leaf_type),
    .stage_a       (code.node_stage_a),
    .index_a       (code.node_index_a),
    .type_a        (code.node_type_a),
    .stage_b       (code.node_stage_b),
    .index_b       (code.node_index_b),
    .type_b        (code.node_type_b)
);
