// ----------------------------------------------------------------------------
// hfs_core_checker.sv : tree-side assertions of the decode core
// ----------------------------------------------------------------------------

module hfs_core_checker
  import hfs_pkg::*;
#(
    parameter int L_MAX         = 8,
    parameter int STAGES        = N_LOG2_MAX,
    parameter int REQUEST_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Lanes and pointer tables
    input logic [L_MAX-1:0]                         live,
    input logic [L_MAX-1:0][STAGES-1:0][LANE_W-1:0] llr_pointer,
    input logic [L_MAX-1:0][STAGES-1:0][LANE_W-1:0] psum_pointer,

    // Row writes
    input logic               exec_valid,
    input logic               exec_macro_out,
    input logic               exec_flops_out,
    input logic [STAGE_W-1:0] exec_stage,
    input logic               combine_valid,
    input logic [STAGE_W-1:0] combine_top,

    // Decide port
    input logic                                 decide_valid,
    input logic                                 decide_ready,
    input decide_op_e                           decide_op,
    input logic       [ PI_W-1:0]               decide_pi,
    input logic       [L_MAX-1:0][   LLR_W-1:0] decide_llr,
    input logic       [L_MAX-1:0][METRIC_W-1:0] decide_penalty,
    input logic       [L_MAX-1:0]               decide_bits,
    input logic                                 resp_valid,
    input logic                                 resp_stop,

    // Request queue
    input logic                               walk_push,
    input logic                               rate0_push,
    input logic                               info_push,
    input logic                               queue_store,
    input logic [$clog2(REQUEST_DEPTH+1)-1:0] queue_count,
    input logic [                    K_W-1:0] info_next,
    input logic                               target_rate0,
    input logic                               target_leaf,
    input logic                               target_rate1,

    // Code tables and channel buffer
    input logic                           code_valid,
    input logic                           code_done,
    input logic [     K_W-1:0]            k_len,
    input logic                           chan_full,
    input logic                           chan_re,
    input logic                           chan_release,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_a,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_b
);

  // ==========================================================================
  // Reference counts
  // ==========================================================================
  // The count of a (bank, stage, kind) is the number of live lanes whose
  // pointer selects that bank.

  function automatic int llr_count(input int bank, input int stage);
    int count = 0;
    for (int lane = 0; lane < L_MAX; lane++) begin
      if (live[lane] && (int'(llr_pointer[lane][stage]) == bank)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int psum_count(input int bank, input int stage);
    int count = 0;
    for (int lane = 0; lane < L_MAX; lane++) begin
      if (live[lane] && (int'(psum_pointer[lane][stage]) == bank)) begin
        count++;
      end
    end
    return count;
  endfunction

  // LLR rows land at the end of the execute cycle, with the pointers of the
  // written stage already moved at issue.
  for (genvar bank = 0; bank < L_MAX; bank++) begin : g_llr_rows
    a_llr_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        exec_valid && (exec_macro_out || exec_flops_out) && live[bank]
        |-> llr_count(
        bank, int'(exec_stage)
    ) == 1)
    else
      $error(
          "LLR stage %0d of bank %0d written with %0d references",
          exec_stage,
          bank,
          llr_count(
              bank, int'(exec_stage)
          )
      );
  end

  // Partial sums and their pointers change at the same edge, so the count is
  // taken right after it.
  logic               combine_seen;
  logic [STAGE_W-1:0] combine_stage_seen;
  logic [  L_MAX-1:0] combine_lanes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      combine_seen <= 1'b0;
    end else begin
      combine_seen       <= combine_valid;
      combine_stage_seen <= combine_top;
      combine_lanes      <= live;
    end
  end

  for (genvar bank = 0; bank < L_MAX; bank++) begin : g_psum_rows
    a_psum_write_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        combine_seen && combine_lanes[bank]
        |-> psum_count(
        bank, int'(combine_stage_seen)
    ) == 1)
    else
      $error(
          "partial sums of stage %0d in bank %0d written with %0d references",
          combine_stage_seen,
          bank,
          psum_count(
              bank, int'(combine_stage_seen)
          )
      );
  end

  // ==========================================================================
  // Decide handshake
  // ==========================================================================

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && !decide_ready
      |=> decide_valid && $stable(
      decide_op
  ) && $stable(
      decide_pi
  ) && $stable(
      decide_llr
  ) && $stable(
      decide_penalty
  ) && $stable(
      decide_bits
  ));

  logic outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (decide_valid && decide_ready
                 && ((decide_op == DEC_INFO) || (decide_op == DEC_FORK))) begin
      outstanding <= 1'b1;
    end else if (resp_valid) begin
      outstanding <= 1'b0;
    end
  end

  a_no_request_while_selecting :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> !decide_valid);

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> outstanding);

  // ==========================================================================
  // Request queue
  // ==========================================================================

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {walk_push, rate0_push, info_push}
  ));

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_store |-> queue_count < ($clog2(
      REQUEST_DEPTH + 1
  ))'(REQUEST_DEPTH));

  a_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {target_rate0, target_leaf, target_rate1}
  ));

  // Every information index is visited once in a decode that was not stopped.
  logic stopped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= 1'b0;
    end else if (decide_valid && decide_ready && (decide_op == DEC_START)) begin
      stopped <= 1'b0;
    end else if (resp_valid && resp_stop) begin
      stopped <= 1'b1;
    end
  end

  a_all_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && decide_ready && (decide_op == DEC_END) && !stopped
      |-> info_next == k_len + K_W'(1));

  // ==========================================================================
  // Code tables and channel buffer
  // ==========================================================================

  a_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) code_done |-> code_valid);

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) chan_re |-> chan_full);

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n) chan_release |-> chan_full);

  // One release per decode, and always before its end
  logic released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released <= 1'b0;
    end else if (decide_valid && decide_ready && (decide_op == DEC_START)) begin
      released <= 1'b0;
    end else if (chan_release) begin
      released <= 1'b1;
    end
  end

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) chan_release |-> !released);

  a_release_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid && decide_ready && (decide_op == DEC_END) |-> released || chan_release);

  // The elements take magnitudes in seven bits, so -128 must never arrive.
  logic read_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen <= 1'b0;
    end else begin
      read_seen <= chan_re;
    end
  end

  for (genvar element = 0; element < ROW_LLRS; element++) begin : g_range
    a_channel_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_seen |-> (chan_rdata_a[element] != 8'h80) && (chan_rdata_b[element] != 8'h80));
  end

