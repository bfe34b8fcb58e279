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
    localparam int POS_GROUP_W = $clog2(POS_GROUPS)
) (
    input logic clk,

    // Reliability order, ranks 16g .. 16g+15
    input  logic [POS_GROUP_W-1:0]            reliability_group,
    output logic [      GROUP-1:0][POS_W-1:0] reliability_position,

    // Rank of positions 16g .. 16g+15
    input  logic [POS_GROUP_W-1:0]            rank_group,
    output logic [      GROUP-1:0][POS_W-1:0] rank_value,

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
  // CRC rows
  // ==========================================================================

  // An index past the table is outside the read contract (A is at most 140).
  always_ff @(posedge clk) crc_row <= CRC_ROW[crc_index];

endmodule
