// ----------------------------------------------------------------------------
// hfs_demod_regs.sv : demodulator APB4 registers, load and image control
// ----------------------------------------------------------------------------

module hfs_demod_regs
  import hfs_demod_pkg::*;
#(
    localparam int APB_ADDR_W = 12,
    localparam int APB_DATA_W = 32
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // pprot, paddr[1:0] and the pwdata bits outside every field are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  [APB_ADDR_W-1:0] paddr,
    input  logic                                   psel,
    input  logic                                   penable,
    input  logic                                   pwrite,
    input  logic                  [APB_DATA_W-1:0] pwdata,
    input  logic                  [           3:0] pstrb,
    input  logic                  [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  [APB_DATA_W-1:0] prdata,
    output logic                                   pready,
    output logic                                   pslverr,
    output logic                                   irq,
           hfs_demod_cfg_if.regs                   cfg,
           hfs_demod_load_if.regs                  load,
           hfs_demod_cmd_if.regs                   cmd
);

  // ==========================================================================
  // Field positions
  // ==========================================================================

  localparam int PARAM_QUEUE_DEPTH_LSB = 0;
  localparam int PARAM_ANTENNAS_LSB = 8;
  localparam int PARAM_CCE_DEPTH_LSB = 16;

  localparam int CTRL_START_BIT = 0;
  localparam int CTRL_ABORT_BIT = 1;
  localparam int CTRL_COMMANDS = 2;

  localparam int STATUS_LOADING_BIT = 0;
  localparam int STATUS_READY_BIT = 1;
  localparam int STATUS_IMAGING_BIT = 2;
  localparam int STATUS_DRAINING_BIT = 3;
  localparam int STATUS_QUEUE_COUNT_LSB = 8;
  localparam int STATUS_CCE_COUNT_LSB = 16;

  localparam int IMAGE_CMD_LEVEL_LSB = 0;
  localparam int IMAGE_CMD_LEVEL_W = 5;
  localparam int IMAGE_CMD_RNTI_LSB = 16;
  localparam int ID_W = 16;

  localparam int MAP_LO_W = 32;
  localparam int MAP_HI_W = MAX_GROUPS - MAP_LO_W;

  localparam int CORESET_DURATION_LSB = 0;
  localparam int CORESET_FIRST_SYMBOL_LSB = 4;
  localparam int CORESET_EXTENDED_CP_BIT = 8;
  localparam int CORESET_INTERLEAVED_BIT = 12;
  localparam int CORESET_BUNDLE_SIZE_LSB = 16;
  localparam int CORESET_INTERLEAVER_SIZE_LSB = 20;
  localparam int CORESET_PRECODER_ALL_BIT = 24;
  localparam int CORESET_ANTENNAS_LSB = 28;

  localparam int POSITION_CRB_OFFSET_LSB = 0;
  localparam int POSITION_SLOT_LSB = 16;
  localparam int SCRAMBLE_DMRS_ID_LSB = 0;
  localparam int SCRAMBLE_SHIFT_LSB = 16;
  localparam int DEMOD_WINDOW_LSB = 0;
  localparam int DEMOD_LLR_SCALE_LSB = 8;
  localparam int GAIN_SHIFT_LSB = 16;

  localparam int HALF_W = 32;
  localparam int COUNT_W = GROUP_W + SYMBOL_W;

  // ==========================================================================
  // Configuration layout
  // ==========================================================================

  // Reset values of the configuration registers
  localparam demod_cfg_t CFG_RESET = '{
      groups: '0,
      duration: 2'd1,
      first_symbol: '0,
      extended_cp: 1'b0,
      interleaved: 1'b0,
      bundle_size: 3'd6,
      interleaver_size: 3'd2,
      precoder_all: 1'b0,
      antennas: 3'd1,
      crb_offset: '0,
      slot: '0,
      dmrs_id: '0,
      shift: '0,
      window: 3'd1,
      llr_scale: 8'd16,
      fallback: '0
  };

  function automatic logic [COUNT_W-1:0] count_groups(logic [MAX_GROUPS-1:0] groups);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int g = 0; g < MAX_GROUPS; g++) begin
      total = total + COUNT_W'(groups[g]);
    end
    return total;
  endfunction

  // Constant comparisons stand in for a remainder by three.
  function automatic logic multiple_of_three(logic [COUNT_W-1:0] value);
    logic match;
    match = 1'b0;
    for (int k = 0; k <= MAX_CCE / 3; k++) begin
      match = match || (value == COUNT_W'(3 * k));
    end
    return match;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  demod_cfg_t                      config_q;
  logic        [         ID_W-1:0] image_id_q;
  demod_cfg_t                      shadow_q;
  demod_size_t                     size_q;
  logic                            legal_q;

  logic                            loading_q;
  logic                            failed_q;
  logic                            ready_q;
  logic                            start_q;
  logic                            abort_q;
  logic                            cancel_q;

  logic        [   IRQ_CAUSES-1:0] irq_status_q;
  logic        [   IRQ_CAUSES-1:0] irq_enable_q;
  logic                            irq_q;

  logic        [     ENERGY_W-1:0] energy_q;
  logic        [     WEIGHT_W-1:0] weight_q;
  logic        [      POWER_W-1:0] power_q;
  logic        [PILOT_COUNT_W-1:0] pilots_q;
  logic        [       GAIN_W-1:0] gain_q;
  logic signed [ GAIN_SHIFT_W-1:0] gain_shift_q;

  logic        [QUEUE_COUNT_W-1:0] queue_count;
  image_cmd_t                      queue_head;

  // ==========================================================================
  // Load state seen by software
  // ==========================================================================

  // A failed load stays in progress until its input has ended, so a drain
  // keeps LOADING set up to the beat with TLAST.
  logic                            load_active;
  logic                            load_failed;
  logic                            loading;

  assign load_active = loading_q && !failed_q;
  assign load_failed = failed_q || (loading_q && load.length_error);
  assign loading     = loading_q && !(load_failed && !load.input_busy);

  // ==========================================================================
  // Address decode and read data
  // ==========================================================================

  logic [APB_ADDR_W-1:0] address;
  logic                  hit;
  logic                  read_only;
  logic                  is_ctrl;
  logic                  is_irq_status;
  logic                  is_irq_enable;
  logic                  is_image_id;
  logic                  is_image_cmd;
  logic                  is_map_lo;
  logic                  is_map_hi;
  logic                  is_coreset;
  logic                  is_position;
  logic                  is_scramble;
  logic                  is_demod;
  logic                  is_fallback;
  logic [APB_DATA_W-1:0] read_data;

  // paddr[1:0] is ignored, so the decode works on word offsets.
  assign address = {paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    hit           = 1'b1;
    read_only     = 1'b0;
    is_ctrl       = 1'b0;
    is_irq_status = 1'b0;
    is_irq_enable = 1'b0;
    is_image_id   = 1'b0;
    is_image_cmd  = 1'b0;
    is_map_lo     = 1'b0;
    is_map_hi     = 1'b0;
    is_coreset    = 1'b0;
    is_position   = 1'b0;
    is_scramble   = 1'b0;
    is_demod      = 1'b0;
    is_fallback   = 1'b0;
    read_data     = '0;

    case (address)
      ADDR_ID: begin
        read_only = 1'b1;
        read_data = DEMOD_ID;
      end
      ADDR_PARAM: begin
        read_only = 1'b1;
        read_data[PARAM_QUEUE_DEPTH_LSB+:QUEUE_COUNT_W] = QUEUE_COUNT_W'(QUEUE_DEPTH);
        read_data[PARAM_ANTENNAS_LSB+:3] = 3'(MAX_ANTENNAS);
        read_data[PARAM_CCE_DEPTH_LSB+:CCE_W] = CCE_W'(MAX_CCE);
      end
      ADDR_CTRL: begin
        is_ctrl = 1'b1;
      end
      ADDR_STATUS: begin
        read_only = 1'b1;
        read_data[STATUS_LOADING_BIT] = loading;
        read_data[STATUS_READY_BIT] = ready_q;
        read_data[STATUS_IMAGING_BIT] = cmd.busy;
        read_data[STATUS_DRAINING_BIT] = load.draining;
        read_data[STATUS_QUEUE_COUNT_LSB+:QUEUE_COUNT_W] = queue_count;
        read_data[STATUS_CCE_COUNT_LSB+:CCE_W] = size_q.n_cce;
      end
      ADDR_IRQ_STATUS: begin
        is_irq_status = 1'b1;
        read_data[IRQ_CAUSES-1:0] = irq_status_q;
      end
      ADDR_IRQ_ENABLE: begin
        is_irq_enable = 1'b1;
        read_data[IRQ_CAUSES-1:0] = irq_enable_q;
      end
      ADDR_IMAGE_ID: begin
        is_image_id = 1'b1;
        read_data[ID_W-1:0] = image_id_q;
      end
      ADDR_IMAGE_CMD: begin
        is_image_cmd = 1'b1;
      end
      ADDR_MAP_LO: begin
        is_map_lo = 1'b1;
        read_data = config_q.groups[MAP_LO_W-1:0];
      end
      ADDR_MAP_HI: begin
        is_map_hi = 1'b1;
        read_data[MAP_HI_W-1:0] = config_q.groups[MAX_GROUPS-1:MAP_LO_W];
      end
      ADDR_CORESET: begin
        is_coreset = 1'b1;
        read_data[CORESET_DURATION_LSB+:2] = config_q.duration;
        read_data[CORESET_FIRST_SYMBOL_LSB+:4] = config_q.first_symbol;
        read_data[CORESET_EXTENDED_CP_BIT] = config_q.extended_cp;
        read_data[CORESET_INTERLEAVED_BIT] = config_q.interleaved;
        read_data[CORESET_BUNDLE_SIZE_LSB+:3] = config_q.bundle_size;
        read_data[CORESET_INTERLEAVER_SIZE_LSB+:3] = config_q.interleaver_size;
        read_data[CORESET_PRECODER_ALL_BIT] = config_q.precoder_all;
        read_data[CORESET_ANTENNAS_LSB+:3] = config_q.antennas;
      end
      ADDR_POSITION: begin
        is_position = 1'b1;
        read_data[POSITION_CRB_OFFSET_LSB+:9] = config_q.crb_offset;
        read_data[POSITION_SLOT_LSB+:10] = config_q.slot;
      end
      ADDR_SCRAMBLE: begin
        is_scramble = 1'b1;
        read_data[SCRAMBLE_DMRS_ID_LSB+:16] = config_q.dmrs_id;
        read_data[SCRAMBLE_SHIFT_LSB+:10] = config_q.shift;
      end
      ADDR_DEMOD: begin
        is_demod = 1'b1;
        read_data[DEMOD_WINDOW_LSB+:3] = config_q.window;
        read_data[DEMOD_LLR_SCALE_LSB+:8] = config_q.llr_scale;
      end
      ADDR_FALLBACK: begin
        is_fallback = 1'b1;
        read_data   = config_q.fallback;
      end
      ADDR_NOISE_ENERGY_LO: begin
        read_only = 1'b1;
        read_data = energy_q[HALF_W-1:0];
      end
      ADDR_NOISE_ENERGY_HI: begin
        read_only = 1'b1;
        read_data[ENERGY_W-HALF_W-1:0] = energy_q[ENERGY_W-1:HALF_W];
      end
      ADDR_NOISE_WEIGHT: begin
        read_only = 1'b1;
        read_data[WEIGHT_W-1:0] = weight_q;
      end
      ADDR_SIGNAL_POWER_LO: begin
        read_only = 1'b1;
        read_data = power_q[HALF_W-1:0];
      end
      ADDR_SIGNAL_POWER_HI: begin
        read_only = 1'b1;
        read_data[POWER_W-HALF_W-1:0] = power_q[POWER_W-1:HALF_W];
      end
      ADDR_PILOT_COUNT: begin
        read_only = 1'b1;
        read_data[PILOT_COUNT_W-1:0] = pilots_q;
      end
      ADDR_GAIN: begin
        read_only = 1'b1;
        read_data[GAIN_W-1:0] = gain_q;
        read_data[GAIN_SHIFT_LSB+:GAIN_SHIFT_W] = gain_shift_q;
      end
      default: begin
        hit = 1'b0;
      end
    endcase
  end

  // ==========================================================================
  // Transfer checks
  // ==========================================================================

  logic                         access;
  logic                         base_error;
  logic                         write_ok;
  logic [    CTRL_COMMANDS-1:0] commands;
  logic                         start_write;
  logic                         start_busy;
  logic                         start_refused;
  logic                         config_error;
  logic                         start;
  logic                         abort_write;
  logic                         cmd_write;
  logic [IMAGE_CMD_LEVEL_W-1:0] level;
  logic                         level_ok;
  logic [      LEVEL_LOG_W-1:0] level_log2;
  logic                         queue_full;
  logic                         cmd_refused;

  assign access = psel && penable && rst_n;
  assign commands = pwdata[CTRL_COMMANDS-1:0];

  // Every case below makes the transfer void and sets no status bit.
  assign base_error = !hit
      || (pwrite && (pstrb != 4'b1111))
      || (pwrite && read_only)
      || (pwrite && is_ctrl && (&commands));

  assign write_ok = access && pwrite && !base_error;

  // START, busy before configuration
  assign start_write = write_ok && is_ctrl && commands[CTRL_START_BIT];
  assign start_busy = loading || cmd.busy || (queue_count != '0);
  assign start_refused = start_write && (start_busy || !legal_q);
  assign config_error = start_write && !start_busy && !legal_q;
  assign start = start_write && !start_refused;
  assign abort_write = write_ok && is_ctrl && commands[CTRL_ABORT_BIT];

  // Image command, level before fill
  assign cmd_write = write_ok && is_image_cmd;
  assign level = pwdata[IMAGE_CMD_LEVEL_LSB+:IMAGE_CMD_LEVEL_W];

  always_comb begin
    level_ok   = 1'b1;
    level_log2 = '0;
    case (level)
      5'd1:    level_log2 = 3'd0;
      5'd2:    level_log2 = 3'd1;
      5'd4:    level_log2 = 3'd2;
      5'd8:    level_log2 = 3'd3;
      5'd16:   level_log2 = 3'd4;
      default: level_ok = 1'b0;
    endcase
  end

  // An image that starts in this cycle frees its slot first.
  assign queue_full = (queue_count == QUEUE_COUNT_W'(QUEUE_DEPTH)) && !cmd.take;
  assign cmd_refused = cmd_write && (!level_ok || queue_full);

  assign pready = rst_n;
  assign pslverr = access && (base_error || start_refused || cmd_refused);
  assign prdata = (access && !pwrite && !base_error) ? read_data : '0;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_q   <= CFG_RESET;
      image_id_q <= '0;
    end else if (write_ok) begin
      if (is_image_id) begin
        image_id_q <= pwdata[ID_W-1:0];
      end
      if (is_map_lo) begin
        config_q.groups[MAP_LO_W-1:0] <= pwdata;
      end
      if (is_map_hi) begin
        config_q.groups[MAX_GROUPS-1:MAP_LO_W] <= pwdata[MAP_HI_W-1:0];
      end
      if (is_coreset) begin
        config_q.duration         <= pwdata[CORESET_DURATION_LSB+:2];
        config_q.first_symbol     <= pwdata[CORESET_FIRST_SYMBOL_LSB+:4];
        config_q.extended_cp      <= pwdata[CORESET_EXTENDED_CP_BIT];
        config_q.interleaved      <= pwdata[CORESET_INTERLEAVED_BIT];
        config_q.bundle_size      <= pwdata[CORESET_BUNDLE_SIZE_LSB+:3];
        config_q.interleaver_size <= pwdata[CORESET_INTERLEAVER_SIZE_LSB+:3];
        config_q.precoder_all     <= pwdata[CORESET_PRECODER_ALL_BIT];
        config_q.antennas         <= pwdata[CORESET_ANTENNAS_LSB+:3];
      end
      if (is_position) begin
        config_q.crb_offset <= pwdata[POSITION_CRB_OFFSET_LSB+:9];
        config_q.slot       <= pwdata[POSITION_SLOT_LSB+:10];
      end
      if (is_scramble) begin
        config_q.dmrs_id <= pwdata[SCRAMBLE_DMRS_ID_LSB+:16];
        config_q.shift   <= pwdata[SCRAMBLE_SHIFT_LSB+:10];
      end
      if (is_demod) begin
        config_q.window    <= pwdata[DEMOD_WINDOW_LSB+:3];
        config_q.llr_scale <= pwdata[DEMOD_LLR_SCALE_LSB+:8];
      end
      if (is_fallback) begin
        config_q.fallback <= pwdata;
      end
    end
  end

  // ==========================================================================
  // Legality and sizes
  // ==========================================================================

  // Legality is registered from the configuration registers to keep it off
  // the pslverr path. A START access comes at least two cycles after the last
  // configuration write, so it always sees it up to date.
  logic        [COUNT_W-1:0] group_count;
  logic        [COUNT_W-1:0] cce_count;
  logic        [  CCE_W-1:0] n_cce;
  logic                      bundle_ok;
  logic                      size_ok;
  logic                      need_even;
  logic                      need_three;
  logic                      cce_multiple_of_three;
  logic                      multiple_ok;
  logic                      mapping_ok;
  logic                      legal;
  demod_size_t               next_size;

  assign group_count = count_groups(config_q.groups);
  assign cce_count = group_count * COUNT_W'(config_q.duration);
  assign n_cce = cce_count[CCE_W-1:0];

  assign bundle_ok = (config_q.duration == 2'd3)
      ? ((config_q.bundle_size == 3'd3) || (config_q.bundle_size == 3'd6))
      : ((config_q.bundle_size == 3'd2) || (config_q.bundle_size == 3'd6));

  assign size_ok = (config_q.interleaver_size == 3'd2) || (config_q.interleaver_size == 3'd3)
      || (config_q.interleaver_size == 3'd6);

  // N_REG is 6 N_CCE, so a multiple of L_b R only asks N_CCE to be even
  // (factor 4 in L_b R) or a multiple of three (factor 9).
  assign need_even = ((config_q.bundle_size == 3'd2) || (config_q.bundle_size == 3'd6))
      && ((config_q.interleaver_size == 3'd2) || (config_q.interleaver_size == 3'd6));
  assign need_three = ((config_q.bundle_size == 3'd3) || (config_q.bundle_size == 3'd6))
      && ((config_q.interleaver_size == 3'd3) || (config_q.interleaver_size == 3'd6));
  assign cce_multiple_of_three = multiple_of_three(cce_count);
  assign multiple_ok = (!need_even || !cce_count[0]) && (!need_three || cce_multiple_of_three);

  assign mapping_ok = config_q.interleaved
      ? (bundle_ok && size_ok && multiple_ok && (config_q.shift <= 10'(MAX_SHIFT)))
      : (config_q.bundle_size == 3'd6);

  assign legal = (group_count != '0)
      && (cce_count <= COUNT_W'(MAX_CCE))
      && (config_q.duration != 2'd0)
      && ((5'(config_q.first_symbol) + 5'(config_q.duration))
          <= (config_q.extended_cp ? 5'd12 : 5'd14))
      && (config_q.antennas >= 3'd1) && (config_q.antennas <= 3'(MAX_ANTENNAS))
      && ((config_q.window == 3'd1) || (config_q.window == 3'd3) || (config_q.window == 3'd5))
      && mapping_ok;

  always_comb begin
    next_size.n_rb  = RB_W'(group_count) * RB_W'(RBS_PER_GROUP);
    next_size.n_cce = n_cce;
    next_size.n_reg = REG_W'(n_cce) * REG_W'(RBS_PER_GROUP);
    case (config_q.bundle_size)
      3'd2:    next_size.n_bundles = BUNDLE_W'(n_cce) * BUNDLE_W'(3);
      3'd3:    next_size.n_bundles = BUNDLE_W'(n_cce) * BUNDLE_W'(2);
      default: next_size.n_bundles = BUNDLE_W'(n_cce);
    endcase
    next_size.beats = BEAT_COUNT_W'(n_cce) * BEAT_COUNT_W'(config_q.antennas)
        * BEAT_COUNT_W'(RBS_PER_GROUP * BEATS_PER_GROUP);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      legal_q <= 1'b0;
    end else begin
      legal_q <= legal;
    end
  end

  // ==========================================================================
  // Shadow and load commands
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= '0;
      size_q   <= '0;
    end else if (start) begin
      shadow_q <= config_q;
      size_q   <= next_size;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q  <= 1'b0;
      abort_q  <= 1'b0;
      cancel_q <= 1'b0;
    end else begin
      start_q  <= start;
      abort_q  <= abort_write;
      cancel_q <= load_active && (abort_write || load.length_error);
    end
  end

  assign cfg.cfg    = shadow_q;
  assign cfg.size   = size_q;
  assign cfg.start  = start_q;
  assign cfg.abort  = abort_q;
  assign cfg.cancel = cancel_q;

  // ==========================================================================
  // Load state and READY
  // ==========================================================================

  // A done of a load that has failed, or that ABORT meets, is ignored.
  logic load_good;

  assign load_good = load.done && loading_q && !load_failed && !abort_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading_q <= 1'b0;
      failed_q  <= 1'b0;
      ready_q   <= 1'b0;
    end else begin
      if (start) begin
        loading_q <= 1'b1;
      end else if (load_good || (load_failed && !load.input_busy)) begin
        loading_q <= 1'b0;
      end

      if (start) begin
        failed_q <= 1'b0;
      end else if (load_active && (abort_write || load.length_error)) begin
        failed_q <= 1'b1;
      end

      if (start || abort_write) begin
        ready_q <= 1'b0;
      end else if (load_good) begin
        ready_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Measurements
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      energy_q     <= '0;
      weight_q     <= '0;
      power_q      <= '0;
      pilots_q     <= '0;
      gain_q       <= '0;
      gain_shift_q <= '0;
    end else if (load_good) begin
      energy_q     <= load.energy;
      weight_q     <= load.weight;
      power_q      <= load.power;
      pilots_q     <= load.pilots;
      gain_q       <= load.gain;
      gain_shift_q <= load.gain_shift;
    end
  end

  // ==========================================================================
  // Image command queue
  // ==========================================================================

  logic       level_fits;
  logic       cmd_dropped;
  logic       push;
  logic       error_flush;
  logic       clear;
  image_cmd_t push_command;

  // A command needs a good load in progress or READY, and one whole candidate.
  assign level_fits = size_q.n_cce >= (CCE_W'(1) << level_log2);
  assign cmd_dropped = cmd_write && !cmd_refused && !((load_active || ready_q) && level_fits);
  assign push = cmd_write && !cmd_refused && !cmd_dropped;

  assign push_command.level_log2 = level_log2;
  assign push_command.rnti = pwdata[IMAGE_CMD_RNTI_LSB+:16];
  assign push_command.n_id = image_id_q;

  // A length error drops the queue and the command written with it.
  assign error_flush = load_active && load.length_error;
  assign clear = abort_write || error_flush;

  hfs_demod_cmd_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (push),
      .push_command(push_command),
      .pop         (cmd.take),
      .clear       (clear),
      .count       (queue_count),
      .head        (queue_head)
  );

  assign cmd.valid   = ready_q && (queue_count != '0);
  assign cmd.command = queue_head;

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  logic [IRQ_CAUSES-1:0] irq_events;
  logic [IRQ_CAUSES-1:0] irq_clear;

  always_comb begin
    irq_events = '0;
    irq_events[IRQ_LOAD_DONE] = load_good;
    irq_events[IRQ_IMAGE_DONE] = cmd.done;
    irq_events[IRQ_CONFIG_ERROR] = config_error;
    irq_events[IRQ_LENGTH_ERROR] = load.length_error;
    irq_events[IRQ_IMAGE_ERROR]    = cmd_refused || cmd_dropped
        || (error_flush && ((queue_count != '0) || push));
    irq_events[IRQ_NOISE_ZERO] = load_good && load.noise_zero;
    irq_events[IRQ_NOISE_FALLBACK] = load_good && load.noise_fallback;
  end

  assign irq_clear = (write_ok && is_irq_status) ? pwdata[IRQ_CAUSES-1:0] : '0;

  // A new event wins over a W1C write of the same bit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      if (write_ok && is_irq_enable) begin
        irq_enable_q <= pwdata[IRQ_CAUSES-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // The interrupt controller samples irq on a clock of its own, so irq comes
  // from one flop and cannot pulse while two registers change. The flop holds
  // its value in the first reset cycle, so it is gated low for the whole reset.
  assign irq = irq_q && rst_n;

endmodule
