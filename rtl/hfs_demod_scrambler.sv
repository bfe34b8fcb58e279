// ----------------------------------------------------------------------------
// hfs_demod_scrambler.sv : PDCCH scrambling Gold sequence, nine bits a step
// ----------------------------------------------------------------------------

module hfs_demod_scrambler
  import hfs_demod_pkg::*;
#(
    localparam int STEP_BITS = REG_DATA_RES
) (
    input logic clk,
    input logic rst_n,

    // Sequence start, once per image
    input logic        load,
    input logic [30:0] c_init,

    // One step per half-REG item, restart goes back to d(0)
    input  logic                 step,
    input  logic                 restart,
    output logic [STEP_BITS-1:0] bits
);

  localparam int LFSR_W = 31;
  localparam int OFFSET = 1600;

  typedef logic [LFSR_W-1:0] window_t;

  // ==========================================================================
  // Offset constants
  // ==========================================================================
  // Windows hold x(n) to x(n + 30) with x(n) in bit 0. The x2 jump is a
  // GF(2) matrix whose row i lists the c_init bits that x2(1600 + i) sums.

  function automatic window_t x1_at_offset();
    window_t window;
    window = window_t'(1);
    for (int n = 0; n < OFFSET; n++) begin
      window = {window[3] ^ window[0], window[LFSR_W-1:1]};
    end
    return window;
  endfunction

  function automatic window_t [LFSR_W-1:0] x2_jump();
    window_t [LFSR_W-1:0] rows;
    window_t              feedback;
    for (int i = 0; i < LFSR_W; i++) begin
      rows[i] = window_t'(1) << i;
    end
    for (int n = 0; n < OFFSET; n++) begin
      feedback = rows[0] ^ rows[1] ^ rows[2] ^ rows[3];
      for (int i = 0; i < LFSR_W - 1; i++) begin
        rows[i] = rows[i+1];
      end
      rows[LFSR_W-1] = feedback;
    end
    return rows;
  endfunction

  localparam window_t X1_START = x1_at_offset();
  localparam window_t [LFSR_W-1:0] X2_JUMP = x2_jump();

  // ==========================================================================
  // Nine-bit advance
  // ==========================================================================

  function automatic window_t x1_advance(window_t window);
    logic [LFSR_W+STEP_BITS-1:0] bits_ahead;
    bits_ahead[LFSR_W-1:0] = window;
    for (int i = 0; i < STEP_BITS; i++) begin
      bits_ahead[LFSR_W+i] = bits_ahead[i+3] ^ bits_ahead[i];
    end
    return bits_ahead[LFSR_W+STEP_BITS-1:STEP_BITS];
  endfunction

  function automatic window_t x2_advance(window_t window);
    logic [LFSR_W+STEP_BITS-1:0] bits_ahead;
    bits_ahead[LFSR_W-1:0] = window;
    for (int i = 0; i < STEP_BITS; i++) begin
      bits_ahead[LFSR_W+i] = bits_ahead[i+3] ^ bits_ahead[i+2] ^ bits_ahead[i+1] ^ bits_ahead[i];
    end
    return bits_ahead[LFSR_W+STEP_BITS-1:STEP_BITS];
  endfunction

  // ==========================================================================
  // Generator
  // ==========================================================================

  window_t x2_start;
  window_t x2_start_q;
  window_t x1_q;
  window_t x2_q;
  window_t x1_now;
  window_t x2_now;

  always_comb begin
    for (int i = 0; i < LFSR_W; i++) begin
      x2_start[i] = ^(X2_JUMP[i] & c_init);
    end
  end

  assign x1_now = restart ? X1_START : x1_q;
  assign x2_now = restart ? x2_start_q : x2_q;
  assign bits   = x1_now[STEP_BITS-1:0] ^ x2_now[STEP_BITS-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x2_start_q <= '0;
      x1_q       <= '0;
      x2_q       <= '0;
    end else begin
      if (load) begin
        x2_start_q <= x2_start;
      end
      if (step) begin
        x1_q <= x1_advance(x1_now);
        x2_q <= x2_advance(x2_now);
      end
    end
  end

endmodule
