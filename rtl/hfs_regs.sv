// ----------------------------------------------------------------------------
// hfs_regs.sv : APB4 registers, job control and interrupt
// ----------------------------------------------------------------------------

module hfs_regs
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // pprot, paddr[1:0] and the pwdata bits outside every field are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              [APB_ADDR_W-1:0] paddr,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic              [APB_DATA_W-1:0] pwdata,
    input  logic              [           3:0] pstrb,
    input  logic              [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              [APB_DATA_W-1:0] prdata,
    output logic                               pready,
    output logic                               pslverr,
    output logic                               irq,
           hfs_cfg_if.regs                     cfg,
           hfs_stream_if.regs                  stream,
           hfs_desc_if.regs                    desc
);

  // ==========================================================================
  // Field positions
  // ==========================================================================

  localparam int PARAM_L_MAX_LSB = 0;
  localparam int PARAM_QUEUE_DEPTH_LSB = 16;
  localparam int PARAM_CCE_DEPTH_LSB = 24;

  localparam int JOB_CFG_MODE_LSB = 0;
  localparam int JOB_CFG_LIST_SIZE_LSB = 8;
  localparam int JOB_CFG_BUDGET_LSB = 16;
  localparam int MODE_W = 2;

  localparam int STATUS_BUSY_BIT = 0;
  localparam int STATUS_LOADED_BIT = 1;
  localparam int STATUS_RECEIVING_BIT = 2;
  localparam int STATUS_CCE_COUNT_LSB = 8;
  localparam int STATUS_QUEUE_COUNT_LSB = 16;

  localparam int DESC_FIRST_CCE_LSB = 0;
  localparam int DESC_AGG_LEVEL_LSB = 8;
  localparam int DESC_PAYLOAD_LSB = 16;
  localparam int DESC_RNTI_LIST_LSB = 24;
  localparam int CCE_FIELD_W = 5;

  localparam int CTRL_COMMANDS = 3;
  localparam int EVENT_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam logic [LIST_SIZE_W-1:0] LIST_SIZE_RESET = LIST_SIZE_W'(1);
  localparam logic [BUDGET_W-1:0] BUDGET_RESET = BUDGET_W'(QUEUE_DEPTH);

  // Word offsets of the two tables
  localparam int WORD_W = APB_ADDR_W - 2;
  localparam logic [WORD_W-1:0] RNTI_FIRST_WORD = REG_RNTI_BASE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] DESC_FIRST_WORD = REG_DESC_BASE[APB_ADDR_W-1:2];
  localparam int RNTI_INDEX_W = $clog2(RNTI_ENTRIES);

  // ==========================================================================
  // Descriptor layout
  // ==========================================================================

  function automatic logic [APB_DATA_W-1:0] pack_desc(desc_t value);
    logic [APB_DATA_W-1:0] data;
    data                                  = '0;
    data[DESC_FIRST_CCE_LSB+:CCE_FIELD_W] = value.first_cce;
    data[DESC_AGG_LEVEL_LSB+:CCE_FIELD_W] = value.agg_level;
    data[DESC_PAYLOAD_LSB+:A_W]           = value.payload;
    data[DESC_RNTI_LIST_LSB+:LIST_W]      = value.rnti_list;
    return data;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  logic [       MODE_W-1:0]             mode_q;
  logic [  LIST_SIZE_W-1:0]             list_size_q;
  logic [     BUDGET_W-1:0]             budget_q;
  logic                                 busy_q;
  logic [        IRQ_W-1:0]             irq_status_q;
  logic [        IRQ_W-1:0]             irq_enable_q;
  logic                                 irq_q;
  logic [ RNTI_ENTRIES-1:0][RNTI_W-1:0] rnti_value_q;
  logic [ RNTI_ENTRIES-1:0]             rnti_enable_q;
  logic [EVENT_COUNT_W-1:0]             decoded_q;
  logic [EVENT_COUNT_W-1:0]             duplicate_q;
  logic [EVENT_COUNT_W-1:0]             skipped_q;
  logic [EVENT_COUNT_W-1:0]             invalid_q;
  logic [    COUNTER_W-1:0]             cycles_q;

  // ==========================================================================
  // Address decode and read data
  // ==========================================================================

  logic [       WORD_W-1:0]             word;
  logic [   APB_ADDR_W-1:0]             address;
  logic [       WORD_W-1:0]             rnti_offset;
  logic [       WORD_W-1:0]             desc_offset;
  logic [ RNTI_INDEX_W-1:0]             rnti_index;
  logic [   DESC_IDX_W-1:0]             desc_index;
  logic                                 rnti_hit;
  logic                                 desc_hit;

  logic                                 hit;
  logic                                 read_only;
  logic                                 lockable;
  logic                                 is_ctrl;
  logic                                 is_job_cfg;
  logic                                 is_irq_status;
  logic                                 is_irq_enable;
  logic                                 is_desc_push;
  logic [   APB_DATA_W-1:0]             read_data;

  // paddr[1:0] is ignored, so the decode works on word offsets.
  assign word        = paddr[APB_ADDR_W-1:2];
  assign address     = {word, 2'b00};
  assign rnti_offset = word - RNTI_FIRST_WORD;
  assign desc_offset = word - DESC_FIRST_WORD;
  assign rnti_index  = rnti_offset[RNTI_INDEX_W-1:0];
  assign desc_index  = desc_offset[DESC_IDX_W-1:0];
  assign rnti_hit    = (word >= RNTI_FIRST_WORD) && (rnti_offset < WORD_W'(RNTI_ENTRIES));
  assign desc_hit    = (word >= DESC_FIRST_WORD) && (desc_offset < WORD_W'(QUEUE_DEPTH));

  always_comb begin
    hit           = 1'b1;
    read_only     = 1'b0;
    lockable      = 1'b0;
    is_ctrl       = 1'b0;
    is_job_cfg    = 1'b0;
    is_irq_status = 1'b0;
    is_irq_enable = 1'b0;
    is_desc_push  = 1'b0;
    read_data     = '0;

    case (address)
      REG_ID: begin
        read_only = 1'b1;
        read_data = BLOCK_ID;
      end
      REG_PARAM: begin
        read_only = 1'b1;
        read_data[PARAM_L_MAX_LSB+:LIST_SIZE_W] = LIST_SIZE_W'(L_MAX);
        read_data[PARAM_QUEUE_DEPTH_LSB+:DESC_IDX_W] = DESC_IDX_W'(QUEUE_DEPTH);
        read_data[PARAM_CCE_DEPTH_LSB+:CCE_COUNT_W] = CCE_COUNT_W'(CCE_DEPTH);
      end
      REG_CTRL: begin
        lockable = 1'b1;
        is_ctrl  = 1'b1;
      end
      REG_JOB_CFG: begin
        lockable = 1'b1;
        is_job_cfg = 1'b1;
        read_data[JOB_CFG_MODE_LSB+:MODE_W] = mode_q;
        read_data[JOB_CFG_LIST_SIZE_LSB+:LIST_SIZE_W] = list_size_q;
        read_data[JOB_CFG_BUDGET_LSB+:BUDGET_W] = budget_q;
      end
      REG_STATUS: begin
        read_only = 1'b1;
        read_data[STATUS_BUSY_BIT] = busy_q;
        read_data[STATUS_LOADED_BIT] = stream.loaded;
        read_data[STATUS_RECEIVING_BIT] = stream.receiving;
        read_data[STATUS_CCE_COUNT_LSB+:CCE_COUNT_W] = stream.cce_count;
        read_data[STATUS_QUEUE_COUNT_LSB+:DESC_IDX_W] = desc.count;
      end
      REG_IRQ_STATUS: begin
        is_irq_status = 1'b1;
        read_data[IRQ_W-1:0] = irq_status_q;
      end
      REG_IRQ_ENABLE: begin
        is_irq_enable = 1'b1;
        read_data[IRQ_W-1:0] = irq_enable_q;
      end
      REG_DESC_PUSH: begin
        lockable = 1'b1;
        is_desc_push = 1'b1;
      end
      REG_CNT_DECODED: begin
        read_only = 1'b1;
        read_data = APB_DATA_W'(decoded_q);
      end
      REG_CNT_DUPLICATE: begin
        read_only = 1'b1;
        read_data = APB_DATA_W'(duplicate_q);
      end
      REG_CNT_SKIPPED: begin
        read_only = 1'b1;
        read_data = APB_DATA_W'(skipped_q);
      end
      REG_CNT_INVALID: begin
        read_only = 1'b1;
        read_data = APB_DATA_W'(invalid_q);
      end
      REG_CNT_CYCLES: begin
        read_only = 1'b1;
        read_data = cycles_q;
      end
      default: begin
        if (rnti_hit) begin
          lockable = 1'b1;
          read_data[RNTI_W-1:0] = rnti_value_q[rnti_index];
          read_data[RNTI_ENABLE_BIT] = rnti_enable_q[rnti_index];
        end else if (desc_hit) begin
          read_only = 1'b1;
          if (desc_index < desc.count) begin
            read_data = pack_desc(desc.entries[desc_index]);
          end
        end else begin
          hit = 1'b0;
        end
      end
    endcase
  end

  // ==========================================================================
  // Transfer checks
  // ==========================================================================

  logic                     access;
  logic                     write_ok;
  logic                     base_error;
  logic                     config_valid;
  logic                     start_refused;
  logic [CTRL_COMMANDS-1:0] commands;
  logic                     several_commands;
  logic                     queue_full;

  assign access = psel && penable && rst_n;
  assign commands = pwdata[CTRL_COMMANDS-1:0];
  assign several_commands = (commands & (commands - 1'b1)) != '0;
  assign queue_full = desc.count >= DESC_IDX_W'(QUEUE_DEPTH);

  assign config_valid = (list_size_q != '0)
      && (list_size_q <= LIST_SIZE_W'(L_MAX))
      && ((mode_q == MODE_PDCCH) || ((mode_q == MODE_PBCH) && (desc.count == '0)));

  // Every case except a refused START makes the transfer void.
  assign base_error = !hit
      || (pwrite && (pstrb != 4'b1111))
      || (pwrite && read_only)
      || (pwrite && lockable && busy_q)
      || (pwrite && is_ctrl && several_commands)
      || (pwrite && is_desc_push && queue_full);

  assign start_refused = pwrite && is_ctrl && commands[CTRL_START_BIT] && !config_valid;
  assign write_ok = access && pwrite && !base_error && !start_refused;

  assign pready = rst_n;
  assign pslverr = access && (base_error || start_refused);
  assign prdata = (access && !pwrite && !base_error) ? read_data : '0;

  // ==========================================================================
  // Commands
  // ==========================================================================

  logic config_error;
  logic start;

  assign start = write_ok && is_ctrl && commands[CTRL_START_BIT];
  assign config_error = access && !base_error && start_refused;

  assign cfg.start = start;
  assign stream.discard = write_ok && is_ctrl && commands[CTRL_DISCARD_BIT];
  assign desc.push = write_ok && is_desc_push;
  assign desc.push_data.first_cce = pwdata[DESC_FIRST_CCE_LSB+:CCE_FIELD_W];
  assign desc.push_data.agg_level = pwdata[DESC_AGG_LEVEL_LSB+:CCE_FIELD_W];
  assign desc.push_data.payload = pwdata[DESC_PAYLOAD_LSB+:A_W];
  assign desc.push_data.rnti_list = pwdata[DESC_RNTI_LIST_LSB+:LIST_W];

  // The queue empties in the job_done cycle, together with BUSY and JOB_DONE.
  assign desc.clear = (write_ok && is_ctrl && commands[CTRL_CLEAR_QUEUE_BIT]) || cfg.job_done;

  // ==========================================================================
  // Job configuration and RNTI table
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q        <= MODE_PDCCH;
      list_size_q   <= LIST_SIZE_RESET;
      budget_q      <= BUDGET_RESET;
      rnti_value_q  <= '0;
      rnti_enable_q <= '0;
    end else if (write_ok) begin
      if (is_job_cfg) begin
        mode_q      <= pwdata[JOB_CFG_MODE_LSB+:MODE_W];
        list_size_q <= pwdata[JOB_CFG_LIST_SIZE_LSB+:LIST_SIZE_W];
        budget_q    <= pwdata[JOB_CFG_BUDGET_LSB+:BUDGET_W];
      end
      if (rnti_hit) begin
        rnti_value_q[rnti_index]  <= pwdata[RNTI_W-1:0];
        rnti_enable_q[rnti_index] <= pwdata[RNTI_ENABLE_BIT];
      end
    end
  end

  assign cfg.busy        = busy_q;
  assign cfg.mode        = job_mode_e'(mode_q);
  assign cfg.list_size   = list_size_q;
  assign cfg.budget      = budget_q;
  assign cfg.rnti_value  = rnti_value_q;
  assign cfg.rnti_enable = rnti_enable_q;

  // ==========================================================================
  // Busy and counters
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
    if (!rst_n || start) begin
      decoded_q   <= '0;
      duplicate_q <= '0;
      skipped_q   <= '0;
      invalid_q   <= '0;
      cycles_q    <= '0;
    end else begin
      decoded_q   <= decoded_q + EVENT_COUNT_W'(cfg.inc_decoded);
      duplicate_q <= duplicate_q + EVENT_COUNT_W'(cfg.inc_duplicate);
      skipped_q   <= skipped_q + EVENT_COUNT_W'(cfg.inc_skipped);
      invalid_q   <= invalid_q + EVENT_COUNT_W'(cfg.inc_invalid);
      if (busy_q && !(&cycles_q)) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  logic [IRQ_W-1:0] irq_events;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_events                     = '0;
    irq_events[IRQ_JOB_DONE_BIT]   = cfg.job_done;
    irq_events[IRQ_STREAM_ERR_BIT] = stream.stream_error;
    irq_events[IRQ_CONFIG_ERR_BIT] = config_error;
  end

  assign irq_clear = (write_ok && is_irq_status) ? pwdata[IRQ_W-1:0] : '0;

  // A new event wins over a W1C write of the same bit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      if (write_ok && is_irq_enable) begin
        irq_enable_q <= pwdata[IRQ_W-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // The register holds its value in the first reset cycle, so the output is
  // gated to be low for the whole reset.
  assign irq = irq_q && rst_n;

endmodule
