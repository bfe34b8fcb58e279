// ----------------------------------------------------------------------------
// hfs_ownership_formal.sv : exclusive row ownership of the lazy copy
// ----------------------------------------------------------------------------

module hfs_ownership_formal
  import hfs_pkg::*;
#(
    parameter  int L_MAX         = 4,
    // Cycles from the issue of a row to the cycle its LLR write lands
    parameter  int WRITE_LATENCY = 2,
    localparam int ROW_INDEX_W   = $clog2(N_MAX / (2 * ROW_LLRS))
) (
    input logic clk,
    input logic rst_n,

    // Decode start
    input logic                start_in,
    input logic [N_LOG2_W-1:0] n_log2_in,

    // Operation issue
    input logic                   issue_valid,
    input logic                   issue_g,
    input logic [    STAGE_W-1:0] issue_stage,
    input logic [ROW_INDEX_W-1:0] issue_row,
    input logic                   issue_first,
    input logic                   issue_last,
    input logic                   target_rate0,
    input logic                   target_leaf,
    input logic                   target_rate1,
    input logic                   macro_read,

    // Selection outcome
    input logic                         remap_valid,
    input logic                         remap_flip,
    input logic [L_MAX-1:0][LANE_W-1:0] remap_parent,
    input logic [L_MAX-1:0]             remap_decided,
    input logic [L_MAX-1:0]             remap_live,
    input logic                         fork_take,

    // Combine
    input logic                             combine_valid,
    input logic [STAGE_W-1:0]               combine_stage,
    input logic [STAGE_W-1:0]               combine_top,
    input logic [  L_MAX-1:0][PE_COUNT-1:0] combine_beta,

    // Channel rows
    input logic [ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_a,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_b,

    // Bank array read data, free for every macro content and store traffic
    input logic [L_MAX-1:0][1:0][ROW_LLRS-1:0][LLR_W-1:0] bank_rdata
);

  localparam int STAGES = N_LOG2_MAX;
  localparam int MACRO_STAGE_MIN = $clog2(ROW_LLRS) + 1;
  localparam int PSUM_BITS = N_MAX - 1;
  localparam int WINDOW = WRITE_LATENCY + 1;

  // ==========================================================================
  // Decode state driven by the sequencer in the core
  // ==========================================================================

  logic                start;
  logic [   L_MAX-1:0] live;
  logic [N_LOG2_W-1:0] n_log2;

  assign start = start_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live   <= '0;
      n_log2 <= N_LOG2_W'(N_LOG2_MIN);
    end else if (start) begin
      live   <= L_MAX'(1);
      n_log2 <= n_log2_in;
    end else if (remap_valid) begin
      live <= remap_live;
    end
  end

  // ==========================================================================
  // Units under proof
  // ==========================================================================
  // Only this section names the ports and internals of the two units.

  logic [L_MAX-1:0][PE_COUNT-1:0] g_beta;

  logic [L_MAX-1:0][STAGES-1:0][LANE_W-1:0] llr_pointer;
  logic [L_MAX-1:0][STAGES-1:0][LANE_W-1:0] psum_pointer;
  logic [L_MAX-1:0][PSUM_BITS-1:0]          psum;

  // LLR row writes as they reach the banks and the flop stages
  logic [L_MAX-1:0]   llr_we_macro;
  logic [L_MAX-1:0]   llr_we_flops;
  logic [STAGE_W-1:0] llr_wr_stage;
  logic [STAGE_W-1:0] llr_flop_stage;
  logic [      3:0]   llr_wr_row;

  hfs_bank_if #(.L_MAX(L_MAX)) bank_port ();

  assign bank_port.rdata = bank_rdata;

  hfs_sc_datapath #(
      .L_MAX(L_MAX)
  ) u_datapath (
      .clk          (clk),
      .rst_n        (rst_n),
      .n_log2       (n_log2),
      .start        (start),
      .live         (live),
      .remap_valid  (remap_valid),
      .remap_flip   (remap_flip),
      .remap_parent (remap_parent),
      .remap_decided(remap_decided),
      .issue_valid  (issue_valid),
      .issue_g      (issue_g),
      .issue_stage  (issue_stage),
      .issue_row    (issue_row),
      .issue_first  (issue_first),
      .issue_last   (issue_last),
      .target_rate0 (target_rate0),
      .target_leaf  (target_leaf),
      .target_rate1 (target_rate1),
      .macro_read   (macro_read),
      .chan_re      (),
      .chan_raddr_a (),
      .chan_raddr_b (),
      .chan_rdata_a (chan_rdata_a),
      .chan_rdata_b (chan_rdata_b),
      .bank         (bank_port.core),
      .g_beta       (g_beta),
      .pending      (),
      .rate0_push   (),
      .rate0_penalty(),
      .info_push    (),
      .info_llr     (),
      .fork_take    (fork_take),
      .fork_ready   (),
      .fork_llr     (),
      .rate1_beta   (),
      .rate1_bits   ()
  );

  hfs_psum_network #(
      .L_MAX(L_MAX)
  ) u_psum_network (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .live         (live),
      .remap_valid  (remap_valid),
      .remap_parent (remap_parent),
      .issue_valid  (issue_valid),
      .issue_stage  (issue_stage),
      .issue_row    (issue_row),
      .g_beta       (g_beta),
      .combine_valid(combine_valid),
      .combine_stage(combine_stage),
      .combine_top  (combine_top),
      .combine_beta (combine_beta)
  );

  assign llr_pointer  = u_datapath.llr_pointer;
  assign psum_pointer = u_psum_network.pointer;
  assign psum         = u_psum_network.psum;

  for (genvar lane = 0; lane < L_MAX; lane++) begin : g_tap
    assign llr_we_macro[lane] = |bank_port.we[lane];
    assign llr_we_flops[lane] = u_datapath.g_bank[lane].u_llr_mem.we_flops;
  end

  // The bank array sees only the row of a late write, so the stage of the
  // executing row is carried along with it.
  logic [STAGE_W-1:0] late_stage_q;

  always_ff @(posedge clk) begin
    if (u_datapath.exec_valid) begin
      late_stage_q <= u_datapath.exec_stage;
    end
  end

  assign llr_wr_stage   = late_stage_q;
  assign llr_flop_stage = u_datapath.g_bank[0].u_llr_mem.wr_stage;
  assign llr_wr_row     = 4'(bank_port.waddr);

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  // The initial value marks the first step of every trace, which is held in
  // reset. Nothing else in the harness or the units relies on initial values.

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Legal issue stream
  // ==========================================================================
  // An operation is a run of rows of one stage that opens with issue_first and
  // closes with issue_last. Rows, gaps, stages and the order of f, g, leaves
  // and combines are otherwise free, which covers every walk of every tree.

  logic               in_op_q;
  logic [STAGE_W-1:0] op_stage_q;
  logic [ WINDOW-1:0] issued_q;
  logic               quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_op_q  <= 1'b0;
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[WINDOW-2:0], issue_valid};
      if (issue_valid) begin
        in_op_q <= !issue_last;
      end
    end
    if (issue_valid && issue_first) begin
      op_stage_q <= issue_stage;
    end
  end

  // No row is in flight and no LLR write is still to land.
  assign quiet = !in_op_q && !issue_valid && (issued_q[WRITE_LATENCY-1:0] == '0);

  always_comb begin
    if (rst_n) begin
      // Code sizes of the core
      if (start) begin
        assume ((n_log2_in >= N_LOG2_W'(N_LOG2_MIN)) && (n_log2_in <= N_LOG2_W'(N_LOG2_MAX)));
      end

      // Rows below the channel stage, one operation at a time
      if (issue_valid) begin
        assume (issue_stage < STAGE_W'(n_log2));
        if (in_op_q) begin
          assume (issue_stage == op_stage_q);
        end else begin
          assume (issue_first);
        end
      end

      // Combines below the root
      if (combine_valid) begin
        assume (combine_top < STAGE_W'(n_log2));
        assume (combine_stage <= combine_top);
      end

      // A decode starts with nothing in flight, and a selection outcome
      // arrives only after the leaf's rows have landed.
      if (start || remap_valid) begin
        assume (quiet);
        assume (!combine_valid);
      end
      if (start) begin
        assume (!remap_valid);
      end

      // Survivors descend from live lanes, and every parent is a lane.
      if (remap_valid) begin
        for (int lane = 0; lane < L_MAX; lane++) begin
          assume (remap_parent[lane] < LANE_W'(L_MAX));
          if (remap_live[lane]) begin
            assume (live[remap_parent[lane]]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Ownership
  // ==========================================================================
  // A row written to bank b at stage s is referenced by lane b and by no
  // other live lane. LLR rows are checked in the cycle the write lands,
  // partial sums right after the edge that moves data and pointers together.

  function automatic logic llr_owned(input int bank, input logic [STAGE_W-1:0] stage);
    logic owned;
    owned = (llr_pointer[bank][stage] == LANE_W'(bank));
    for (int lane = 0; lane < L_MAX; lane++) begin
      if ((lane != bank) && live[lane] && (llr_pointer[lane][stage] == LANE_W'(bank))) begin
        owned = 1'b0;
      end
    end
    return owned;
  endfunction

  function automatic logic psum_owned(input int bank, input logic [STAGE_W-1:0] stage);
    logic owned;
    owned = (psum_pointer[bank][stage] == LANE_W'(bank));
    for (int lane = 0; lane < L_MAX; lane++) begin
      if ((lane != bank) && live[lane] && (psum_pointer[lane][stage] == LANE_W'(bank))) begin
        owned = 1'b0;
      end
    end
    return owned;
  endfunction

  // Reference counts as the core checker derives them
  function automatic int llr_count(input int bank, input logic [STAGE_W-1:0] stage);
    int count = 0;
    for (int lane = 0; lane < L_MAX; lane++) begin
      if (live[lane] && (llr_pointer[lane][stage] == LANE_W'(bank))) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int psum_count(input int bank, input logic [STAGE_W-1:0] stage);
    int count = 0;
    for (int lane = 0; lane < L_MAX; lane++) begin
      if (live[lane] && (psum_pointer[lane][stage] == LANE_W'(bank))) begin
        count++;
      end
    end
    return count;
  endfunction

  // Partial-sum writes of the last edge
  logic                 combine_seen_q;
  logic [  STAGE_W-1:0] combine_top_q;
  logic [    L_MAX-1:0] combine_lanes_q;
  logic [PSUM_BITS-1:0] top_mask_q;
  logic [    L_MAX-1:0][PSUM_BITS-1:0] psum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      combine_seen_q <= 1'b0;
    end else begin
      combine_seen_q <= combine_valid;
    end
    combine_top_q   <= combine_top;
    combine_lanes_q <= combine_valid ? live : '0;
    top_mask_q      <= u_psum_network.top_mask;
    psum_q          <= psum;
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      for (int bank = 0; bank < L_MAX; bank++) begin
        // LLR rows, only by live lanes and inside the written stage
        if (llr_we_macro[bank]) begin
          assert (live[bank]);
          assert (llr_owned(bank, llr_wr_stage));
          assert (llr_count(bank, llr_wr_stage) == 1);
        end
        if (llr_we_flops[bank]) begin
          assert (live[bank]);
          assert (llr_owned(bank, llr_flop_stage));
          assert (llr_count(bank, llr_flop_stage) == 1);
        end
        if (llr_we_macro[bank]) begin
          assert (llr_wr_stage >= STAGE_W'(MACRO_STAGE_MIN));
          assert (llr_wr_stage < STAGE_W'(STAGES));
          assert (llr_wr_row >= 4'((1 << (llr_wr_stage - MACRO_STAGE_MIN)) - 1));
          assert (llr_wr_row < 4'((2 << (llr_wr_stage - MACRO_STAGE_MIN)) - 1));
        end
        if (llr_we_flops[bank]) begin
          assert ((llr_flop_stage != '0) && (llr_flop_stage < STAGE_W'(MACRO_STAGE_MIN)));
        end

        // Partial sums, only the combined stage of live lanes
        if ($past(rst_n) && combine_seen_q && combine_lanes_q[bank]) begin
          assert (psum_owned(bank, combine_top_q));
          assert (psum_count(bank, combine_top_q) == 1);
        end
        if ($past(rst_n)) begin
          if (combine_lanes_q[bank]) begin
            assert ((psum[bank] & ~top_mask_q) == (psum_q[bank] & ~top_mask_q));
          end else begin
            assert (psum[bank] == psum_q[bank]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // The covers show writes to rows that another live lane referenced just
  // before the operation or combine, so the pointer moves are exercised.

  function automatic logic llr_shared(input int bank, input logic [STAGE_W-1:0] stage);
    logic shared;
    shared = 1'b0;
    for (int lane = 0; lane < L_MAX; lane++) begin
      if ((lane != bank) && live[lane] && (llr_pointer[lane][stage] == LANE_W'(bank))) begin
        shared = 1'b1;
      end
    end
    return shared;
  endfunction

  function automatic logic psum_shared(input int bank, input logic [STAGE_W-1:0] stage);
    logic shared;
    shared = 1'b0;
    for (int lane = 0; lane < L_MAX; lane++) begin
      if ((lane != bank) && live[lane] && (psum_pointer[lane][stage] == LANE_W'(bank))) begin
        shared = 1'b1;
      end
    end
    return shared;
  endfunction

  logic shared_llr_q;
  logic shared_psum_q;

  always_ff @(posedge clk) begin
    if (issue_valid && issue_first) begin
      shared_llr_q <= llr_shared(1, issue_stage);
    end
    shared_psum_q <= combine_valid && psum_shared(1, combine_top);
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      cover (llr_we_macro[1] && shared_llr_q && (llr_wr_stage == STAGE_W'(MACRO_STAGE_MIN)));
      cover (llr_we_flops[1] && shared_llr_q);
      cover (combine_seen_q && combine_lanes_q[1] && shared_psum_q);
      cover (llr_we_flops[L_MAX-1] && llr_we_flops[0] && (live == '1));
    end
  end

endmodule
