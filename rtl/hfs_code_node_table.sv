// ----------------------------------------------------------------------------
// hfs_code_node_table.sv : node type build and lookup copies
// ----------------------------------------------------------------------------

module hfs_code_node_table
  import hfs_pkg::*;
#(
    localparam int GROUP = 16,
    localparam int GROUP_STAGES = 4,
    localparam int GROUP_W = $clog2(N_MAX / GROUP),
    localparam int SLOTS = 2 * N_MAX - 1,
    localparam int SLOT_W = $clog2(SLOTS)
) (
    input logic clk,

    // Leaf group write, stages 0 to 4 of leaves 16g .. 16g+15
    input logic                     leaf_we,
    input logic       [GROUP_W-1:0] leaf_group,
    input node_type_e [  GROUP-1:0] leaf_type,

    // Stages 5 to 9 from the stage-4 nodes already written
    input logic top_we,

    // Read copy
    input  logic                     transfer,
    input  logic       [STAGE_W-1:0] stage_a,
    input  logic       [ NODE_W-1:0] index_a,
    output node_type_e               type_a,
    input  logic       [STAGE_W-1:0] stage_b,
    input  logic       [ NODE_W-1:0] index_b,
    output node_type_e               type_b
);

  // Stage s occupies slots 1024 - 2^(10-s) onward, so the slot of node (s, t)
  // is s leading ones, a zero, then t, and the lookup needs no adder. An index
  // at or above 2^(9-s) is outside the lookup contract.
  function automatic int stage_base(int stage);
    return 2 * N_MAX - ((2 * N_MAX) >> stage);
  endfunction

  function automatic logic [SLOT_W-1:0] node_slot(logic [STAGE_W-1:0] stage,
                                                  logic [NODE_W-1:0] index);
    return ({SLOT_W{1'b1}} << (SLOT_W - int'(stage))) | SLOT_W'(index);
  endfunction

  function automatic node_type_e combine(node_type_e left, node_type_e right);
    return (left == right) ? left : NODE_MIXED;
  endfunction

  // ==========================================================================
  // Subtrees of one leaf group
  // ==========================================================================

  node_type_e [GROUP_STAGES:0][GROUP-1:0] group_type;

  always_comb begin
    for (int stage = 0; stage <= GROUP_STAGES; stage++) group_type[stage] = {GROUP{NODE_MIXED}};
    group_type[0] = leaf_type;
    for (int stage = 1; stage <= GROUP_STAGES; stage++) begin
      for (int node = 0; node < (GROUP >> stage); node++) begin
        group_type[stage][node] =
            combine(group_type[stage-1][2*node], group_type[stage-1][2*node+1]);
      end
    end
  end

  // ==========================================================================
  // Upper stages
  // ==========================================================================

  localparam int TOP_STAGES = N_LOG2_MAX - GROUP_STAGES;
  localparam int TOP_NODES = N_MAX / GROUP;

  node_type_e build_node[SLOTS];
  node_type_e [TOP_STAGES:0][TOP_NODES-1:0] top_type;

  always_comb begin
    for (int stage = 0; stage <= TOP_STAGES; stage++) top_type[stage] = {TOP_NODES{NODE_MIXED}};
    for (int node = 0; node < TOP_NODES; node++) begin
      top_type[0][node] = build_node[stage_base(GROUP_STAGES)+node];
    end
    for (int stage = 1; stage <= TOP_STAGES; stage++) begin
      for (int node = 0; node < (TOP_NODES >> stage); node++) begin
        top_type[stage][node] = combine(top_type[stage-1][2*node], top_type[stage-1][2*node+1]);
      end
    end
  end

  // ==========================================================================
  // Build copy
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (leaf_we) begin
      for (int stage = 0; stage <= GROUP_STAGES; stage++) begin
        for (int node = 0; node < (GROUP >> stage); node++) begin
          build_node[stage_base(stage)+(int'(leaf_group)<<(GROUP_STAGES-stage))+node] <=
              group_type[stage][node];
        end
      end
    end
    if (top_we) begin
      for (int stage = 1; stage <= TOP_STAGES; stage++) begin
        for (int node = 0; node < (TOP_NODES >> stage); node++) begin
          build_node[stage_base(GROUP_STAGES+stage)+node] <= top_type[stage][node];
        end
      end
    end
  end

  // ==========================================================================
  // Read copy
  // ==========================================================================

  node_type_e read_node[SLOTS];

  always_ff @(posedge clk) begin
    if (transfer) begin
      read_node <= build_node;
    end
  end

  assign type_a = read_node[node_slot(stage_a, index_a)];
  assign type_b = read_node[node_slot(stage_b, index_b)];

endmodule
