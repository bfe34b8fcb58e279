// ----------------------------------------------------------------------------
// hfs_code_node_table.sv : node type build and lookup copies
// ----------------------------------------------------------------------------

module hfs_code_node_table
  import hfs_pkg::*;
#(
    localparam int GROUP = 16,
    localparam int GROUP_STAGES = 4,
    localparam int GROUP_W = $clog2(N_MAX / GROUP),
    localparam int UNIFORM_SLOTS = N_MAX - 1,
    localparam int UNIFORM_W = $clog2(UNIFORM_SLOTS)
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

  // A node above the leaves is kept as one bit, set when all its leaves have
  // one type. Its type is then the type of its first leaf, and mixed
  // otherwise.
  //
  // Stage s >= 1 occupies slots 512 - 2^(10-s) onward, so the slot of node
  // (s, t) is s-1 leading ones, a zero, then t. An index at or above 2^(9-s)
  // is outside the lookup contract.
  function automatic int stage_base(int stage);
    return N_MAX - ((2 * N_MAX) >> stage);
  endfunction

  function automatic logic [UNIFORM_W-1:0] uniform_slot(logic [STAGE_W-1:0] stage,
                                                        logic [NODE_W-1:0] index);
    return ({UNIFORM_W{1'b1}} << (UNIFORM_W + 1 - int'(stage))) | UNIFORM_W'(index);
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

  node_type_e build_leaf[N_MAX];
  logic build_uniform[UNIFORM_SLOTS];
  node_type_e [TOP_STAGES:0][TOP_NODES-1:0] top_type;

  always_comb begin
    for (int stage = 0; stage <= TOP_STAGES; stage++) top_type[stage] = {TOP_NODES{NODE_MIXED}};
    for (int node = 0; node < TOP_NODES; node++) begin
      top_type[0][node] = build_uniform[stage_base(GROUP_STAGES)+node] ? build_leaf[node*GROUP] :
          NODE_MIXED;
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
      for (int node = 0; node < GROUP; node++) begin
        build_leaf[(int'(leaf_group)<<GROUP_STAGES)+node] <= group_type[0][node];
      end
      for (int stage = 1; stage <= GROUP_STAGES; stage++) begin
        for (int node = 0; node < (GROUP >> stage); node++) begin
          build_uniform[stage_base(stage)+(int'(leaf_group)<<(GROUP_STAGES-stage))+node] <=
              (group_type[stage][node] != NODE_MIXED);
        end
      end
    end
    if (top_we) begin
      for (int stage = 1; stage <= TOP_STAGES; stage++) begin
        for (int node = 0; node < (TOP_NODES >> stage); node++) begin
          build_uniform[stage_base(GROUP_STAGES+stage)+node] <=
              (top_type[stage][node] != NODE_MIXED);
        end
      end
    end
  end

  // ==========================================================================
  // Read copy
  // ==========================================================================

  node_type_e read_leaf[N_MAX];
  logic read_uniform[UNIFORM_SLOTS];

  always_ff @(posedge clk) begin
    if (transfer) begin
      read_leaf    <= build_leaf;
      read_uniform <= build_uniform;
    end
  end

  node_type_e first_a;
  node_type_e first_b;
  logic       uniform_a;
  logic       uniform_b;

  assign first_a   = read_leaf[NODE_W'(index_a << stage_a)];
  assign first_b   = read_leaf[NODE_W'(index_b << stage_b)];
  assign uniform_a = (stage_a == '0) || read_uniform[uniform_slot(stage_a, index_a)];
  assign uniform_b = (stage_b == '0) || read_uniform[uniform_slot(stage_b, index_b)];

  assign type_a    = uniform_a ? first_a : NODE_MIXED;
  assign type_b    = uniform_b ? first_b : NODE_MIXED;

endmodule
