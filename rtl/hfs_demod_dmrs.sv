// ----------------------------------------------------------------------------
// hfs_demod_dmrs.sv : PDCCH DMRS pilot sign generator
// ----------------------------------------------------------------------------

module hfs_demod_dmrs
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hfs_demod_cfg_if.unit  cfg,
    hfs_demod_dmrs_if.dmrs dmrs
);

  localparam int GOLD_W = 31;
  localparam int GOLD_OFFSET = 1600;
  localparam logic [3:0] X1_TAPS = 4'b1001;
  localparam logic [3:0] X2_TAPS = 4'b1111;

  localparam int PRODUCT_W = 14;
  localparam int PATTERN_W = 2 * RB_PILOTS;
  localparam int OFFSET_W = 9;
  localparam int GROUP_RB_W = 3;

  // Jumps in RBs of the sequence, six bits each
  localparam int FEW_GROUPS = 3;
  localparam int MANY_GROUPS = 9;
  localparam int STRIDES = 4;
  localparam int STRIDE_RBS[STRIDES] = '{
      1,
      RBS_PER_GROUP,
      FEW_GROUPS * RBS_PER_GROUP,
      MANY_GROUPS * RBS_PER_GROUP
  };

  typedef enum logic [2:0] {
    STEP_HOLD,
    STEP_RB,
    STEP_GROUP,
    STEP_FEW_GROUPS,
    STEP_MANY_GROUPS
  } step_e;

  typedef enum logic [1:0] {
    IDLE,
    PRODUCT,
    SEED,
    RUN
  } dmrs_state_e;

  // ==========================================================================
  // Control
  // ==========================================================================

  dmrs_state_e                  state_q;
  logic        [  OFFSET_W-1:0] offset_q;
  logic        [  OFFSET_W-1:0] offset_next;
  logic        [MAX_GROUPS-1:0] groups_q;
  logic        [MAX_GROUPS-1:0] groups_next;
  step_e                        jump_q;
  logic                         jump_offset_q;
  logic                         done_q;
  logic        [GROUP_RB_W-1:0] group_rb_q;
  logic        [      RB_W-1:0] rb_q;
  logic        [  SYMBOL_W-1:0] symbol_q;
  logic                         symbol_last;
  logic                         slot_free;
  logic                         emit;
  step_e                        step;

  logic        [ PATTERN_W-1:0] pattern;
  logic        [    GOLD_W-1:0] x1_q;
  logic        [    GOLD_W-1:0] x2_q          [MAX_SYMBOLS];
  logic        [    GOLD_W-1:0] x2_seed;

  assign symbol_last = symbol_q == SYMBOL_W'(cfg.cfg.duration - 2'd1);
  assign slot_free   = ~dmrs.valid | dmrs.ready;

  // The CRB offset comes first, then the clear groups ahead of the next set
  // one. Both are judged a cycle early, so the jump select comes from flops.
  function automatic step_e jump_for(input logic [OFFSET_W-1:0] offset,
                                     input logic [MAX_GROUPS-1:0] groups);
    if (offset >= OFFSET_W'(STRIDE_RBS[3])) begin
      return STEP_MANY_GROUPS;
    end else if (offset >= OFFSET_W'(STRIDE_RBS[2])) begin
      return STEP_FEW_GROUPS;
    end else if (offset >= OFFSET_W'(STRIDE_RBS[1])) begin
      return STEP_GROUP;
    end else if (offset != '0) begin
      return STEP_RB;
    end else if (groups == '0 || groups[0]) begin
      return STEP_HOLD;
    end else if (groups[MANY_GROUPS-1:0] == '0) begin
      return STEP_MANY_GROUPS;
    end else if (groups[FEW_GROUPS-1:0] == '0) begin
      return STEP_FEW_GROUPS;
    end
    return STEP_GROUP;
  endfunction

  always_comb begin
    step = STEP_HOLD;
    emit = 1'b0;
    if (state_q == RUN) begin
      step = jump_q;
      if (jump_q == STEP_HOLD && !done_q && slot_free) begin
        emit = 1'b1;
        step = symbol_last ? STEP_RB : STEP_HOLD;
      end
    end
  end

  // Offset and group map after this cycle
  always_comb begin
    offset_next = offset_q;
    groups_next = groups_q;
    if (cfg.start) begin
      offset_next = cfg.cfg.crb_offset;
      groups_next = cfg.cfg.groups;
    end else if (state_q == RUN && jump_q != STEP_HOLD) begin
      unique case (jump_q)
        STEP_MANY_GROUPS: begin
          offset_next = jump_offset_q ? offset_q - OFFSET_W'(STRIDE_RBS[3]) : offset_q;
          groups_next = jump_offset_q ? groups_q : groups_q >> MANY_GROUPS;
        end
        STEP_FEW_GROUPS: begin
          offset_next = jump_offset_q ? offset_q - OFFSET_W'(STRIDE_RBS[2]) : offset_q;
          groups_next = jump_offset_q ? groups_q : groups_q >> FEW_GROUPS;
        end
        STEP_GROUP: begin
          offset_next = jump_offset_q ? offset_q - OFFSET_W'(STRIDE_RBS[1]) : offset_q;
          groups_next = jump_offset_q ? groups_q : groups_q >> 1;
        end
        STEP_RB: offset_next = offset_q - 1'b1;
        default: ;
      endcase
    end else if (emit && symbol_last && group_rb_q == GROUP_RB_W'(RBS_PER_GROUP - 1)) begin
      groups_next = groups_q >> 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_q      <= '0;
      groups_q      <= '0;
      jump_q        <= STEP_HOLD;
      jump_offset_q <= 1'b0;
      done_q        <= 1'b1;
    end else begin
      offset_q      <= offset_next;
      groups_q      <= groups_next;
      jump_q        <= jump_for(offset_next, groups_next);
      jump_offset_q <= offset_next != '0;
      done_q        <= offset_next == '0 && groups_next == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= IDLE;
      group_rb_q <= '0;
      rb_q       <= '0;
      symbol_q   <= '0;
    end else if (cfg.start) begin
      state_q    <= PRODUCT;
      group_rb_q <= '0;
      rb_q       <= '0;
      symbol_q   <= '0;
    end else if (cfg.cancel) begin
      state_q <= IDLE;
    end else begin
      unique case (state_q)
        PRODUCT: state_q <= SEED;

        // The symbol counter walks the generators while they are seeded
        SEED: begin
          if (symbol_last) begin
            state_q  <= RUN;
            symbol_q <= '0;
          end else begin
            symbol_q <= symbol_q + 1'b1;
          end
        end

        RUN: begin
          if (done_q) begin
            state_q <= IDLE;
          end
          if (emit) begin
            if (symbol_last) begin
              symbol_q   <= '0;
              rb_q       <= rb_q + 1'b1;
              group_rb_q <= group_rb_q == GROUP_RB_W'(RBS_PER_GROUP - 1) ? '0 : group_rb_q + 1'b1;
            end else begin
              symbol_q <= symbol_q + 1'b1;
            end
          end
        end

        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Scrambling seeds
  // ==========================================================================
  // c_init keeps the low 14 bits of (N_symb n_s + s + 1)(2 N_ID + 1) above
  // 2 N_ID, and the next symbol adds 2 N_ID + 1 to that product.

  logic [PRODUCT_W-1:0] slot_symbols;
  logic [PRODUCT_W-1:0] symbol_count_q;
  logic [PRODUCT_W-1:0] id_factor;
  logic [PRODUCT_W-1:0] product_q;
  logic [   GOLD_W-1:0] c_init;

  always_comb begin
    if (cfg.cfg.extended_cp) begin
      slot_symbols = (PRODUCT_W'(cfg.cfg.slot) << 3) + (PRODUCT_W'(cfg.cfg.slot) << 2);
    end else begin
      slot_symbols = (PRODUCT_W'(cfg.cfg.slot) << 4) - (PRODUCT_W'(cfg.cfg.slot) << 1);
    end
  end

  assign id_factor = {cfg.cfg.dmrs_id[PRODUCT_W-2:0], 1'b1};
  assign c_init    = {product_q, cfg.cfg.dmrs_id, 1'b0};

  always_ff @(posedge clk) begin
    if (cfg.start) begin
      symbol_count_q <= slot_symbols + PRODUCT_W'(cfg.cfg.first_symbol) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == PRODUCT) begin
      product_q <= symbol_count_q * id_factor;
    end else if (state_q == SEED) begin
      product_q <= product_q + id_factor;
    end
  end

  hfs_demod_gold_jump #(
      .STEPS(GOLD_OFFSET),
      .TAPS (X2_TAPS)
  ) u_x2_seed (
      .state (c_init),
      .jumped(x2_seed)
  );

  // ==========================================================================
  // Generators
  // ==========================================================================

  // x1 at sequence bit 1600, from x1(0) = 1 and x1(1) to x1(30) = 0
  function automatic logic [GOLD_W-1:0] x1_start();
    logic [GOLD_W-1:0] state;
    state = GOLD_W'(1);
    for (int position = 0; position < GOLD_OFFSET; position++) begin
      state = {state[0] ^ state[3], state[GOLD_W-1:1]};
    end
    return state;
  endfunction

  localparam logic [GOLD_W-1:0] X1_SEED = x1_start();

  // One x1 register serves every symbol, because x1 does not depend on
  // c_init. Every register takes the same jump in a cycle.

  logic [GOLD_W-1:0] x1_jumped[STRIDES];
  logic [GOLD_W-1:0] x2_jumped[MAX_SYMBOLS][STRIDES];

  for (genvar stride = 0; stride < STRIDES; stride++) begin : g_stride
    hfs_demod_gold_jump #(
        .STEPS(PATTERN_W * STRIDE_RBS[stride]),
        .TAPS (X1_TAPS)
    ) u_x1_jump (
        .state (x1_q),
        .jumped(x1_jumped[stride])
    );

    for (genvar symbol = 0; symbol < MAX_SYMBOLS; symbol++) begin : g_symbol
      hfs_demod_gold_jump #(
          .STEPS(PATTERN_W * STRIDE_RBS[stride]),
          .TAPS (X2_TAPS)
      ) u_x2_jump (
          .state (x2_q[symbol]),
          .jumped(x2_jumped[symbol][stride])
      );
    end
  end

  function automatic logic [GOLD_W-1:0] select_jump(
      input step_e choice, input logic [GOLD_W-1:0] held, input logic [GOLD_W-1:0] jumped[STRIDES]);
    unique case (choice)
      STEP_RB:          return jumped[0];
      STEP_GROUP:       return jumped[1];
      STEP_FEW_GROUPS:  return jumped[2];
      STEP_MANY_GROUPS: return jumped[3];
      default:          return held;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (cfg.start) begin
      x1_q <= X1_SEED;
    end else begin
      x1_q <= select_jump(step, x1_q, x1_jumped);
    end
  end

  for (genvar symbol = 0; symbol < MAX_SYMBOLS; symbol++) begin : g_x2
    always_ff @(posedge clk) begin
      if (state_q == SEED && symbol_q == SYMBOL_W'(symbol)) begin
        x2_q[symbol] <= x2_seed;
      end else begin
        x2_q[symbol] <= select_jump(step, x2_q[symbol], x2_jumped[symbol]);
      end
    end
  end

  // ==========================================================================
  // Pattern output
  // ==========================================================================
  // State bit i of both registers is sequence bit 6 c(n) + i, so the low six
  // bits are the pattern of the RB, pilot k' in bits 2k'+1:2k'.

  assign pattern = x1_q[PATTERN_W-1:0] ^ x2_q[symbol_q][PATTERN_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start || cfg.cancel) begin
      dmrs.valid <= 1'b0;
    end else if (emit) begin
      dmrs.valid <= 1'b1;
    end else if (dmrs.ready) begin
      dmrs.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      dmrs.bits   <= pattern;
      dmrs.rb     <= rb_q;
      dmrs.symbol <= symbol_q;
    end
  end

endmodule
