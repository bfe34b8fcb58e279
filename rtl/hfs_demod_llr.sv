// ----------------------------------------------------------------------------
// hfs_demod_llr.sv : store mantissas to scaled, descrambled 6-bit LLRs
// ----------------------------------------------------------------------------

module hfs_demod_llr
  import hfs_demod_pkg::*;
#(
    localparam int ITEM_LLRS = REG_DATA_RES,
    localparam int ITEM_W    = ITEM_LLRS * LLR_W
) (
    input logic clk,
    input logic rst_n,

    // Store read tags, in the cycle of the read
    input logic read,
    input logic read_first,
    input logic read_last,

    // Store data, in the cycle after the read
    input mant_t [REG_DATA_RES-1:0] read_res,
    input logic  [       EXP_W-1:0] read_exponent,

    // Gain of the load
    input logic        [      GAIN_W-1:0] gain,
    input logic signed [GAIN_SHIFT_W-1:0] gain_shift,

    // Scrambling bits of the item entering the multipliers
    output logic                 scramble_step,
    output logic                 scramble_restart,
    input  logic [ITEM_LLRS-1:0] scramble_bits,

    // Half-REG items, soft bits in order
    output logic              item_valid,
    output logic [ITEM_W-1:0] item_llrs,
    output logic              item_last
);

  localparam int MAGNITUDE_W = MANT_W - 1;
  localparam int PRODUCT_W = MAGNITUDE_W + GAIN_W;
  localparam int GUARD_W = 6;
  localparam int WIDE_W = PRODUCT_W + GUARD_W;
  localparam int AMOUNT_W = $clog2(WIDE_W);
  localparam int SHIFT_W = GAIN_SHIFT_W + 1;
  localparam int Q_W = LLR_W;
  localparam logic [Q_W-1:0] Q_MAX = '1;

  // ==========================================================================
  // Row halves
  // ==========================================================================
  // The low half of a row enters the multipliers straight from the store,
  // and the high half waits one cycle. Reads are never back to back, so the
  // two halves never meet.

  logic [2*ITEM_LLRS-1:0][MANT_W-1:0] row_parts;
  logic                               data_valid_q;
  logic                               data_first_q;
  logic                               data_last_q;
  logic                               held_valid_q;
  logic                               held_last_q;
  logic [  ITEM_LLRS-1:0][MANT_W-1:0] held_parts_q;
  logic [      EXP_W-1:0]             held_exponent_q;

  assign row_parts = read_res;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
      data_first_q <= 1'b0;
      data_last_q  <= 1'b0;
      held_valid_q <= 1'b0;
      held_last_q  <= 1'b0;
    end else begin
      data_valid_q <= read;
      data_first_q <= read_first;
      data_last_q  <= read_last;
      held_valid_q <= data_valid_q;
      held_last_q  <= data_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      held_parts_q    <= row_parts[2*ITEM_LLRS-1:ITEM_LLRS];
      held_exponent_q <= read_exponent;
    end
  end

  logic [ITEM_LLRS-1:0][MANT_W-1:0] parts;
  logic [    EXP_W-1:0]             exponent;
  logic                             enter;
  logic                             enter_last;

  assign enter            = data_valid_q || held_valid_q;
  assign enter_last       = held_valid_q && held_last_q;
  assign parts            = data_valid_q ? row_parts[ITEM_LLRS-1:0] : held_parts_q;
  assign exponent         = data_valid_q ? read_exponent : held_exponent_q;

  assign scramble_step    = enter;
  assign scramble_restart = data_valid_q && data_first_q;

  // ==========================================================================
  // Multiply
  // ==========================================================================
  // Mantissas are symmetric (never -64), so a six-bit magnitude times the
  // gain gives |p|. The sign joins the scrambling bit.

  logic        [ITEM_LLRS-1:0][MAGNITUDE_W-1:0] magnitudes;
  logic signed [  SHIFT_W-1:0]                  shift;
  logic        [PRODUCT_W-1:0]                  product_q    [ITEM_LLRS];
  logic        [ITEM_LLRS-1:0]                  negate_q;
  logic                                         shift_low_q;
  logic                                         shift_high_q;
  logic        [ AMOUNT_W-1:0]                  amount_q;
  logic                                         valid_q;
  logic                                         last_q;

  // Shift right of p 2^6 by s + 5 gives twice the scaled value, one guard
  // bit for the rounding.
  assign shift = SHIFT_W'(gain_shift) - SHIFT_W'(signed'({1'b0, exponent})) + SHIFT_W'(5);

  always_comb begin
    for (int k = 0; k < ITEM_LLRS; k++) begin
      magnitudes[k] = parts[k][MANT_W-1] ? MAGNITUDE_W'(-parts[k]) : MAGNITUDE_W'(parts[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      last_q  <= 1'b0;
    end else begin
      valid_q <= enter;
      last_q  <= enter_last;
    end
  end

  always_ff @(posedge clk) begin
    if (enter) begin
      for (int k = 0; k < ITEM_LLRS; k++) begin
        product_q[k] <= PRODUCT_W'(magnitudes[k]) * PRODUCT_W'(gain);
        negate_q[k]  <= parts[k][MANT_W-1] ^ scramble_bits[k];
      end
      shift_low_q  <= shift < 0;
      shift_high_q <= shift >= SHIFT_W'(WIDE_W);
      amount_q     <= AMOUNT_W'(shift);
    end
  end

  // ==========================================================================
  // Shift, round and saturate
  // ==========================================================================
  // q is the value before rounding with one fraction bit, clamped to 63.
  // Rounding half away from zero is then (q + 1) >> 1 on the magnitude. q
  // overflows exactly when |p| has a bit at or above the shift, so one mask
  // serves all nine parts and only the low six bits are shifted.

  logic [PRODUCT_W-1:0] high_mask;

  assign high_mask = {PRODUCT_W{1'b1}} << amount_q;

  always_comb begin
    for (int k = 0; k < ITEM_LLRS; k++) begin
      logic [  Q_W-1:0] window;
      logic [  Q_W-1:0] q;
      logic [LLR_W-2:0] magnitude;

      window = Q_W'({product_q[k], GUARD_W'(0)} >> amount_q);
      if (shift_low_q) begin
        q = product_q[k] != '0 ? Q_MAX : '0;
      end else if (shift_high_q) begin
        q = '0;
      end else if ((product_q[k] & high_mask) != '0) begin
        q = Q_MAX;
      end else begin
        q = window;
      end

      magnitude = q == Q_MAX ? (LLR_W - 1)'(LLR_MAX) : (LLR_W - 1)'((q + 1'b1) >> 1);
      item_llrs[k*LLR_W+:LLR_W] = negate_q[k] ? -{1'b0, magnitude} : {1'b0, magnitude};
    end
  end

  assign item_valid = valid_q;
  assign item_last  = last_q;

endmodule