endmodule

bind hfs_scl_core hfs_core_checker #(
    .L_MAX(L_MAX)
) u_core_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .live          (live),
    .llr_pointer   (u_datapath.llr_pointer),
    .psum_pointer  (u_psum_network.pointer),
    .exec_valid    (u_datapath.exec_valid),
    .exec_macro_out(u_datapath.exec_macro_out),
    .exec_flops_out(u_datapath.exec_flops_out),
    .exec_stage    (u_datapath.exec_stage),
    .combine_valid (combine_valid),
    .combine_top   (combine_top),
    .decide_valid  (decide.valid),
    .decide_ready  (decide.ready),
    .decide_op     (decide.op),
    .decide_pi     (decide.pi),
    .decide_llr    (decide.llr),
    .decide_penalty(decide.penalty),
    .decide_bits   (decide.bits),
    .resp_valid    (decide.resp_valid),
    .resp_stop     (decide.stop),
    .walk_push     (u_sequencer.walk_push),
    .rate0_push    (rate0_push),
    .info_push     (info_push),
    .queue_store   (u_sequencer.store),
    .queue_count   (u_sequencer.queue_count),
    .info_next     (u_sequencer.info_next),
    .target_rate0  (target_rate0),
    .target_leaf   (target_leaf),
    .target_rate1  (target_rate1),
    .code_valid    (code.valid),
    .code_done     (code.done),
    .k_len         (code.hyp.k_len),
    .chan_full     (chan.full),
    .chan_re       (chan.re),
    .chan_release  (chan.release_buf),
    .chan_rdata_a  (chan.rdata_a),
    .chan_rdata_b  (chan.rdata_b)
);
