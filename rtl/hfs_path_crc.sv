// ----------------------------------------------------------------------------
// hfs_path_crc.sv : CRC accumulators and RNTI survivor masks
// ----------------------------------------------------------------------------

module hfs_path_crc
  import hfs_pkg::*;
  import hfs_polar_tables_pkg::CRC_ROW;
#(
    parameter int L_MAX = 8
) (
    input logic clk,

    // Hypothesis
    input logic                                start,
    input logic [RNTI_ENTRIES-1:0]             init_mask,
    input logic [       CRC_W-1:0]             crc_init,
    input logic                                pbch,
    input logic [         A_W-1:0]             a_len,
    input logic [RNTI_ENTRIES-1:0][RNTI_W-1:0] rnti_value,

    // Bit under decision, held from request to commit
    input logic [PI_W-1:0] pi,
    input logic            leaf,

    // Selection commit
    input  logic                           commit,
    input  logic [  L_MAX-1:0]             commit_live,
    input  logic [  L_MAX-1:0][LANE_W-1:0] commit_parent,
    input  logic [  L_MAX-1:0]             commit_bit,
    input  logic [2*L_MAX-1:0]             kept,
    output logic                           stop,

    // Rate-1 node bits
    input logic             bit_apply,
    input logic [L_MAX-1:0] bit_value,
    input logic [L_MAX-1:0] live,

    output logic [L_MAX-1:0][RNTI_ENTRIES-1:0] mask
);

  localparam int CANDIDATES = 2 * L_MAX;
  localparam int MASKED_FIRST = 8;

  logic [       L_MAX-1:0][CRC_W-1:0] accumulator;

  // ==========================================================================
  // Bit decode
  // ==========================================================================

  // The row index wraps for parity bits, which never use the row.
  logic                               payload;
  logic                               parity;
  logic                               masked;
  logic [         A_W-1:0]            row_index;
  logic [       CRC_W-1:0]            row;
  logic [         A_W-1:0]            parity_index;
  logic [             4:0]            expected_pos;
  logic [RNTI_ENTRIES-1:0]            rnti_bit;

  always_comb begin
    payload      = pi < a_len;
    parity       = leaf & ~payload;
    row_index    = a_len - pi - A_W'(1);
    row          = (row_index < A_W'(CRC_ROWS)) ? CRC_ROW[row_index] : '0;
    parity_index = pi - a_len;
    masked       = ~pbch & (parity_index >= A_W'(MASKED_FIRST));

    // Parity bit j reads accumulator bit 23-j and RNTI bit 15-(j-8), the same
    // position for both.
    expected_pos = 5'(CRC_W - 1) - parity_index[4:0];
    for (int entry = 0; entry < RNTI_ENTRIES; entry++) begin
      rnti_bit[entry] = rnti_value[entry][expected_pos[3:0]];
    end
  end

  // ==========================================================================
  // Check outcome of every candidate
  // ==========================================================================

  logic [     L_MAX-1:0] expected;
  logic [CANDIDATES-1:0] flagged;

  always_comb begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      expected[lane] = accumulator[lane][expected_pos];

      for (int b = 0; b < 2; b++) begin
        logic [RNTI_ENTRIES-1:0] keep;
        keep = (expected[lane] ^ 1'(b)) ? rnti_bit : ~rnti_bit;
        if (parity && masked) begin
          flagged[2*lane+b] = ~|(mask[lane] & keep);
        end else if (parity && (expected[lane] != 1'(b))) begin
          flagged[2*lane+b] = 1'b1;
        end else begin
          flagged[2*lane+b] = ~|mask[lane];
        end
      end
    end
  end

  // Every kept candidate flagged after a check ends the decode.
  assign stop = commit & parity & ~|(kept & ~flagged);

  // ==========================================================================
  // Lane state
  // ==========================================================================

  // Each new lane takes its parent's state, then its own bit.
  logic [L_MAX-1:0][       CRC_W-1:0] acc_next;
  logic [L_MAX-1:0][RNTI_ENTRIES-1:0] mask_next;

  always_comb begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      logic [       CRC_W-1:0] parent_acc;
      logic [RNTI_ENTRIES-1:0] parent_mask;
      logic                    parent_expected;
      logic                    decided;

      parent_acc      = accumulator[commit_parent[lane]];
      parent_mask     = mask[commit_parent[lane]];
      parent_expected = parent_acc[expected_pos];
      decided         = commit_bit[lane];

      acc_next[lane]  = (leaf && payload && decided) ? parent_acc ^ row : parent_acc;
      mask_next[lane] = parent_mask;
      if (parity && masked) begin
        mask_next[lane] = parent_mask & ((parent_expected ^ decided) ? rnti_bit : ~rnti_bit);
      end else if (parity && (parent_expected != decided)) begin
        mask_next[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < L_MAX; lane++) begin
      if (start) begin
        accumulator[lane] <= crc_init;
        mask[lane]        <= (lane == 0) ? init_mask : '0;
      end else if (commit && commit_live[lane]) begin
        accumulator[lane] <= acc_next[lane];
        mask[lane]        <= mask_next[lane];
      end else if (bit_apply && live[lane] && bit_value[lane]) begin
        accumulator[lane] <= accumulator[lane] ^ row;
      end
    end
  end

endmodule
