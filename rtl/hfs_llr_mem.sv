// ----------------------------------------------------------------------------
// hfs_llr_mem.sv : one lane's LLR bank, macros and small stages
// ----------------------------------------------------------------------------

module hfs_llr_mem
  import hfs_pkg::*;
#(
    parameter  int HALF_ROWS = 15,
    localparam int ROW_W     = $clog2(HALF_ROWS)
) (
    input logic clk,

    // Read request in the issue cycle
    input logic             rd_en,
    input logic [ROW_W-1:0] rd_row,

    // Read data in the execute cycle
    input  logic                           src_flops,
    input  logic [ STAGE_W-1:0]            src_stage,
    input  logic                           bypass_a,
    input  logic                           bypass_b,
    input  logic [ROW_LLRS-1:0][LLR_W-1:0] last_row,
    output logic [ROW_LLRS-1:0][LLR_W-1:0] data_a,
    output logic [ROW_LLRS-1:0][LLR_W-1:0] data_b,

    // Write in the execute cycle
    input logic                           we_macro,
    input logic                           we_half_b,
    input logic [   ROW_W-1:0]            wr_row,
    input logic                           we_flops,
    input logic [ STAGE_W-1:0]            wr_stage,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] wr_data
);

  localparam int ROW_BITS = ROW_LLRS * LLR_W;

  // ==========================================================================
  // Stages 5 and up: a-half and b-half macros
  // ==========================================================================

  logic [ROW_BITS-1:0] macro_a;
  logic [ROW_BITS-1:0] macro_b;

  hfs_rf_1r1w #(
      .WIDTH    (ROW_BITS),
      .DEPTH    (HALF_ROWS),
      .USE_MACRO(1'b1)
  ) u_half_a (
      .clk  (clk),
      .we   (we_macro && !we_half_b),
      .waddr(wr_row),
      .wdata(wr_data),
      .re   (rd_en),
      .raddr(rd_row),
      .rdata(macro_a)
  );

  hfs_rf_1r1w #(
      .WIDTH    (ROW_BITS),
      .DEPTH    (HALF_ROWS),
      .USE_MACRO(1'b1)
  ) u_half_b (
      .clk  (clk),
      .we   (we_macro && we_half_b),
      .waddr(wr_row),
      .wdata(wr_data),
      .re   (rd_en),
      .raddr(rd_row),
      .rdata(macro_b)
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

  // A macro read of the row written in the same cycle returns the old data,
  // so the row is taken from the result register instead.
  always_comb begin
    if (src_flops) begin
      data_a = flops_a;
      data_b = flops_b;
    end else begin
      data_a = bypass_a ? last_row : macro_a;
      data_b = bypass_b ? last_row : macro_b;
    end
  end

endmodule
