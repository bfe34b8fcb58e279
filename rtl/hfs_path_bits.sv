// ----------------------------------------------------------------------------
// hfs_path_bits.sv : decided payload bits of every lane
// ----------------------------------------------------------------------------

module hfs_path_bits
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic clk,

    input logic           start,
    input logic [A_W-1:0] a_len,

    // Bit under decision, held from request to commit
    input logic [PI_W-1:0] pi,
    input logic            leaf,

    // Selection commit
    input logic                         commit,
    input logic [L_MAX-1:0]             commit_live,
    input logic [L_MAX-1:0][LANE_W-1:0] commit_parent,
    input logic [L_MAX-1:0]             commit_bit,

    // Rate-1 node bits
    input logic             bit_apply,
    input logic [L_MAX-1:0] bit_value,
    input logic [L_MAX-1:0] live,

    output logic [L_MAX-1:0][A_MAX-1:0] bits
);

  // Payload position of the bit, one-hot, zero for a parity bit
  logic [A_MAX-1:0] position;

  always_comb begin
    position = '0;
    for (int index = 0; index < A_MAX; index++) begin
      position[index] = (pi == PI_W'(index)) & (pi < a_len);
    end
  end

  // Clones copy the parent's bits before the new bit lands.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      if (start) begin
        bits[lane] <= '0;
      end else if (commit && commit_live[lane]) begin
        for (int index = 0; index < A_MAX; index++) begin
          bits[lane][index] <= (leaf && position[index]) ? commit_bit[lane] :
              bits[commit_parent[lane]][index];
        end
      end else if (bit_apply && live[lane]) begin
        for (int index = 0; index < A_MAX; index++) begin
          if (position[index]) bits[lane][index] <= bit_value[lane];
        end
      end
    end
  end

endmodule
