// ----------------------------------------------------------------------------
// hfs_sc_pe.sv : min-sum f and g element
// ----------------------------------------------------------------------------

module hfs_sc_pe
  import hfs_pkg::*;
(
    input  logic             g_op,
    input  logic [LLR_W-1:0] alpha_a,
    input  logic [LLR_W-1:0] alpha_b,
    input  logic             beta,
    output logic [LLR_W-1:0] alpha_out
);

  localparam int MAG_W = LLR_W - 1;
  localparam int SUM_W = LLR_W + 1;

  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'(LLR_MAX);
  localparam logic signed [SUM_W-1:0] SUM_MIN = -SUM_W'(LLR_MAX);

  logic [MAG_W-1:0] mag_a;
  logic [MAG_W-1:0] mag_b;
  logic [MAG_W-1:0] mag_min;
  logic [LLR_W-1:0] f_out;

  logic signed [SUM_W-1:0] sum;
  logic [LLR_W-1:0] g_out;

  // Magnitudes
  // LLRs stay inside -127..127, so the magnitude fits in seven bits.
  assign mag_a   = alpha_a[LLR_W-1] ? MAG_W'(-alpha_a) : alpha_a[MAG_W-1:0];
  assign mag_b   = alpha_b[LLR_W-1] ? MAG_W'(-alpha_b) : alpha_b[MAG_W-1:0];

  // f
  assign mag_min = (mag_a < mag_b) ? mag_a : mag_b;
  assign f_out   = (alpha_a[LLR_W-1] ^ alpha_b[LLR_W-1]) ? -{1'b0, mag_min} : {1'b0, mag_min};

  // g with symmetric saturation
  always_comb begin
    if (beta) begin
      sum = SUM_W'(signed'(alpha_b)) - SUM_W'(signed'(alpha_a));
    end else begin
      sum = SUM_W'(signed'(alpha_b)) + SUM_W'(signed'(alpha_a));
    end

    if (sum > SUM_MAX) begin
      g_out = LLR_W'(LLR_MAX);
    end else if (sum < SUM_MIN) begin
      g_out = -LLR_W'(LLR_MAX);
    end else begin
      g_out = sum[LLR_W-1:0];
    end
  end

  assign alpha_out = g_op ? g_out : f_out;

endmodule
