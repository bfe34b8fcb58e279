// ----------------------------------------------------------------------------
// hfs_polar_rom.sv : registered group reads of the polar tables
// ----------------------------------------------------------------------------

module hfs_polar_rom
  import hfs_pkg::*;
  import hfs_polar_tables_pkg::*;
#(
    localparam int GROUP = 16,
    localparam int GROUP_W = $clog2(GROUP),
    localparam int POS_GROUPS = N_MAX / GROUP,
    localparam int POS_GROUP_W = $clog2(POS_GROUPS),
    localparam int PI_GROUPS = (K_MAX + GROUP - 1) / GROUP,
    localparam int PI_GROUP_W = $clog2(PI_GROUPS)
) (
    input logic clk,

    // Reliability order, ranks 16g .. 16g+15
    input  logic [POS_GROUP_W-1:0]            reliability_group,
    output logic [      GROUP-1:0][POS_W-1:0] reliability_position,

    // Rank of positions 16g .. 16g+15
    input  logic [POS_GROUP_W-1:0]            rank_group,
    output logic [      GROUP-1:0][POS_W-1:0] rank_value,

    // Interleaver table entries 16g .. 16g+15, present below 164
    input  logic [PI_GROUP_W-1:0]           pi_group,
    output logic [     GROUP-1:0][PI_W-1:0] pi_entry,
    output logic [     GROUP-1:0]           pi_present,

    // CRC row x^(24+index) mod g
    input  logic [  K_W-1:0] crc_index,
    output logic [CRC_W-1:0] crc_row
);

  // ==========================================================================
  // Position tables
  // ==========================================================================

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP; lane++) begin
      reliability_position[lane] <= RELIABILITY[{reliability_group, GROUP_W'(lane)}];
      rank_value[lane]           <= RANK[{rank_group, GROUP_W'(lane)}];
    end
  end

  // ==========================================================================
  // Interleaver table
  // ==========================================================================

  // The last group runs past the 164 entries, so its upper lanes read as absent.
  for (genvar lane = 0; lane < GROUP; lane++) begin : g_pi_lane
    logic [PI_GROUP_W+GROUP_W-1:0] index;
    assign index = {pi_group, GROUP_W'(lane)};

    always_ff @(posedge clk) begin
      if (int'(index) < K_MAX) begin
        pi_entry[lane]   <= PI_MAX[index];
        pi_present[lane] <= 1'b1;
      end else begin
        pi_entry[lane]   <= '0;
        pi_present[lane] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // CRC rows
  // ==========================================================================

  // An index past the table is outside the read contract (A is at most 140).
  always_ff @(posedge clk) crc_row <= CRC_ROW[crc_index];

endmodule
