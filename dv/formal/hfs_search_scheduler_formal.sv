// ----------------------------------------------------------------------------
// hfs_search_scheduler_formal.sv : bounded check harness of the search scheduler
// ----------------------------------------------------------------------------

module hfs_search_scheduler_formal
  import hfs_pkg::*;
#(
    parameter int MAX_COUNT = 3,
    parameter bit SLOT_ONLY = 1'b0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input job_mode_e                    mode,
    input logic      [ LIST_SIZE_W-1:0] list_size,
    input logic      [    BUDGET_W-1:0] budget,
    input logic      [RNTI_ENTRIES-1:0] rnti_enable,
    input logic      [  DESC_IDX_W-1:0] count,
    input desc_t     [   MAX_COUNT-1:0] queue_entries,
    input logic                         arrive,
    input logic      [ CCE_COUNT_W-1:0] arrive_count,
    input logic                         discard,
    input logic                         code_ready,
    input logic                         rate_ready,
    input logic                         cmd_ready,
    input logic                         drained
);

  // Records and hypotheses of a job are tracked per queue slot
  localparam int SLOT_W = $clog2(MAX_COUNT);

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
  assign hyp_code.ready     = code_ready;
  assign hyp_rate.ready     = rate_ready;
  assign record_cmd.ready   = cmd_ready;
  assign record_cmd.drained = drained;

  always_comb begin
    desc.entries = '0;
    for (int i = 0; i < MAX_COUNT; i++) begin
      desc.entries[i] = queue_entries[i];
    end
  end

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
  // Registers, buffer and builder
  // ==========================================================================
  // START comes only while idle and with a valid configuration, which the
  // registers keep steady, with the queue, for the whole job. The buffer
  // loads only while free and not held. The builder cannot be drained in the
  // cycle after it accepts a command.

  logic cmd_fire;

  assign cmd_fire = record_cmd.valid && record_cmd.ready;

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

  always_comb begin
    assume (count <= DESC_IDX_W'(MAX_COUNT));
    assume (arrive_count <= CCE_COUNT_W'(CCE_DEPTH));
    assume ((mode == MODE_PDCCH) || (mode == MODE_PBCH));
    if (start) begin
      assume (!busy_q);
      assume ((list_size != '0) && (list_size <= LIST_SIZE_W'(L_LIMIT)));
      assume ((mode == MODE_PDCCH) || (count == '0));
    end
    if (arrive) begin
      assume (!loaded_q && !stream.hold);
    end
    if (discard) begin
      assume (!busy_q);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q) begin
      if ($past(busy_q || start)) begin
        assume (mode == $past(mode));
        assume (list_size == $past(list_size));
        assume (budget == $past(budget));
        assume (rnti_enable == $past(rnti_enable));
        assume (count == $past(count));
        assume (queue_entries == $past(queue_entries));
      end
      if ($past(cmd_fire)) begin
        assume (!drained);
      end
    end
  end

  // ==========================================================================
  // Job bookkeeping
  // ==========================================================================

  logic                  pbch_job_q;
  logic [ MAX_COUNT-1:0] seen_q;
  logic [ MAX_COUNT-1:0] expected;
  logic [DESC_IDX_W-1:0] last_position_q;
  logic [DESC_IDX_W-1:0] last_index_q;
  logic                  any_record_q;
  logic [DESC_IDX_W-1:0] issued_q;
  logic [ MAX_COUNT-1:0] issued_tags_q;
  logic [DESC_IDX_W-1:0] last_tag_q;
  logic [ MAX_COUNT-1:0] groups_q;
  logic                  skipped_q;
  logic [DESC_IDX_W-1:0] position;
  logic                  code_fire;
  logic                  rate_fire;
  logic [DESC_IDX_W-1:0] code_tag_q;
  logic                  code_ahead_q;
  logic [DESC_IDX_W-1:0] rate_tag_q;
  logic                  rate_ahead_q;

  assign code_fire = hyp_code.valid && hyp_code.ready;
  assign rate_fire = hyp_rate.valid && hyp_rate.ready;
  assign expected  = pbch_job_q ? MAX_COUNT'(1) : ~({MAX_COUNT{1'b1}} << count);
  assign position  = record_cmd.cmd.first_member;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      pbch_job_q      <= start && (mode == MODE_PBCH);
      seen_q          <= '0;
      last_position_q <= '0;
      last_index_q    <= '0;
      any_record_q    <= 1'b0;
      issued_q        <= '0;
      issued_tags_q   <= '0;
      last_tag_q      <= '0;
      groups_q        <= '0;
      skipped_q       <= 1'b0;
    end else begin
      if (cmd_fire) begin
        seen_q[SLOT_W'(record_cmd.cmd.index)] <= 1'b1;
        last_position_q                       <= position;
        last_index_q                          <= record_cmd.cmd.index;
        any_record_q                          <= 1'b1;
        if (record_cmd.cmd.kind == CMD_MEMBER) begin
          groups_q[SLOT_W'(position)] <= 1'b1;
        end
        if (record_cmd.cmd.kind == CMD_SKIPPED) begin
          skipped_q <= 1'b1;
        end
      end
      if (code_fire) begin
        issued_q                                 <= issued_q + 1'b1;
        issued_tags_q[SLOT_W'(hyp_code.hyp.tag)] <= 1'b1;
        last_tag_q                               <= hyp_code.hyp.tag;
      end
    end
  end

  // One consumer may take a hypothesis before the other. Its tag is kept
  // until the other one takes the hypothesis too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_ahead_q <= 1'b0;
      rate_ahead_q <= 1'b0;
      code_tag_q   <= '0;
      rate_tag_q   <= '0;
    end else begin
      if (code_fire && !rate_fire && !rate_ahead_q) begin
        code_ahead_q <= 1'b1;
        code_tag_q   <= hyp_code.hyp.tag;
      end else if (rate_fire && code_ahead_q) begin
        code_ahead_q <= 1'b0;
      end
      if (rate_fire && !code_fire && !code_ahead_q) begin
        rate_ahead_q <= 1'b1;
        rate_tag_q   <= hyp_rate.hyp.tag;
      end else if (code_fire && rate_ahead_q) begin
        rate_ahead_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Progress under a willing environment
  // ==========================================================================
  // From the take on, with every consumer ready and the builder drained
  // whenever allowed, the job must end within 4 cycles a descriptor plus 8.

  logic                  willing_q;
  logic [DESC_IDX_W+1:0] since_take_q;
  logic                  cmd_fired_q;
  logic [DESC_IDX_W+1:0] job_bound;

  assign job_bound = (DESC_IDX_W + 2)'(4 * 32'(count) + 8);

  always_ff @(posedge clk) begin
    cmd_fired_q <= rst_n && cmd_fire;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stream.take) begin
      willing_q    <= 1'b1;
      since_take_q <= '0;
    end else begin
      if (!code_ready || !rate_ready || !cmd_ready || (!drained && !cmd_fired_q)) begin
        willing_q <= 1'b0;
      end
      if (stream.hold && !(&since_take_q)) begin
        since_take_q <= since_take_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  if (!SLOT_ONLY) begin : g_job_properties
    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        // Exactly one record per descriptor
        if (cmd_fire) begin
          assert (record_cmd.cmd.index < (pbch_job_q ? DESC_IDX_W'(1) : count));
          assert (!seen_q[SLOT_W'(record_cmd.cmd.index)]);
          assert (record_cmd.cmd.pbch == pbch_job_q);
        end
        if (cfg.job_done) begin
          assert (seen_q == expected);
        end

        // Records by position, members of a position in index order
        if (cmd_fire) begin
          if (record_cmd.cmd.kind == CMD_MEMBER) begin
            assert (position <= record_cmd.cmd.index);
          end else begin
            assert (position == record_cmd.cmd.index);
          end
          if (any_record_q) begin
            assert (position >= last_position_q);
            if (position == last_position_q) begin
              assert (record_cmd.cmd.index > last_index_q);
            end
          end
        end

        // Budget
        if (busy_q && !pbch_job_q) begin
          assert (issued_q <= budget);
        end
        if (pbch_job_q) begin
          assert (issued_q <= 6'd1);
        end
        if (cfg.job_done && skipped_q) begin
          assert (issued_q == budget);
        end

        // Hypotheses issued in queue order, one record group for each
        if (code_fire) begin
          assert (hyp_code.hyp.tag < DESC_IDX_W'(MAX_COUNT));
        end
        if (code_fire && (issued_q != '0)) begin
          assert (hyp_code.hyp.tag > last_tag_q);
        end
        if (cfg.job_done) begin
          assert (groups_q == issued_tags_q);
        end

        // Both consumers get the same hypotheses in the same order
        assert (!(code_ahead_q && rate_ahead_q));
        assert (!(code_fire && code_ahead_q) && !(rate_fire && rate_ahead_q));
        if (rate_fire && code_ahead_q) begin
          assert (hyp_rate.hyp.tag == code_tag_q);
        end
        if (code_fire && rate_ahead_q) begin
          assert (hyp_code.hyp.tag == rate_tag_q);
        end
        if (code_fire && rate_fire) begin
          assert (hyp_code.hyp == hyp_rate.hyp);
        end

        // Job end, buffer take and hold
        if (cfg.job_done) begin
          assert (busy_q);
          assert ($past(drained));
        end
        if (stream.take) begin
          assert (busy_q && loaded_q && !stream.hold);
        end
        if (stream.hold) begin
          assert (busy_q);
        end
        if (!busy_q) begin
          assert (!record_cmd.valid && !hyp_code.valid && !hyp_rate.valid && !stream.take);
        end

        // Progress
        if (willing_q && stream.hold) begin
          assert (since_take_q <= job_bound);
        end
      end

      if (started_q && rst_n && $past(rst_n)) begin
        if ($past(stream.take)) begin
          assert (stream.hold);
        end
        if ($past(stream.hold && !cfg.job_done)) begin
          assert (stream.hold);
        end
        if ($past(cfg.job_done)) begin
          assert (!stream.hold);
          assert (!cfg.job_done);
        end
        if (!$past(stream.hold) && !$past(stream.take)) begin
          assert (!stream.hold);
        end
      end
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

  // ==========================================================================
  // Reachability
  // ==========================================================================

  logic [1:0] jobs_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_q <= '0;
    end else if (cfg.job_done && (jobs_q != 2'd3)) begin
      jobs_q <= jobs_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (cfg.job_done && !pbch_job_q && (count == 6'd3) && (issued_q == 6'd2));
      cover (cfg.job_done && pbch_job_q && (issued_q == 6'd1));
      cover (cmd_fire && (record_cmd.cmd.kind == CMD_MEMBER) && (position != record_cmd.cmd.index));
      cover (cmd_fire && (record_cmd.cmd.kind == CMD_SKIPPED) && (record_cmd.cmd.index == 6'd2));
      cover (cfg.job_done && (jobs_q == 2'd1));
      cover (cfg.job_done && willing_q && (since_take_q + 8'd4 >= job_bound));
    end
  end

endmodule
