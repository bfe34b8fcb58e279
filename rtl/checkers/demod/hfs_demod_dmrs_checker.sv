// ----------------------------------------------------------------------------
// hfs_demod_dmrs_checker.sv : DMRS pattern handshake and order checks
// ----------------------------------------------------------------------------

module hfs_demod_dmrs_checker
  import hfs_demod_pkg::*;
#(
    parameter int FIRST_PATTERN_CYCLES = 40
) (
    input logic clk,
    input logic rst_n,

    // Load commands and shadow sizes
    input logic            start,
    input logic            cancel,
    input logic [     1:0] duration,
    input logic [RB_W-1:0] n_rb,

    // Patterns
    input logic                valid,
    input logic                ready,
    input logic [         5:0] bits,
    input logic [    RB_W-1:0] rb,
    input logic [SYMBOL_W-1:0] symbol
);

  localparam int WAIT_W = $clog2(FIRST_PATTERN_CYCLES + 2);

  logic take;

  assign take = valid & ready;

  // ==========================================================================
  // Handshake
  // ==========================================================================

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready && !start && !cancel |=> valid && $stable(
      bits
  ) && $stable(
      rb
  ) && $stable(
      symbol
  ));

  a_no_valid_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) cancel && !start |=> !valid);

  a_no_valid_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !valid);

  // ==========================================================================
  // Input order
  // ==========================================================================

  logic [    RB_W-1:0] next_rb;
  logic [SYMBOL_W-1:0] next_symbol;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      next_rb     <= '0;
      next_symbol <= '0;
    end else if (take) begin
      if (next_symbol == duration - 1'b1) begin
        next_rb     <= next_rb + 1'b1;
        next_symbol <= '0;
      end else begin
        next_symbol <= next_symbol + 1'b1;
      end
    end
  end

  a_input_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> rb == next_rb && symbol == next_symbol);

  a_tags_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> rb < n_rb && symbol < duration);

  // ==========================================================================
  // Start-up
  // ==========================================================================

  logic              waiting;
  logic [WAIT_W-1:0] wait_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || cancel) begin
      waiting     <= 1'b0;
      wait_cycles <= '0;
    end else if (start) begin
      waiting     <= 1'b1;
      wait_cycles <= '0;
    end else if (valid) begin
      waiting <= 1'b0;
    end else if (waiting) begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  a_first_pattern_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting |-> wait_cycles < WAIT_W'(FIRST_PATTERN_CYCLES));

endmodule

bind hfs_demod_dmrs hfs_demod_dmrs_checker u_dmrs_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (cfg.start),
    .cancel  (cfg.cancel),
    .duration(cfg.cfg.duration),
    .n_rb    (cfg.size.n_rb),
    .valid   (dmrs.valid),
    .ready   (dmrs.ready),
    .bits    (dmrs.bits),
    .rb      (dmrs.rb),
    .symbol  (dmrs.symbol)
);
