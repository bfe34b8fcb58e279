// ----------------------------------------------------------------------------
// hfs_formal_mirror_checker.sv : simulation copies of the proved unit properties
// ----------------------------------------------------------------------------

module hfs_formal_mirror_checker
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // Registers
    input logic      [  APB_ADDR_W-1:2]             word,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic      [       IRQ_W-1:0]             commands,
    input logic      [             3:0]             pstrb,
    input logic      [  APB_DATA_W-1:0]             prdata,
    input logic                                     pslverr,
    input logic                                     start,
    input logic                                     busy,
    input job_mode_e                                mode,
    input logic      [ LIST_SIZE_W-1:0]             list_size,
    input logic      [    BUDGET_W-1:0]             budget,
    input logic      [RNTI_ENTRIES-1:0][RNTI_W-1:0] rnti_value,
    input logic      [RNTI_ENTRIES-1:0]             rnti_enable,
    input logic                                     job_done,
    input logic      [       IRQ_W-1:0]             irq_status,

    // Descriptor queue
    input logic                    push,
    input desc_t                   push_data,
    input logic                    clear,
    input logic  [ DESC_IDX_W-1:0] count,
    input desc_t [QUEUE_DEPTH-1:0] entries,

    // CCE buffer
    input logic [  IN_BEAT_W-1:0]               s_axis_tdata,
    input logic                                 s_axis_tvalid,
    input logic                                 s_axis_tready,
    input logic                                 s_axis_tlast,
    input logic                                 loaded,
    input logic                                 receiving,
    input logic [CCE_COUNT_W-1:0]               cce_count,
    input logic                                 stream_error,
    input logic                                 discard,
    input logic                                 take,
    input logic                                 hold,
    input logic                                 rd_re,
    input logic [ CCE_QUAD_W-1:0]               rd_quad,
    input logic                                 rd_grant,
    input logic [   ROW_LLRS-1:0][LLR_IN_W-1:0] rd_data,
    input logic                                 store_locked,
    input logic                                 store_we,
    input logic [STORE_ROW_W-1:0]               store_waddr,
    input logic [   ROW_LLRS-1:0][LLR_IN_W-1:0] store_wdata,
    input logic                                 store_re,
    input logic [STORE_ROW_W-1:0]               store_raddr,
    input logic                                 core_re,

    // Channel buffer
    input logic [CHAN_COLUMNS-1:0]                            chan_we,
    input logic [CHAN_COLUMNS-1:0][CHAN_ROW_W-1:0]            chan_wrow,
    input logic [CHAN_COLUMNS-1:0][ QUAD_LLRS-1:0][LLR_W-1:0] chan_wdata,
    input logic                                               chan_fill_done,
    input logic                                               chan_full,
    input logic                                               chan_re,
    input logic [  CHAN_ROW_W-1:0]                            chan_raddr_a,
    input logic [  CHAN_ROW_W-1:0]                            chan_raddr_b,
    input logic [    ROW_LLRS-1:0][     LLR_W-1:0]            chan_rdata_a,
    input logic [    ROW_LLRS-1:0][     LLR_W-1:0]            chan_rdata_b,
    input logic                                               chan_release,

    // Search scheduler
    input logic                      code_valid,
    input logic                      code_ready,
    input hyp_t                      code_hyp,
    input logic                      rate_valid,
    input logic                      rate_ready,
    input hyp_t                      rate_hyp,
    input logic                      cmd_valid,
    input logic                      cmd_ready,
    input rec_cmd_e                  cmd_kind,
    input logic     [DESC_IDX_W-1:0] cmd_index,
    input logic     [DESC_IDX_W-1:0] cmd_first_member,
    input logic                      drained,

    // Result FIFO
    input logic                  result_valid,
    input logic                  result_ready,
    input logic [OUT_BEAT_W-1:0] result_data,
    input logic                  result_last,
    input logic                  result_empty,
    input logic [OUT_BEAT_W-1:0] m_axis_tdata,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  m_axis_tlast
);

  // ==========================================================================
  // Register decode
  // ==========================================================================

  localparam int WORD_W = APB_ADDR_W - 2;

  logic [APB_ADDR_W-1:0] address;
  logic                  access;
  logic                  is_ctrl;
  logic                  is_job_cfg;
  logic                  is_irq_status;
  logic                  is_desc_push;
  logic                  is_rnti;
  logic                  mapped;
  logic                  read_only;
  logic                  locked;
  logic                  config_ok;
  logic                  several_commands;
  logic                  void_write;
  logic                  start_write;
  logic                  expected_error;
  logic                  write_taken;
  logic [     IRQ_W-1:0] irq_events;
  logic [     IRQ_W-1:0] irq_clear;

  assign address = {word, 2'b00};
  assign access = psel && penable && rst_n;
  assign is_ctrl = address == REG_CTRL;
  assign is_job_cfg = address == REG_JOB_CFG;
  assign is_irq_status = address == REG_IRQ_STATUS;
  assign is_desc_push = address == REG_DESC_PUSH;
  assign is_rnti = (address >= REG_RNTI_BASE) && (word < WORD_W'(10'h040 + RNTI_ENTRIES));

  assign mapped = (address <= REG_CNT_CYCLES) || is_rnti
      || ((address >= REG_DESC_BASE) && (word < WORD_W'(10'h080 + QUEUE_DEPTH)));
  assign read_only = mapped && !is_rnti && !is_ctrl && !is_job_cfg && !is_irq_status
      && !is_desc_push && (address != REG_IRQ_ENABLE);
  assign locked = busy && (is_ctrl || is_job_cfg || is_desc_push || is_rnti);

  assign config_ok = (list_size != '0) && (32'(list_size) <= L_MAX)
      && ((mode == MODE_PDCCH) || ((mode == MODE_PBCH) && (count == '0)));
  assign several_commands = $countones(commands) > 1;
  assign void_write = (pstrb != 4'b1111) || read_only || locked || (is_ctrl && several_commands)
      || (is_desc_push && (count >= DESC_IDX_W'(QUEUE_DEPTH)));
  assign start_write = access && pwrite && mapped && !void_write && is_ctrl && commands[0];
  assign expected_error = access
      && (!mapped || (pwrite && (void_write || (start_write && !config_ok))));
  assign write_taken = access && pwrite && !expected_error;

  assign irq_events = {start_write && !config_ok, stream_error, job_done};
  assign irq_clear = (write_taken && is_irq_status) ? commands : '0;

  // ==========================================================================
  // Register properties
  // ==========================================================================

  a_apb_error_exact :
  assert property (@(posedge clk) pslverr == expected_error);

  a_apb_refused_no_data :
  assert property (@(posedge clk) pslverr |-> prdata == '0);

  a_start_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      start == (write_taken && is_ctrl && commands[CTRL_START_BIT]));

  a_discard_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard == (write_taken && is_ctrl && commands[CTRL_DISCARD_BIT]));

  a_push_exact :
  assert property (@(posedge clk) disable iff (!rst_n) push == (write_taken && is_desc_push));

  a_clear_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear == (job_done || (write_taken && is_ctrl && commands[CTRL_CLEAR_QUEUE_BIT])));

  a_job_cfg_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_taken && is_job_cfg) |=> $stable(
      mode
  ) && $stable(
      list_size
  ) && $stable(
      budget
  ));

  a_rnti_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_taken && is_rnti) |=> $stable(
      rnti_value
  ) && $stable(
      rnti_enable
  ));

  // W1C with the event winning on each bit
  a_irq_status_update :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> irq_status == (($past(
      irq_status
  ) & ~$past(
      irq_clear
  )) | $past(
      irq_events
  )));

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================

  logic  [ DESC_IDX_W-1:0] queue_count_q;
  desc_t [QUEUE_DEPTH-1:0] queue_shadow_q;
  logic                    queue_room;
  logic                    queue_match;

  assign queue_room = queue_count_q < DESC_IDX_W'(QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_count_q <= '0;
    end else if (push && queue_room) begin
      queue_count_q <= queue_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !clear && push && queue_room) begin
      queue_shadow_q[queue_count_q] <= push_data;
    end
  end

  always_comb begin
    queue_match = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if ((DESC_IDX_W'(i) < queue_count_q) && (entries[i] != queue_shadow_q[i])) begin
        queue_match = 1'b0;
      end
    end
  end

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == queue_count_q);

  a_queue_entries :
  assert property (@(posedge clk) disable iff (!rst_n) queue_match);

  a_queue_full_push_void :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !clear && !queue_room |=> (count == DESC_IDX_W'(QUEUE_DEPTH)) && $stable(
      entries
  ));

  // ==========================================================================
  // CCE buffer stream intake
  // ==========================================================================

  localparam int BEAT_W = 9;
  localparam int LLR_COUNT_W = BEAT_W + 4;
  localparam int QUAD_IN_W = QUAD_LLRS * LLR_IN_W;
  localparam int BANKS = ROW_LLRS / QUAD_LLRS;
  localparam logic [BEAT_W-1:0] BEAT_CAP = BEAT_W'(MAX_BEATS + 1);

  logic                   accept;
  logic [     BEAT_W-1:0] beats_q;
  logic [     BEAT_W-1:0] beats_next;
  logic [     BEAT_W-1:0] stored_beats;
  logic [LLR_COUNT_W-1:0] stored_llrs;
  logic [CCE_COUNT_W-1:0] whole_cces;
  logic                   loaded_q;
  logic [CCE_COUNT_W-1:0] cce_count_q;
  logic                   error_expected_q;

  assign accept = s_axis_tvalid && s_axis_tready;

  always_comb begin
    beats_next   = (beats_q < BEAT_CAP) ? beats_q + 1'b1 : beats_q;
    stored_beats = (beats_next > BEAT_W'(MAX_BEATS)) ? BEAT_W'(MAX_BEATS) : beats_next;
    stored_llrs  = LLR_COUNT_W'(stored_beats) * LLR_COUNT_W'(LLRS_PER_BEAT);
    whole_cces   = CCE_COUNT_W'(stored_llrs / LLR_COUNT_W'(LLRS_PER_CCE));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q          <= '0;
      loaded_q         <= 1'b0;
      cce_count_q      <= '0;
      error_expected_q <= 1'b0;
    end else begin
      error_expected_q <= accept && (beats_q == BEAT_W'(MAX_BEATS));
      if (accept) begin
        beats_q <= s_axis_tlast ? '0 : beats_next;
        if (s_axis_tlast) begin
          loaded_q    <= 1'b1;
          cce_count_q <= whole_cces;
        end
      end else if (take) begin
        loaded_q <= 1'b0;
      end else if (discard && loaded_q) begin
        loaded_q    <= 1'b0;
        cce_count_q <= '0;
      end
    end
  end

  a_cce_receiving :
  assert property (@(posedge clk) disable iff (!rst_n) receiving == (beats_q != '0));

  a_cce_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) loaded == loaded_q);

  a_cce_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n) cce_count == cce_count_q);

  a_cce_error_once :
  assert property (@(posedge clk) disable iff (!rst_n) stream_error == error_expected_q);

  // ==========================================================================
  // CCE buffer store port
  // ==========================================================================
  // A row is written with the beat that completes it or ends the stream, and
  // a read takes the port only inside the store.

  logic stored_beat;
  logic beyond_store;

  assign stored_beat  = accept && (beats_q < BEAT_W'(MAX_BEATS));
  assign beyond_store = 32'(rd_quad) >= CCE_QUADS;

  a_cce_store_locked :
  assert property (@(posedge clk) disable iff (!rst_n) store_locked == hold);

  a_cce_row_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_we == (stored_beat && (beats_q[0] || s_axis_tlast)));

  a_cce_row_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_we |-> 32'(store_waddr) == 32'(beats_q >> 1));

  a_cce_row_padding :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_we && !beats_q[0] |-> store_wdata[ROW_LLRS-1:ROW_LLRS/2] == '0);

  a_cce_read_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (store_re == (rd_re && !beyond_store))
      && (!store_re || (32'(store_raddr) == 32'(rd_quad >> 2))));

  a_cce_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant == (rd_re && (!core_re || beyond_store)));

  // ==========================================================================
  // CCE buffer contents
  // ==========================================================================
  // Beat b stores quads 2b and 2b+1 while b is below 432, and a last beat of
  // even index clears quads 2b+2 and 2b+3. A granted read returns four quads
  // from rd_quad on in the next cycle, with quads past the buffer reading
  // zero.

  logic [ CCE_QUADS-1:0] stored_valid_q;
  logic [ QUAD_IN_W-1:0] stored_shadow_q[CCE_QUADS];
  logic                  rd_grant_q;
  logic [CCE_QUAD_W-1:0] rd_quad_q;
  logic                  rd_match;
  logic [  CCE_QUAD_W:0] rd_position;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_valid_q <= '0;
    end else if (stored_beat) begin
      stored_valid_q[2*beats_q]   <= 1'b1;
      stored_valid_q[2*beats_q+1] <= 1'b1;
      if (s_axis_tlast && !beats_q[0]) begin
        stored_valid_q[2*beats_q+2] <= 1'b1;
        stored_valid_q[2*beats_q+3] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && stored_beat) begin
      stored_shadow_q[2*beats_q]   <= s_axis_tdata[QUAD_IN_W-1:0];
      stored_shadow_q[2*beats_q+1] <= s_axis_tdata[2*QUAD_IN_W-1:QUAD_IN_W];
      if (s_axis_tlast && !beats_q[0]) begin
        stored_shadow_q[2*beats_q+2] <= '0;
        stored_shadow_q[2*beats_q+3] <= '0;
      end
    end
    rd_grant_q <= rst_n && rd_grant;
    rd_quad_q  <= rd_quad;
  end

  always_comb begin
    rd_match = 1'b1;
    for (int quad = 0; quad < BANKS; quad++) begin
      rd_position = (CCE_QUAD_W + 1)'(rd_quad_q) + (CCE_QUAD_W + 1)'(quad);
      if (32'(rd_position) >= CCE_QUADS) begin
        if (rd_data[quad*QUAD_LLRS+:QUAD_LLRS] != '0) begin
          rd_match = 1'b0;
        end
      end else if (stored_valid_q[rd_position[CCE_QUAD_W-1:0]]
          && (rd_data[quad*QUAD_LLRS+:QUAD_LLRS]
              != stored_shadow_q[rd_position[CCE_QUAD_W-1:0]])) begin
        rd_match = 1'b0;
      end
    end
  end

  // The low half of a full row is the beat before, already in the shadow
  logic [IN_BEAT_W-1:0] row_low_expected;

  assign row_low_expected = beats_q[0] ? {
    stored_shadow_q[2*beats_q-1], stored_shadow_q[2*beats_q-2]
  } : s_axis_tdata;

  a_cce_row_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_we |-> store_wdata[ROW_LLRS/2-1:0] == row_low_expected
      && (!beats_q[0] || (store_wdata[ROW_LLRS-1:ROW_LLRS/2] == s_axis_tdata)));

  a_cce_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant_q |-> rd_match);

  // ==========================================================================
  // Channel buffer
  // ==========================================================================

  localparam int CELLS = CHAN_ROWS * (ROW_LLRS / QUAD_LLRS);
  localparam int QUAD_W = QUAD_LLRS * LLR_W;

  logic [     CELLS-1:0] cell_valid_q;
  logic [    QUAD_W-1:0] cell_shadow_q  [CELLS];
  logic                  chan_re_q;
  logic [CHAN_ROW_W-1:0] chan_raddr_a_q;
  logic [CHAN_ROW_W-1:0] chan_raddr_b_q;
  logic                  chan_match;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_valid_q <= '0;
    end else begin
      for (int column = 0; column < CHAN_COLUMNS; column++) begin
        if (chan_we[column]) begin
          cell_valid_q[{chan_wrow[column], 2'(column)}] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int column = 0; column < CHAN_COLUMNS; column++) begin
      if (chan_we[column]) begin
        cell_shadow_q[{chan_wrow[column], 2'(column)}] <= chan_wdata[column];
      end
    end
    chan_re_q      <= rst_n && chan_re;
    chan_raddr_a_q <= chan_raddr_a;
    chan_raddr_b_q <= chan_raddr_b;
  end

  always_comb begin
    chan_match = 1'b1;
    for (int quarter = 0; quarter < ROW_LLRS / QUAD_LLRS; quarter++) begin
      if (cell_valid_q[{chan_raddr_a_q, 2'(quarter)}]
          && (chan_rdata_a[quarter*QUAD_LLRS+:QUAD_LLRS]
              != cell_shadow_q[{chan_raddr_a_q, 2'(quarter)}])) begin
        chan_match = 1'b0;
      end
      if (cell_valid_q[{chan_raddr_b_q, 2'(quarter)}]
          && (chan_rdata_b[quarter*QUAD_LLRS+:QUAD_LLRS]
              != cell_shadow_q[{chan_raddr_b_q, 2'(quarter)}])) begin
        chan_match = 1'b0;
      end
    end
  end

  a_chan_free_after_reset :
  assert property (@(posedge clk) !rst_n |=> !chan_full);

  a_chan_full_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !chan_fill_done && !chan_release |=> $stable(
      chan_full
  ));

  a_chan_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) chan_re_q |-> chan_match);

  // ==========================================================================
  // Search scheduler
  // ==========================================================================

  logic                  cmd_fire;
  logic                  code_fire;
  logic [DESC_IDX_W-1:0] issued_q;
  logic [DESC_IDX_W-1:0] last_tag_q;
  logic                  skipped_q;
  logic                  rate_fire;
  logic                  any_record_q;
  logic [DESC_IDX_W-1:0] last_position_q;
  logic [DESC_IDX_W-1:0] last_index_q;
  logic                  code_ahead_q;
  logic                  rate_ahead_q;
  logic [DESC_IDX_W-1:0] code_tag_q;
  logic [DESC_IDX_W-1:0] rate_tag_q;
  logic                  willing_q;
  logic                  cmd_fired_q;
  logic [DESC_IDX_W+1:0] since_take_q;
  logic [DESC_IDX_W+1:0] job_bound;

  assign cmd_fire  = cmd_valid && cmd_ready;
  assign code_fire = code_valid && code_ready;
  assign rate_fire = rate_valid && rate_ready;
  assign job_bound = (DESC_IDX_W + 2)'(4 * 32'(count) + 8);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      any_record_q    <= 1'b0;
      last_position_q <= '0;
      last_index_q    <= '0;
      skipped_q       <= 1'b0;
    end else if (cmd_fire) begin
      any_record_q    <= 1'b1;
      last_position_q <= cmd_first_member;
      last_index_q    <= cmd_index;
      if (cmd_kind == CMD_SKIPPED) begin
        skipped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      issued_q   <= '0;
      last_tag_q <= '0;
    end else if (code_fire) begin
      issued_q   <= issued_q + 1'b1;
      last_tag_q <= code_hyp.tag;
    end
  end

  // One consumer may take a hypothesis before the other, never two
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_ahead_q <= 1'b0;
      rate_ahead_q <= 1'b0;
      code_tag_q   <= '0;
      rate_tag_q   <= '0;
    end else begin
      if (code_fire && !rate_fire && !rate_ahead_q) begin
        code_ahead_q <= 1'b1;
        code_tag_q   <= code_hyp.tag;
      end else if (rate_fire && code_ahead_q) begin
        code_ahead_q <= 1'b0;
      end
      if (rate_fire && !code_fire && !code_ahead_q) begin
        rate_ahead_q <= 1'b1;
        rate_tag_q   <= rate_hyp.tag;
      end else if (code_fire && rate_ahead_q) begin
        rate_ahead_q <= 1'b0;
      end
    end
  end

  // Progress is judged only while every consumer is ready and the builder is
  // drained whenever it can be.
  always_ff @(posedge clk) begin
    cmd_fired_q <= rst_n && cmd_fire;
    if (!rst_n || take) begin
      willing_q    <= 1'b1;
      since_take_q <= '0;
    end else begin
      if (!code_ready || !rate_ready || !cmd_ready || (!drained && !cmd_fired_q)) begin
        willing_q <= 1'b0;
      end
      if (hold && !(&since_take_q)) begin
        since_take_q <= since_take_q + 1'b1;
      end
    end
  end

  a_record_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_fire |-> (cmd_kind == CMD_MEMBER) ? (cmd_first_member <= cmd_index)
      : (cmd_first_member == cmd_index));

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_fire && any_record_q |-> (cmd_first_member > last_position_q)
      || ((cmd_first_member == last_position_q) && (cmd_index > last_index_q)));

  a_hyp_same_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(code_ahead_q && rate_ahead_q)
      && !(code_fire && code_ahead_q) && !(rate_fire && rate_ahead_q)
      && (!(rate_fire && code_ahead_q) || (rate_hyp.tag == code_tag_q))
      && (!(code_fire && rate_ahead_q) || (code_hyp.tag == rate_tag_q))
      && (!(code_fire && rate_fire) || (code_hyp == rate_hyp)));

  a_hyp_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_fire && (issued_q != '0) |-> code_hyp.tag > last_tag_q);

  // A SKIPPED record means the budget was used up.
  a_skip_only_at_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done && skipped_q |-> issued_q == DESC_IDX_W'(budget));

  a_done_after_drained :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |-> $past(drained));

  a_job_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      willing_q && hold |-> since_take_q <= job_bound);

  // ==========================================================================
  // Result FIFO
  // ==========================================================================
  // Every accepted beat is kept in a shadow ring under its ordinal, so the
  // head of the output must be the oldest beat not yet taken.

  localparam int FIFO_DEPTH = 16;
  localparam int ORDINAL_W = 5;

  logic [ORDINAL_W-1:0] pushed_q;
  logic [ORDINAL_W-1:0] popped_q;
  logic [ORDINAL_W-1:0] occupancy;
  logic [ OUT_BEAT_W:0] beat_shadow_q[1<<ORDINAL_W];
  logic                 fifo_push;
  logic                 fifo_pop;

  assign fifo_push = result_valid && result_ready;
  assign fifo_pop  = m_axis_tvalid && m_axis_tready;
  assign occupancy = pushed_q - popped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      pushed_q <= pushed_q + ORDINAL_W'(fifo_push);
      popped_q <= popped_q + ORDINAL_W'(fifo_pop);
    end
    if (rst_n && fifo_push) begin
      beat_shadow_q[pushed_q] <= {result_last, result_data};
    end
  end

  a_fifo_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_ready == (occupancy != ORDINAL_W'(FIFO_DEPTH)));

  a_fifo_valid_exact :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == (occupancy != '0));

  a_fifo_empty_exact :
  assert property (@(posedge clk) disable iff (!rst_n) result_empty == (occupancy == '0));

  a_fifo_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> {m_axis_tlast, m_axis_tdata} == beat_shadow_q[popped_q]);

  a_fifo_reset_empties :
  assert property (@(posedge clk) !rst_n |=> result_empty);

endmodule

bind hfs_top hfs_formal_mirror_checker #(
    .L_MAX(L_MAX)
) u_formal_mirror_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .word            (paddr[APB_ADDR_W-1:2]),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .commands        (pwdata[hfs_pkg::IRQ_W-1:0]),
    .pstrb           (pstrb),
    .prdata          (prdata),
    .pslverr         (pslverr),
    .start           (cfg.start),
    .busy            (cfg.busy),
    .mode            (cfg.mode),
    .list_size       (cfg.list_size),
    .budget          (cfg.budget),
    .rnti_value      (cfg.rnti_value),
    .rnti_enable     (cfg.rnti_enable),
    .job_done        (cfg.job_done),
    .irq_status      (u_regs.irq_status_q),
    .push            (desc.push),
    .push_data       (desc.push_data),
    .clear           (desc.clear),
    .count           (desc.count),
    .entries         (desc.entries),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tlast    (s_axis_tlast),
    .loaded          (stream.loaded),
    .receiving       (stream.receiving),
    .cce_count       (stream.cce_count),
    .stream_error    (stream.stream_error),
    .discard         (stream.discard),
    .take            (stream.take),
    .hold            (stream.hold),
    .rd_re           (cce_rd.re),
    .rd_quad         (cce_rd.quad),
    .rd_grant        (cce_rd.grant),
    .rd_data         (cce_rd.data),
    .store_locked    (store.locked),
    .store_we        (store.we),
    .store_waddr     (store.waddr),
    .store_wdata     (store.wdata),
    .store_re        (store.re),
    .store_raddr     (store.raddr),
    .core_re         (bank.re),
    .chan_we         (chan.we),
    .chan_wrow       (chan.wrow),
    .chan_wdata      (chan.wdata),
    .chan_fill_done  (chan.fill_done),
    .chan_full       (chan.full),
    .chan_re         (chan.re),
    .chan_raddr_a    (chan.raddr_a),
    .chan_raddr_b    (chan.raddr_b),
    .chan_rdata_a    (chan.rdata_a),
    .chan_rdata_b    (chan.rdata_b),
    .chan_release    (chan.release_buf),
    .code_valid      (hyp_code.valid),
    .code_ready      (hyp_code.ready),
    .code_hyp        (hyp_code.hyp),
    .rate_valid      (hyp_rate.valid),
    .rate_ready      (hyp_rate.ready),
    .rate_hyp        (hyp_rate.hyp),
    .cmd_valid       (record_cmd.valid),
    .cmd_ready       (record_cmd.ready),
    .cmd_kind        (record_cmd.cmd.kind),
    .cmd_index       (record_cmd.cmd.index),
    .cmd_first_member(record_cmd.cmd.first_member),
    .drained         (record_cmd.drained),
    .result_valid    (result.valid),
    .result_ready    (result.ready),
    .result_data     (result.data),
    .result_last     (result.last),
    .result_empty    (result.empty),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tlast    (m_axis_tlast)
);
