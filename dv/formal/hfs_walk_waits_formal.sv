// ----------------------------------------------------------------------------
// hfs_walk_waits_formal.sv : wait arms of the tree walk
// ----------------------------------------------------------------------------

module hfs_walk_waits_formal
  import hfs_pkg::*;
#(
    parameter int L_MAX     = 8,
    parameter bit CHECK_END = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Code tables offered by the constructor
    input logic                      offer,
    input hyp_t                      hyp_in,
    input logic       [N_LOG2_W-1:0] n_log2_in,
    input logic       [   CRC_W-1:0] crc_init_in,
    input node_type_e                node_type_a,
    input node_type_e                node_type_b,
    input logic       [    PI_W-1:0] pi_in,

    // Channel buffer
    input logic                           fill_done,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_a,
    input logic [ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_b,

    // RNTI table, bank array and result builder
    input logic [RNTI_ENTRIES-1:0][RNTI_W-1:0]                          rnti_value,
    input logic [       L_MAX-1:0][       1:0][ROW_LLRS-1:0][LLR_W-1:0] bank_rdata,
    input logic                                                         outcome_ready
);

  // ==========================================================================
  // Code tables
  // ==========================================================================
  // A set is latched when offered and held until the core releases it, as the
  // constructor's double buffer does. The node types are free in every cycle,
  // which takes in every table the constructor can build and many it cannot.

  logic                valid_q;
  hyp_t                hyp_q;
  logic [N_LOG2_W-1:0] n_log2_q;
  logic [   CRC_W-1:0] crc_init_q;

  hfs_code_if code ();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (code.done) begin
      valid_q <= 1'b0;
    end else if (offer) begin
      valid_q <= 1'b1;
    end
    if (!valid_q) begin
      hyp_q      <= hyp_in;
      n_log2_q   <= n_log2_in;
      crc_init_q <= crc_init_in;
    end
  end

  always_comb begin
    code.valid       = valid_q;
    code.hyp         = hyp_q;
    code.n_log2      = n_log2_q;
    code.crc_init    = crc_init_q;
    code.node_type_a = node_type_a;
    code.node_type_b = node_type_b;
    code.pi          = pi_in;
  end

  // ==========================================================================
  // Channel buffer, RNTI table, bank array and outcome
  // ==========================================================================
  // The buffer is filled at a free time and released by the core. The result
  // builder takes the outcome at will.

  hfs_chan_if chan ();
  hfs_cfg_if cfg ();
  hfs_outcome_if #(.L_MAX(L_MAX)) outcome ();
  hfs_bank_if #(.L_MAX(L_MAX)) bank ();

  logic full_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else if (chan.release_buf) begin
      full_q <= 1'b0;
    end else if (fill_done) begin
      full_q <= 1'b1;
    end
  end

  assign chan.full      = full_q;
  assign chan.rdata_a   = chan_rdata_a;
  assign chan.rdata_b   = chan_rdata_b;
  assign cfg.rnti_value = rnti_value;
  assign outcome.ready  = outcome_ready;
  assign bank.rdata     = bank_rdata;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  hfs_scl_core #(
      .L_MAX(L_MAX)
  ) u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.core),
      .code   (code.dst),
      .chan   (chan.reader),
      .bank   (bank.core),
      .outcome(outcome.src)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  // The initial value marks the first step of every trace, which is held in
  // reset. Nothing else in the harness or the core relies on initial values.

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
  // Legal inputs
  // ==========================================================================
  // The code checker asserts the size range of every table set.

  always_comb begin
    if (rst_n && offer && !valid_q) begin
      assume ((n_log2_in >= N_LOG2_W'(N_LOG2_MIN)) && (n_log2_in <= N_LOG2_W'(N_LOG2_MAX)));
    end
  end

  // ==========================================================================
  // Walk
  // ==========================================================================

  localparam logic [3:0] WALK_LEAF = 4'd5;
  localparam logic [3:0] WALK_FORK = 4'd7;
  localparam logic [3:0] WALK_COMPLETE = 4'd10;
  localparam logic [3:0] WALK_END = 4'd12;

  logic [3:0] walk_state;
  logic       held_row;
  logic       fork_push;

  assign walk_state = u_core.u_sequencer.state;
  assign held_row   = u_core.u_sequencer.issue_last && !u_core.u_sequencer.room;
  assign fork_push  = u_core.u_sequencer.fork_ready && u_core.u_sequencer.walk_room;

  // ==========================================================================
  // Selections of the decode
  // ==========================================================================
  // Both flags clear when the walk starts a decode. One is set when the path
  // unit accepts a leaf or fork selection, the other when the answer to a
  // leaf reaches the walk.

  logic selection;
  logic selected_q;
  logic answered_q;

  assign selection = u_core.decide.valid && u_core.decide.ready
                  && ((u_core.decide.op == DEC_INFO) || (u_core.decide.op == DEC_FORK));

  always_ff @(posedge clk) begin
    if (!rst_n || u_core.start) begin
      selected_q <= 1'b0;
      answered_q <= 1'b0;
    end else begin
      if (selection) begin
        selected_q <= 1'b1;
      end
      if ((walk_state == WALK_LEAF) && u_core.decide.resp_valid) begin
        answered_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A fork request always finds room, because the last row that led to the
  // rate-1 node reserved a slot for every result still to come. A request
  // can still be queued at the end only in a decode that made no selection,
  // because the first selection waits for the held outcome to be taken.

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      if (!CHECK_END) begin
        if (walk_state == WALK_FORK) begin
          assert (fork_push);
        end
      end else begin
        if ((walk_state == WALK_END) && (u_core.u_sequencer.queue_count != '0)) begin
          assert (!selected_q);
        end
        if (answered_q) begin
          assert (selected_q);
        end
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // The first two hold back a last row for request room, one of them in a
  // cycle that claims the macro read port. The third reaches a fork with the
  // queue one short of full.

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover ((walk_state == WALK_COMPLETE) && !u_core.u_sequencer.walk_over && held_row);
      cover (u_core.macro_read && held_row && !u_core.issue_valid);
      cover ((walk_state == WALK_FORK) && (u_core.u_sequencer.queue_count == 3'd3));
    end
  end

endmodule
