// ----------------------------------------------------------------------------
// hfs_demod_estimator_checker.sv : pilot order and smoothing step checks
// ----------------------------------------------------------------------------

module hfs_demod_estimator_checker
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic cancel,

    // Configuration
    input logic [ SYMBOL_W-1:0] duration,
    input logic [ANTENNA_W-1:0] last_antenna,
    input logic [     RB_W-1:0] n_rb,

    // Pilots and patterns
    input logic                 accept,
    input logic [     RB_W-1:0] pilot_rb,
    input logic [ SYMBOL_W-1:0] pilot_symbol,
    input logic [ANTENNA_W-1:0] pilot_antenna,
    input logic [          1:0] pilot_index,
    input logic                 dmrs_valid,
    input logic                 dmrs_ready,
    input logic [     RB_W-1:0] dmrs_rb,
    input logic [ SYMBOL_W-1:0] dmrs_symbol,

    // Smoothing steps
    input logic            issue,
    input logic            prologue,
    input logic [RB_W-1:0] step_rb,
    input logic [RB_W-1:0] filled,
    input logic [RB_W-1:0] released_rbs,
    input logic [     2:0] window_count,
    input logic [    16:0] reciprocal,

    // Outputs
    input logic chan_write,
    input logic rb_ready,
    input logic smoothed,
    input logic smoothed_last
);

  // ==========================================================================
  // Expected pilot order
  // ==========================================================================

  logic [     RB_W-1:0] next_rb;
  logic [ SYMBOL_W-1:0] next_symbol;
  logic [ANTENNA_W-1:0] next_antenna;
  logic [          1:0] next_pilot;
  logic [     RB_W-1:0] ready_count;
  logic                 finished;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      next_rb      <= '0;
      next_symbol  <= '0;
      next_antenna <= '0;
      next_pilot   <= '0;
    end else if (accept) begin
      if (next_pilot != 2'd2) begin
        next_pilot <= next_pilot + 1'b1;
      end else begin
        next_pilot <= '0;
        if (next_antenna != last_antenna) begin
          next_antenna <= next_antenna + 1'b1;
        end else begin
          next_antenna <= '0;
          if (next_symbol != duration - 2'd1) begin
            next_symbol <= next_symbol + 1'b1;
          end else begin
            next_symbol <= '0;
            next_rb     <= next_rb + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      ready_count <= '0;
      finished    <= 1'b0;
    end else begin
      if (rb_ready) begin
        ready_count <= ready_count + 1'b1;
      end
      if (smoothed_last) begin
        finished <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pilots
  // ==========================================================================

  a_pilot_order :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> pilot_rb == next_rb
      && pilot_symbol == next_symbol && pilot_antenna == next_antenna && pilot_index == next_pilot);

  a_pilot_inside :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> pilot_rb < n_rb);

  a_pattern_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> dmrs_valid && dmrs_rb == pilot_rb && dmrs_symbol == pilot_symbol);

  a_pattern_taken_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmrs_ready |-> accept && pilot_antenna == last_antenna && pilot_index == 2'd2);

  // A pilot of RB m overwrites the time sums of RB m-3
  a_sum_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> {1'b0, pilot_rb} <= {1'b0, step_rb} + 9'd2);

  // ==========================================================================
  // Smoothing steps
  // ==========================================================================

  a_issue_sums_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !prologue |-> ({1'b0, filled} >= {1'b0, step_rb} + 9'd2) || (filled == n_rb));

  // P0 of RB 0 needs RB 0 alone
  a_prologue_sums_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && prologue |-> filled != '0 && step_rb == '0);

  a_issue_entries_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> {1'b0, released_rbs} + 9'd1 >= {1'b0, step_rb});

  a_window_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> window_count >= 3'd1 && window_count <= 3'd5 && reciprocal != '0);

  // The start cycle already carries the next load's size
  a_filled_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !start |-> filled <= n_rb);

  a_release_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) released_rbs <= ready_count);

  a_ready_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !start |-> ready_count <= n_rb);

  a_nothing_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      finished && !start && !cancel |-> !chan_write && !smoothed && !issue);

  a_last_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) smoothed_last |-> rb_ready && smoothed);

endmodule

bind hfs_demod_estimator hfs_demod_estimator_checker u_estimator_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (cfg.start),
    .cancel       (cfg.cancel),
    .duration     (duration),
    .last_antenna (last_antenna),
    .n_rb         (n_rb),
    .accept       (accept),
    .pilot_rb     (pilot.rb),
    .pilot_symbol (pilot.symbol),
    .pilot_antenna(pilot.antenna),
    .pilot_index  (pilot.pilot),
    .dmrs_valid   (dmrs.valid),
    .dmrs_ready   (dmrs.ready),
    .dmrs_rb      (dmrs.rb),
    .dmrs_symbol  (dmrs.symbol),
    .issue        (issue),
    .prologue     (prologue),
    .step_rb      (step_rb),
    .filled       (filled),
    .released_rbs (released_rbs),
    .window_count (window_count),
    .reciprocal   (reciprocal),
    .chan_write   (chan.write),
    .rb_ready     (chan.rb_ready),
    .smoothed     (resid.smoothed),
    .smoothed_last(resid.smoothed_last)
);
