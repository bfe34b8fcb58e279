// ----------------------------------------------------------------------------
// hfs_path_checker.sv : path unit invariants and handshakes
// ----------------------------------------------------------------------------

module hfs_path_checker
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // Requests and responses
    input logic                         accept,
    input logic                         op_start,
    input logic                         op_select,
    input logic                         resp_valid,
    input logic [L_MAX-1:0]             resp_live,
    input logic [L_MAX-1:0][LANE_W-1:0] resp_parent,

    // Lane state
    input logic [LIST_SIZE_W-1:0]                   list_size,
    input logic                                     commit,
    input logic [      L_MAX-1:0]                   commit_live,
    input logic [      L_MAX-1:0][      LANE_W-1:0] commit_parent,
    input logic [      L_MAX-1:0]                   live,
    input logic [      L_MAX-1:0][RNTI_ENTRIES-1:0] mask,

    // Outcome
    input logic                                outcome_valid,
    input logic                                outcome_ready,
    input logic [DESC_IDX_W-1:0]               outcome_tag,
    input logic                                outcome_pbch,
    input logic                                outcome_stopped,
    input logic [     L_MAX-1:0][METRIC_W-1:0] outcome_metric,
    input logic [     L_MAX-1:0][   A_MAX-1:0] outcome_bits
);

  localparam int RESP_LIMIT = 4;
  localparam int COUNT_W = 4;
  localparam int SELECTIONS_SATURATE = 3;

  // ==========================================================================
  // Model state
  // ==========================================================================

  logic [COUNT_W-1:0] selections;
  logic               outstanding;
  logic [COUNT_W-1:0] waited;
  logic               started;
  logic [  L_MAX-1:0] live_before;

  always_ff @(posedge clk) live_before <= live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selections  <= '0;
      outstanding <= 1'b0;
      waited      <= '0;
      started     <= 1'b0;
    end else begin
      if (op_start) begin
        selections <= '0;
        started    <= 1'b1;
      end else if (resp_valid && selections < COUNT_W'(SELECTIONS_SATURATE)) begin
        selections <= selections + COUNT_W'(1);
      end

      if (op_select) begin
        outstanding <= 1'b1;
        waited      <= '0;
      end else if (resp_valid) begin
        outstanding <= 1'b0;
      end else if (outstanding && waited != '1) begin
        waited <= waited + COUNT_W'(1);
      end
    end
  end

  // Live count expected after this response, min(2^q, L)
  logic [COUNT_W:0] expected_live;
  logic [COUNT_W:0] resp_count;
  logic [L_MAX-1:0] lane_allowed;
  logic [L_MAX-1:0] parent_was_live;

  always_comb begin
    logic [COUNT_W:0] power;
    power         = (COUNT_W + 1)'(1) << (selections + COUNT_W'(1));
    expected_live = (power < (COUNT_W + 1)'(list_size)) ? power : (COUNT_W + 1)'(list_size);

    resp_count    = '0;
    for (int lane = 0; lane < L_MAX; lane++) resp_count += (COUNT_W + 1)'(resp_live[lane]);

    for (int lane = 0; lane < L_MAX; lane++) lane_allowed[lane] = lane < int'(list_size);

    parent_was_live = '0;
    for (int lane = 0; lane < L_MAX; lane++) begin
      for (int source = 0; source < L_MAX; source++) begin
        if (resp_parent[lane] == LANE_W'(source)) parent_was_live[lane] = live_before[source];
      end
    end
  end

  // ==========================================================================
  // Selections
  // ==========================================================================

  a_live_count :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> resp_count == expected_live)
  else
    $error(
        "live lanes %0d after selection %0d, expected %0d",
        resp_count,
        selections + 1,
        expected_live
    );

  a_resp_once :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> outstanding)
  else $error("response without a selection request");

  a_one_selection :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !outstanding || resp_valid)
  else $error("request accepted while a selection is outstanding");

  a_resp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding |-> waited < COUNT_W'(RESP_LIMIT))
  else $error("selection response later than %0d cycles", RESP_LIMIT);

  for (genvar lane = 0; lane < L_MAX; lane++) begin : g_lane
    a_clone_parent_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        resp_valid && resp_live[lane] |-> parent_was_live[lane])
    else $error("lane %0d took the state of a lane that was not live", lane);

    // Flagged lanes pass M = 0 on
    a_flag_cloned :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit && commit_live[lane] && mask[commit_parent[lane]] == '0 |=> mask[lane] == '0)
    else $error("lane %0d left the flagged state at a selection", lane);

    a_flag_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        live[lane] && mask[lane] == '0 && !commit && !op_start |=> mask[lane] == '0)
    else $error("lane %0d left the flagged state", lane);
  end

  // ==========================================================================
  // Lane bound
  // ==========================================================================

  a_lane_bound :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> (live & ~lane_allowed) == '0)
  else $error("lane at or above the list size is live (%b, list size %0d)", live, list_size);

  a_resp_lane_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid |-> (resp_live & ~lane_allowed) == '0)
  else $error("response shows a lane at or above the list size");

  // ==========================================================================
  // Outcome
  // ==========================================================================

  a_outcome_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      outcome_valid && !outcome_ready |=> outcome_valid && $stable(
      outcome_tag
  ) && $stable(
      outcome_pbch
  ) && $stable(
      outcome_stopped
  ) && $stable(
      live
  ) && $stable(
      mask
  ) && $stable(
      outcome_metric
  ) && $stable(
      outcome_bits
  ))
  else $error("outcome changed while waiting for ready");

  a_start_after_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) op_start |-> !outcome_valid)
  else $error("decode started while the outcome was not taken");

endmodule

bind hfs_path_unit hfs_path_checker #(
    .L_MAX(L_MAX)
) u_path_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .accept         (accept),
    .op_start       (op_start),
    .op_select      (op_select),
    .resp_valid     (decide.resp_valid),
    .resp_live      (decide.live),
    .resp_parent    (decide.parent),
    .list_size      (list_size),
    .commit         (commit),
    .commit_live    (commit_live),
    .commit_parent  (commit_parent),
    .live           (live),
    .mask           (mask),
    .outcome_valid  (outcome_valid),
    .outcome_ready  (outcome.ready),
    .outcome_tag    (tag),
    .outcome_pbch   (pbch),
    .outcome_stopped(stopped),
    .outcome_metric (metric),
    .outcome_bits   (bits)
);
