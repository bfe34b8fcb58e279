// ----------------------------------------------------------------------------
// hfs_code_checker.sv : code constructor handshakes and build invariants
// ----------------------------------------------------------------------------

module hfs_code_checker
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Hypothesis intake
    input logic hyp_valid,
    input logic hyp_ready,
    input hyp_t hyp_data,

    // Table set hand-off
    input logic                code_valid,
    input logic                code_done,
    input hyp_t                code_hyp,
    input logic [N_LOG2_W-1:0] code_log2,
    input logic [   CRC_W-1:0] code_crc,

    // Build progress
    input logic           accept,
    input logic           building,
    input logic           transfer,
    input logic           mask_done,
    input logic           scan_exhausted,
    input logic [K_W-1:0] info_count,
    input logic [K_W-1:0] build_k
);

  // Accept to complete build copy, the specification's construction bound
  localparam int BUILD_CYCLES_MAX = 100;
  localparam int CYCLE_W = 8;

  logic [CYCLE_W-1:0] build_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      build_cycles <= '0;
    end else if (building && build_cycles != '1) begin
      build_cycles <= build_cycles + CYCLE_W'(1);
    end
  end

  // ==========================================================================
  // Hypothesis handshake
  // ==========================================================================

  hyp_held :
  assert property (@(posedge clk) disable iff (!rst_n) hyp_valid && !hyp_ready |=> hyp_valid)
  else $error("hfs_code_checker: hypothesis valid dropped before ready");

  hyp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hyp_valid && !hyp_ready |=> $stable(
      hyp_data
  ))
  else $error("hfs_code_checker: hypothesis changed while waiting");

  ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hyp_ready |-> !building)
  else $error("hfs_code_checker: ready during a build");

  // ==========================================================================
  // Table set hand-off
  // ==========================================================================

  done_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) code_done |-> code_valid)
  else $error("hfs_code_checker: done without a valid table set");

  valid_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid && !code_done |=> code_valid)
  else $error("hfs_code_checker: table set withdrawn before done");

  read_copy_stable :
  assert property (@(posedge clk) disable iff (!rst_n) code_valid && !code_done |=> $stable(
      code_hyp
  ) && $stable(
      code_log2
  ) && $stable(
      code_crc
  ))
  else $error("hfs_code_checker: read copy changed while in use");

  transfer_into_free_copy :
  assert property (@(posedge clk) disable iff (!rst_n) transfer |-> !code_valid || code_done)
  else $error("hfs_code_checker: transfer over a read copy in use");

  size_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    code_valid |-> code_log2 >= N_LOG2_W'(N_LOG2_MIN) && code_log2 <= N_LOG2_W'(N_LOG2_MAX))
  else $error("hfs_code_checker: code size out of range");

  // ==========================================================================
  // Build
  // ==========================================================================

  threshold_reached :
  assert property (@(posedge clk) disable iff (!rst_n) !scan_exhausted)
  else $error("hfs_code_checker: fewer eligible positions than K");

  information_count :
  assert property (@(posedge clk) disable iff (!rst_n) mask_done |-> info_count == build_k)
  else $error("hfs_code_checker: information set size differs from K");

  build_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    building |-> build_cycles < CYCLE_W'(BUILD_CYCLES_MAX))
  else $error("hfs_code_checker: build longer than %0d cycles", BUILD_CYCLES_MAX);

endmodule

bind hfs_code_constructor hfs_code_checker u_code_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .hyp_valid     (hyp.valid),
    .hyp_ready     (hyp.ready),
    .hyp_data      (hyp.hyp),
    .code_valid    (code.valid),
    .code_done     (code.done),
    .code_hyp      (code.hyp),
    .code_log2     (code.n_log2),
    .code_crc      (code.crc_init),
    .accept        (accept),
    .building      (building),
    .transfer      (transfer),
    .mask_done     (mask_done),
    .scan_exhausted(scan_exhausted),
    .info_count    (info_count),
    .build_k       (build_hyp.k_len)
);
