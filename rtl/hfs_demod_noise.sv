// ----------------------------------------------------------------------------
// hfs_demod_noise.sv : residual energy, pilot power and LLR gain
// ----------------------------------------------------------------------------

module hfs_demod_noise
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hfs_demod_cfg_if.unit     cfg,
    hfs_demod_resid_if.noise  resid,
    hfs_demod_load_if.backend load
);

  localparam int SQUARE_W = 2 * RE_W;
  localparam int CROSS_W = HEST_W + TSUM_W;
  localparam int ACC_W = ENERGY_W;
  localparam int SCALE_W = 8;
  localparam int DIVIDE_W = ENERGY_W;
  localparam int NORM_W = 6;
  localparam int QUOTIENT_W = GAIN_W + 1;
  localparam int STEP_W = 5;

  typedef enum logic [2:0] {
    IDLE,
    ACCUMULATE,
    TOTAL,
    SCALE,
    NORMALIZE,
    DIVIDE,
    FINISH
  } state_e;

  state_e state;
  logic   flush;

  assign flush = cfg.start | cfg.cancel;

  // Squares are built from the magnitude with each cross product taken once,
  // which halves the partial products of a general multiplier.
  function automatic logic [2*HEST_W-1:0] square_of(input logic signed [HEST_W-1:0] value);
    logic [  HEST_W-1:0] magnitude;
    logic [  HEST_W-1:0] upper;
    logic [2*HEST_W-1:0] result;
    magnitude = value[HEST_W-1] ? HEST_W'(-value) : HEST_W'(value);
    result = '0;
    for (int index = 0; index < HEST_W; index++) begin
      upper = magnitude[index] ? magnitude >> (index + 1) : '0;
      result = result + (((2 * HEST_W)'(magnitude[index]) << (2 * index))
          | ((2 * HEST_W)'(upper) << (2 * index + 2)));
    end
    return result;
  endfunction

  // ==========================================================================
  // Received pilot energy
  // ==========================================================================
  // Each LS estimate is the received pilot times a unit-magnitude sign pair
  // scaled by the square root of two, so |e|^2 is 2|y|^2. Pilots come at
  // most every other cycle and stay in place, so one multiplier squares the
  // in-phase part and then the quadrature part.

  logic                       square_q;
  logic                       square_valid;
  logic signed [    RE_W-1:0] square_operand;
  logic        [SQUARE_W-1:0] square;

  assign square_operand = square_q ? resid.received_re.q : resid.received_re.i;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_q     <= 1'b0;
      square_valid <= 1'b0;
    end else if (flush) begin
      square_q     <= 1'b0;
      square_valid <= 1'b0;
    end else begin
      square_q     <= resid.received;
      square_valid <= resid.received | square_q;
    end
  end

  always_ff @(posedge clk) begin
    if (resid.received || square_q) begin
      square <= SQUARE_W'(square_of(HEST_W'(square_operand)));
    end
  end

  // ==========================================================================
  // Smoothed pilot terms
  // ==========================================================================

  logic [DOF_W-1:0] dof;

  // w(n) = 4096 (1 - 1/n) rounded
  always_comb begin
    unique case (resid.smoothed_count)
      4'd2:    dof = 12'd2048;
      4'd3:    dof = 12'd2731;
      4'd4:    dof = 12'd3072;
      4'd5:    dof = 12'd3277;
      4'd6:    dof = 12'd3413;
      4'd8:    dof = 12'd3584;
      4'd9:    dof = 12'd3641;
      4'd10:   dof = 12'd3686;
      4'd12:   dof = 12'd3755;
      4'd15:   dof = 12'd3823;
      default: dof = '0;
    endcase
  end

  logic                      product_valid;
  logic                      product_first;
  logic                      product_last;
  logic signed [CROSS_W-1:0] product_cross;
  logic        [CROSS_W-1:0] product_power;
  logic        [  DOF_W-1:0] product_dof;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product_first <= 1'b0;
      product_last  <= 1'b0;
    end else if (flush) begin
      product_valid <= 1'b0;
      product_first <= 1'b0;
      product_last  <= 1'b0;
    end else begin
      product_valid <= resid.smoothed;
      product_first <= resid.smoothed & ~resid.smoothed_part;
      product_last  <= resid.smoothed & resid.smoothed_last;
    end
  end

  always_ff @(posedge clk) begin
    if (resid.smoothed) begin
      product_cross <= resid.smoothed_value * resid.smoothed_tsum;
      product_power <= CROSS_W'(square_of(resid.smoothed_value));
      product_dof   <= dof;
    end
  end

  // ==========================================================================
  // Load sums
  // ==========================================================================
  // E = sum |e|^2 - 2 sum Re(h* T) + D sum |h|^2 equals the residual energy
  // exactly. It is summed term by term, wrapping at 48 bits, which E itself
  // never exceeds, so the result matches the three separate sums.

  logic [  ACC_W-1:0] energy_sum;
  logic [  ACC_W-1:0] energy_total;
  logic [  ACC_W-1:0] received_term;
  logic [  ACC_W-1:0] residual_term;
  logic [CROSS_W+1:0] power_times_duration;

  always_comb begin
    power_times_duration = (CROSS_W + 2)'(product_power);
    if (cfg.cfg.duration >= 2'd2) begin
      power_times_duration = power_times_duration + (CROSS_W + 2)'(product_power);
    end
    if (cfg.cfg.duration == 2'd3) begin
      power_times_duration = power_times_duration + (CROSS_W + 2)'(product_power);
    end
    received_term = square_valid ? ACC_W'({square, 1'b0}) : '0;
    residual_term = product_valid ? ACC_W'(power_times_duration) - (ACC_W'(product_cross) <<< 1)
        : '0;
  end

  assign energy_total = energy_sum;

  logic [        ACC_W-1:0] power_sum;
  logic [     WEIGHT_W-1:0] dof_sum;
  logic [PILOT_COUNT_W-1:0] pilot_sum;
  logic                     sums_done;
  logic                     stored;

  // The sums are the measurement outputs, so only a start clears them. A
  // cancel leaves them in place, which keeps the last load's values until the
  // next start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_sum <= '0;
      power_sum  <= '0;
      dof_sum    <= '0;
      pilot_sum  <= '0;
    end else if (cfg.start) begin
      energy_sum <= '0;
      power_sum  <= '0;
      dof_sum    <= '0;
      pilot_sum  <= '0;
    end else begin
      if (square_valid || product_valid) begin
        energy_sum <= energy_sum + received_term + residual_term;
      end
      if (product_valid) begin
        power_sum <= power_sum + ACC_W'(product_power);
      end
      if (product_valid && product_first) begin
        dof_sum   <= dof_sum + WEIGHT_W'(product_dof);
        pilot_sum <= pilot_sum + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sums_done <= 1'b0;
      stored    <= 1'b0;
    end else if (flush) begin
      sums_done <= 1'b0;
      stored    <= 1'b0;
    end else begin
      sums_done <= product_last;
      if (resid.stored) begin
        stored <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Energy and weight
  // ==========================================================================

  logic [WEIGHT_W-1:0] weight_total;
  logic                fallback;

  always_comb begin
    weight_total = dof_sum;
    if (cfg.cfg.duration >= 2'd2) begin
      weight_total = weight_total + dof_sum;
    end
    if (cfg.cfg.duration == 2'd3) begin
      weight_total = weight_total + dof_sum;
    end
  end

  assign fallback = weight_total == '0;

  // ==========================================================================
  // Divider
  // ==========================================================================
  // The numerator N = LLR_SCALE x Q' is built in the remainder by eight
  // shift-adds. Both operands are then shifted up to bit 47, so the quotient
  // of 17 restoring steps lies in 2^15 to 2^17 and one more shift brings it
  // to 16 bits.

  logic [WEIGHT_W-1:0] multiplicand;
  logic [SCALE_W-1:0] multiplier;
  logic [STEP_W-1:0] step;
  logic [DIVIDE_W-1:0] divisor;
  logic [DIVIDE_W:0] remainder;
  logic [QUOTIENT_W-1:0] quotient;
  logic [NORM_W-1:0] numerator_shift;
  logic [NORM_W-1:0] denominator_shift;
  logic [DIVIDE_W:0] difference;
  logic noise_zero;
  logic [GAIN_W-1:0] gain;
  logic signed [GAIN_SHIFT_W-1:0] gain_shift;

  assign difference = remainder - {1'b0, divisor};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
    end else if (cfg.cancel) begin
      state <= IDLE;
    end else if (cfg.start) begin
      state <= ACCUMULATE;
    end else begin
      unique case (state)
        ACCUMULATE: begin
          if (sums_done) begin
            state <= TOTAL;
          end
        end
        TOTAL: begin
          state <= SCALE;
        end
        SCALE: begin
          if (step == STEP_W'(SCALE_W - 1)) begin
            state <= NORMALIZE;
          end
        end
        NORMALIZE: begin
          if (noise_zero || remainder == '0) begin
            state <= FINISH;
          end else if (remainder[DIVIDE_W-1] && divisor[DIVIDE_W-1]) begin
            state <= DIVIDE;
          end
        end
        DIVIDE: begin
          if (step == STEP_W'(QUOTIENT_W - 1)) begin
            state <= FINISH;
          end
        end
        FINISH: begin
          if (stored) begin
            state <= IDLE;
          end
        end
        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (state)
      TOTAL: begin
        divisor           <= fallback ? ENERGY_W'(cfg.cfg.fallback) : energy_total;
        noise_zero        <= fallback ? cfg.cfg.fallback == '0 : energy_total == '0;
        multiplicand      <= fallback ? WEIGHT_W'(FALLBACK_WEIGHT) : weight_total;
        multiplier        <= cfg.cfg.llr_scale;
        remainder         <= '0;
        quotient          <= '0;
        numerator_shift   <= '0;
        denominator_shift <= '0;
        step              <= '0;
      end
      SCALE: begin
        if (multiplier[step[2:0]]) begin
          remainder <= remainder + ((DIVIDE_W + 1)'(multiplicand) << step[2:0]);
        end
        step <= (step == STEP_W'(SCALE_W - 1)) ? '0 : step + 1'b1;
      end
      NORMALIZE: begin
        if (!remainder[DIVIDE_W-1]) begin
          remainder       <= remainder << 1;
          numerator_shift <= numerator_shift + 1'b1;
        end
        if (!divisor[DIVIDE_W-1]) begin
          divisor           <= divisor << 1;
          denominator_shift <= denominator_shift + 1'b1;
        end
      end
      DIVIDE: begin
        if (!difference[DIVIDE_W]) begin
          remainder <= {difference[DIVIDE_W-1:0], 1'b0};
        end else begin
          remainder <= {remainder[DIVIDE_W-1:0], 1'b0};
        end
        quotient <= {quotient[QUOTIENT_W-2:0], ~difference[DIVIDE_W]};
        step     <= step + 1'b1;
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Gain
  // ==========================================================================
  // A zero quotient is left only by a zero numerator.

  always_comb begin
    if (noise_zero) begin
      gain       = '1;
      gain_shift = '0;
    end else if (quotient == '0) begin
      gain       = '0;
      gain_shift = '0;
    end else if (quotient[QUOTIENT_W-1]) begin
      gain = quotient[QUOTIENT_W-1:1];
      gain_shift = GAIN_SHIFT_W'(15 + 2) + GAIN_SHIFT_W'(numerator_shift)
          - GAIN_SHIFT_W'(denominator_shift);
    end else begin
      gain = quotient[GAIN_W-1:0];
      gain_shift = GAIN_SHIFT_W'(16 + 2) + GAIN_SHIFT_W'(numerator_shift)
          - GAIN_SHIFT_W'(denominator_shift);
    end
  end

  // ==========================================================================
  // Load end
  // ==========================================================================

  assign load.energy = energy_total;
  assign load.weight = weight_total;
  assign load.power  = power_sum[POWER_W-1:0];
  assign load.pilots = pilot_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load.done           <= 1'b0;
      load.noise_zero     <= 1'b0;
      load.noise_fallback <= 1'b0;
      load.gain           <= '0;
      load.gain_shift     <= '0;
    end else if (state == FINISH && stored && !flush) begin
      load.done           <= 1'b1;
      load.noise_zero     <= noise_zero;
      load.noise_fallback <= fallback;
      load.gain           <= gain;
      load.gain_shift     <= gain_shift;
    end else begin
      load.done <= 1'b0;
    end
  end

endmodule
