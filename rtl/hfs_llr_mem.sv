// ----------------------------------------------------------------------------
// hfs_llr_mem.sv : one lane's small stages and bank read selection
// ----------------------------------------------------------------------------

module hfs_llr_mem
  import hfs_pkg::*;
(
    input logic clk,

    // Read data in the execute cycle
    input  logic                           src_flops,
    input  logic [ STAGE_W-1:0]            src_stage,
    input  logic [ROW_LLRS-1:0][LLR_W-1:0] macro_a,
    input  logic [ROW_LLRS-1:0][LLR_W-1:0] macro_b,
    input  logic                           bypass_a,
    input  logic                           bypass_b,
    input  logic [ROW_LLRS-1:0][LLR_W-1:0] last_row,
    input  logic                           late_a,
    input  logic                           late_b,
    input  logic [ROW_LLRS-1:0][LLR_W-1:0] late_row,
    output logic [ROW_LLRS-1:0][LLR_W-1:0] data_a,
    output logic [ROW_LLRS-1:0][LLR_W-1:0] data_b,

    // Flop stage write in the execute cycle
    input logic                           we_flops,
    input logic [ STAGE_W-1:0]            wr_stage,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] wr_data
);

  // ==========================================================================
  // Stages 4 to 1 in flops
  // ==========================================================================
  // Stage 0 is never read back, because the leaf value is taken from the
  // result register.

  logic [15:0][LLR_W-1:0] stage4;
  logic [ 7:0][LLR_W-1:0] stage3;
  logic [ 3:0][LLR_W-1:0] stage2;
  logic [ 1:0][LLR_W-1:0] stage1;

  always_ff @(posedge clk) begin
    if (we_flops) begin
      case (wr_stage)
        STAGE_W'(4): stage4 <= wr_data;
        STAGE_W'(3): stage3 <= wr_data[7:0];
        STAGE_W'(2): stage2 <= wr_data[3:0];
        STAGE_W'(1): stage1 <= wr_data[1:0];
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [ROW_LLRS-1:0][LLR_W-1:0] flops_a;
  logic [ROW_LLRS-1:0][LLR_W-1:0] flops_b;

  always_comb begin
    flops_a = '0;
    flops_b = '0;
    case (src_stage)
      STAGE_W'(4): begin
        flops_a[7:0] = stage4[7:0];
        flops_b[7:0] = stage4[15:8];
      end
      STAGE_W'(3): begin
        flops_a[3:0] = stage3[3:0];
        flops_b[3:0] = stage3[7:4];
      end
      STAGE_W'(2): begin
        flops_a[1:0] = stage2[1:0];
        flops_b[1:0] = stage2[3:2];
      end
      default: begin
        flops_a[0] = stage1[0];
        flops_b[0] = stage1[1];
      end
    endcase
  end

  // The macro returns the old row when the read was issued while the row was
  // still in the result register (bypass) or on its way into the macro
  // (late), and the newer source wins. Both sources are flops, so they are
  // picked ahead of the macro mux to keep the macro path at one mux level.
  logic [ROW_LLRS-1:0][LLR_W-1:0] held_a;
  logic [ROW_LLRS-1:0][LLR_W-1:0] held_b;

  assign held_a = bypass_a ? last_row : late_row;
  assign held_b = bypass_b ? last_row : late_row;

  always_comb begin
    if (src_flops) begin
      data_a = flops_a;
      data_b = flops_b;
    end else begin
      data_a = (bypass_a || late_a) ? held_a : macro_a;
      data_b = (bypass_b || late_b) ? held_b : macro_b;
    end
  end

endmodule
