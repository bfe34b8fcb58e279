// ----------------------------------------------------------------------------
// hfs_demod_gold_jump.sv : fixed GF(2) jump of a Gold register
// ----------------------------------------------------------------------------

module hfs_demod_gold_jump #(
    parameter int         STEPS = 6,
    parameter logic [3:0] TAPS  = 4'b1001
) (
    input  logic [30:0] state,
    output logic [30:0] jumped
);

  localparam int GOLD_W = 31;

  typedef logic [GOLD_W-1:0][GOLD_W-1:0] matrix_t;

  // ==========================================================================
  // Jump matrix
  // ==========================================================================
  // State bit i is x(p + i). The window holds, for x(p + step + i), the set of
  // state bits whose sum gives it, and TAPS picks the feedback terms among
  // x(i) to x(i + 3).

  function automatic matrix_t jump_matrix(input int steps);
    matrix_t              window;
    logic    [GOLD_W-1:0] feedback;
    for (int row = 0; row < GOLD_W; row++) begin
      window[row] = GOLD_W'(1) << row;
    end
    for (int step = 0; step < steps; step++) begin
      feedback = '0;
      for (int tap = 0; tap < 4; tap++) begin
        if (TAPS[tap]) begin
          feedback ^= window[tap];
        end
      end
      window = {feedback, window[GOLD_W-1:1]};
    end
    return window;
  endfunction

  localparam matrix_t MATRIX = jump_matrix(STEPS);

  // ==========================================================================
  // Jump network
  // ==========================================================================

  always_comb begin
    for (int row = 0; row < GOLD_W; row++) begin
      jumped[row] = ^(MATRIX[row] & state);
    end
  end

endmodule
