// ----------------------------------------------------------------------------
// hfs_demod_noise_checker.sv : load end and gain range checks
// ----------------------------------------------------------------------------

module hfs_demod_noise_checker
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic cancel,

    // Configuration
    input logic [RB_W-1:0] n_rb,
    input logic [     2:0] antennas,

    // Load end
    input logic                            stored,
    input logic                            done,
    input logic                            noise_zero,
    input logic        [PILOT_COUNT_W-1:0] pilots,
    input logic        [       GAIN_W-1:0] gain,
    input logic signed [ GAIN_SHIFT_W-1:0] gain_shift
);

  logic stored_seen;
  logic done_seen;
  logic cancelled;
  logic [PILOT_COUNT_W-1:0] expected_pilots;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_seen <= 1'b0;
      done_seen   <= 1'b0;
      cancelled   <= 1'b1;
    end else if (start) begin
      stored_seen <= 1'b0;
      done_seen   <= 1'b0;
      cancelled   <= 1'b0;
    end else begin
      if (stored) begin
        stored_seen <= 1'b1;
      end
      if (done) begin
        done_seen <= 1'b1;
      end
      if (cancel) begin
        cancelled <= 1'b1;
      end
    end
  end

  assign expected_pilots = PILOT_COUNT_W'(3) * PILOT_COUNT_W'(n_rb) * PILOT_COUNT_W'(antennas);

  // ==========================================================================
  // Load end
  // ==========================================================================

  a_done_after_store :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> stored_seen);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !done_seen);

  // A done that meets the cancel itself is dropped by the registers
  a_no_done_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !cancelled);

  a_every_pilot_counted :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pilots == expected_pilots);

  // ==========================================================================
  // Gain
  // ==========================================================================

  a_gain_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !noise_zero && gain != '0 |-> gain[GAIN_W-1]
      && gain_shift >= -7'sd15 && gain_shift <= 7'sd63);

  a_gain_zero_noise :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && noise_zero |-> gain == '1 && gain_shift == '0);

  a_gain_empty :
  assert property (@(posedge clk) disable iff (!rst_n) done && gain == '0 |-> gain_shift == '0);

endmodule

bind hfs_demod_noise hfs_demod_noise_checker u_noise_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (cfg.start),
    .cancel    (cfg.cancel),
    .n_rb      (cfg.size.n_rb),
    .antennas  (cfg.cfg.antennas),
    .stored    (resid.stored),
    .done      (load.done),
    .noise_zero(load.noise_zero),
    .pilots    (load.pilots),
    .gain      (load.gain),
    .gain_shift(load.gain_shift)
);
