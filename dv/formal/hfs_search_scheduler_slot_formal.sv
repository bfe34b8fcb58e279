// ----------------------------------------------------------------------------
// hfs_search_scheduler_slot_formal.sv : PBCH record slot proof harness
// ----------------------------------------------------------------------------

module hfs_search_scheduler_slot_formal
  import hfs_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           start,
    input job_mode_e                      mode,
    input logic      [   LIST_SIZE_W-1:0] list_size,
    input logic      [      BUDGET_W-1:0] budget,
    input logic      [  RNTI_ENTRIES-1:0] rnti_enable,
    input logic      [    DESC_IDX_W-1:0] count,
    input desc_t     [   QUEUE_DEPTH-1:0] queue_entries,
    input logic                           arrive,
    input logic      [   CCE_COUNT_W-1:0] arrive_count,
    input logic                           discard,
    input logic                           code_ready,
    input logic                           rate_ready,
    input logic                           cmd_ready,
    input logic                           drained
);

  // Every input is free in every cycle, the whole queue included. Only the
  // busy flag and the buffer state are kept as the registers and the CCE
  // buffer keep them.

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  hfs_cfg_if cfg ();
  hfs_stream_if stream ();
  hfs_desc_if desc ();
  hfs_hyp_if hyp_code ();
  hfs_hyp_if hyp_rate ();
  hfs_record_cmd_if record_cmd ();

  logic                   busy_q;
  logic                   loaded_q;
  logic [CCE_COUNT_W-1:0] cce_count_q;

  assign cfg.start          = start;
  assign cfg.busy           = busy_q;
  assign cfg.mode           = mode;
  assign cfg.list_size      = list_size;
  assign cfg.budget         = budget;
  assign cfg.rnti_enable    = rnti_enable;
  assign stream.loaded      = loaded_q;
  assign stream.cce_count   = cce_count_q;
  assign desc.count         = count;
  assign desc.entries       = queue_entries;
  assign hyp_code.ready     = code_ready;
  assign hyp_rate.ready     = rate_ready;
  assign record_cmd.ready   = cmd_ready;
  assign record_cmd.drained = drained;

  hfs_search_scheduler u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.sched),
      .stream    (stream.sched),
      .desc      (desc.sched),
      .hyp_code  (hyp_code.src),
      .hyp_rate  (hyp_rate.src),
      .record_cmd(record_cmd.src)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  // The initial value marks the first step of every trace, which is held in
  // reset. Nothing else in the harness or the unit relies on initial values.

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
  // Registers and buffer
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q <= 1'b1;
    end else if (cfg.job_done) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q    <= 1'b0;
      cce_count_q <= '0;
    end else if (arrive) begin
      loaded_q    <= 1'b1;
      cce_count_q <= arrive_count;
    end else if (stream.take) begin
      loaded_q <= 1'b0;
    end else if (discard && loaded_q) begin
      loaded_q    <= 1'b0;
      cce_count_q <= '0;
    end
  end

  // ==========================================================================
  // PBCH record slot
  // ==========================================================================
  // A PBCH job places its one record in the first cycle of its record scan.
  // The command slot is then always free, because the previous job ended only
  // after its last command was taken.

  localparam logic [1:0] RECORD_SCAN = 2'd0;

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      if (u_dut.pbch_q && (u_dut.record_state_q == RECORD_SCAN)) begin
        assert (u_dut.slot_free);
      end
    end
  end

endmodule
