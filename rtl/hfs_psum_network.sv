// ----------------------------------------------------------------------------
// hfs_psum_network.sv : partial sums, their pointers and combining network
// ----------------------------------------------------------------------------

module hfs_psum_network
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8,
    localparam int ROW_INDEX_W = $clog2(N_MAX / (2 * ROW_LLRS))
) (
    input logic clk,
    input logic rst_n,

    // Lane state
    input logic                         start,
    input logic [L_MAX-1:0]             live,
    input logic                         remap_valid,
    input logic [L_MAX-1:0][LANE_W-1:0] remap_parent,

    // Read by g: selected at issue, used in the execute cycle
    input  logic                                 issue_valid,
    input  logic [    STAGE_W-1:0]               issue_stage,
    input  logic [ROW_INDEX_W-1:0]               issue_row,
    output logic [      L_MAX-1:0][PE_COUNT-1:0] g_beta,

    // Combine of a completed node
    input logic                             combine_valid,
    input logic [STAGE_W-1:0]               combine_stage,
    input logic [STAGE_W-1:0]               combine_top,
    input logic [  L_MAX-1:0][PE_COUNT-1:0] combine_beta
);

  // Stage s of a lane's vector sits at bits 2^s-1 .. 2^(s+1)-2.
  localparam int STAGES = N_LOG2_MAX;
  localparam int PSUM_BITS = N_MAX - 1;
  localparam int SMALL_STAGES = $clog2(PE_COUNT) + 1;

  function automatic int base_of(input int stage);
    return (1 << stage) - 1;
  endfunction

  // ==========================================================================
  // Storage and pointers
  // ==========================================================================

  logic [L_MAX-1:0][PSUM_BITS-1:0] psum;
  logic [L_MAX-1:0][STAGES-1:0][LANE_W-1:0] pointer;

  // ==========================================================================
  // Read slices for g
  // ==========================================================================
  // The slice and each lane's source are chosen at issue and registered, which
  // keeps the decode and the pointer lookup off the execute path. A combine in
  // the issue cycle moves the pointer of its stage to the own lane, and the
  // data lands at the same edge.

  localparam int ROWS = 1 << ROW_INDEX_W;

  logic [STAGES-1:0]             read_stage;
  logic [  ROWS-1:0]             read_row;
  logic [ L_MAX-1:0][LANE_W-1:0] read_source;

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        read_stage[stage] <= (issue_stage == STAGE_W'(stage));
      end
      for (int row = 0; row < ROWS; row++) begin
        read_row[row] <= (issue_row == ROW_INDEX_W'(row));
      end
      for (int lane = 0; lane < L_MAX; lane++) begin
        if (combine_valid && (combine_top == issue_stage)) begin
          read_source[lane] <= LANE_W'(lane);
        end else begin
          read_source[lane] <= pointer[lane][issue_stage];
        end
      end
    end
  end

  logic [L_MAX-1:0][PE_COUNT-1:0] slice;

  for (genvar bank = 0; bank < L_MAX; bank++) begin : g_slice
    always_comb begin
      slice[bank] = '0;
      for (int stage = 0; stage < STAGES; stage++) begin
        if (stage < SMALL_STAGES - 1) begin
          for (int bit_index = 0; bit_index < (1 << stage); bit_index++) begin
            slice[bank][bit_index] = slice[bank][bit_index]
                                   | (read_stage[stage] & psum[bank][base_of(stage)+bit_index]);
          end
        end else begin
          for (int row = 0; row < (1 << stage) / PE_COUNT; row++) begin
            slice[bank] = slice[bank] | ({PE_COUNT{read_stage[stage] & read_row[row]}}
                                         & psum[bank][base_of(stage)+row*PE_COUNT+:PE_COUNT]);
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < L_MAX; lane++) begin : g_read
    assign g_beta[lane] = slice[read_source[lane]];
  end

  // ==========================================================================
  // Combining network
  // ==========================================================================
  // The chain starts at the completed node's stage and climbs while the node
  // is a right child, which is the whole span up to combine_top.

  logic [L_MAX-1:0][PSUM_BITS-1:0] chain;

  for (genvar lane = 0; lane < L_MAX; lane++) begin : g_chain
    assign chain[lane][0] = (combine_stage == '0) ? combine_beta[lane][0] : 1'b0;

    for (genvar stage = 1; stage < STAGES; stage++) begin : g_stage
      localparam int HALF = 1 << (stage - 1);
      localparam int BASE = (1 << stage) - 1;
      localparam int BELOW = (1 << (stage - 1)) - 1;

      logic [LANE_W-1:0] source;
      logic [  HALF-1:0] left;
      logic [  HALF-1:0] right;
      logic [2*HALF-1:0] inject;

      assign source = pointer[lane][stage-1];
      assign left   = psum[source][BELOW+:HALF];
      assign right  = chain[lane][BELOW+:HALF];

      if (stage < SMALL_STAGES) begin : g_small
        assign inject = combine_beta[lane][2*HALF-1:0];
      end else begin : g_large
        assign inject = '0;
      end

      assign chain[lane][BASE+:2*HALF] =
          (combine_stage == STAGE_W'(stage)) ? inject : {right, left ^ right};
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================

  logic [PSUM_BITS-1:0] top_mask;

  always_comb begin
    top_mask = '0;
    for (int bit_index = 0; bit_index < PSUM_BITS; bit_index++) begin
      if (bit_index >= base_of(
              int'(combine_top)
          ) && bit_index < base_of(
              int'(combine_top) + 1
          )) begin
        top_mask[bit_index] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      if (combine_valid && live[lane]) begin
        psum[lane] <= (psum[lane] & ~top_mask) | (chain[lane] & top_mask);
      end
    end
  end

  // Every lane moves its pointer of the written stage to its own vector in
  // the cycle of the write, and a clone takes all of its parent's pointers.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        for (int stage = 0; stage < STAGES; stage++) begin
          pointer[lane][stage] <= LANE_W'(lane);
        end
      end
    end else if (remap_valid) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        pointer[lane] <= pointer[remap_parent[lane]];
      end
    end else if (combine_valid) begin
      for (int lane = 0; lane < L_MAX; lane++) begin
        pointer[lane][combine_top] <= LANE_W'(lane);
      end
    end
  end

endmodule
