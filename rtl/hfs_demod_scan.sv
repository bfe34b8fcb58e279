// ----------------------------------------------------------------------------
// hfs_demod_scan.sv : candidate, symbol and bundle scan with store reads
// ----------------------------------------------------------------------------

module hfs_demod_scan
  import hfs_demod_pkg::*;
#(
    parameter  int ITEM_DEPTH = 5,
    localparam int OWNER_W    = $clog2(MAX_CCE),
    localparam int CREDIT_W   = $clog2(ITEM_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Image start and shadow sizes
    input logic                   start,
    input logic [LEVEL_LOG_W-1:0] level_log2,
    input logic [      CCE_W-1:0] n_cce,
    input logic [            1:0] duration,
    input logic [            2:0] bundle_size,

    // Owner table match
    output logic [    OWNER_W-1:0] first_cce,
    output logic [    OWNER_W-1:0] cce_mask,
    input  logic [MAX_BUNDLES-1:0] members,

    // Store reads, one per REG, never in two cycles in a row
    output logic                   read,
    output logic [STORE_ROW_W-1:0] read_row,
    output logic                   read_first,
    output logic                   read_last,

    // Half-REG items leaving the LLR FIFO
    input logic item_taken
);

  localparam int RB_COUNT_W = 3;
  localparam int PASS_W = 6;

  // ==========================================================================
  // Image setup
  // ==========================================================================

  logic [LEVEL_LOG_W-1:0] level_log2_q;
  logic                   setup_q;
  logic [    OWNER_W-1:0] candidates_left_q;
  logic [      CCE_W-1:0] candidate_count;

  // The queue head moves on after the take, so only the latched level is
  // used from the setup cycle on
  assign candidate_count = n_cce >> level_log2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_log2_q <= '0;
      setup_q      <= 1'b0;
    end else begin
      if (start) begin
        level_log2_q <= level_log2;
      end
      setup_q <= start && ((n_cce >> level_log2) != '0);
    end
  end

  assign cce_mask = OWNER_W'({OWNER_W{1'b1}} << level_log2_q);

  // ==========================================================================
  // Bundle sets
  // ==========================================================================
  // remaining_q is the part of the present symbol pass not yet taken. A pass
  // reloads from the owner table match, which looks at the next candidate
  // during the last pass of one, so candidate and symbol changes cost no
  // cycle. Every pass holds 6L / L_b bundles, so a counter ends it and the
  // 96-bit set never needs an OR tree in its own update loop.

  logic [MAX_BUNDLES-1:0] remaining_q;
  logic                   scanning_q;
  logic [            1:0] symbol_q;
  logic                   candidate_start_q;
  logic [    OWNER_W-1:0] first_cce_q;
  logic [    OWNER_W-1:0] next_cce_q;
  logic [     PASS_W-1:0] pass_last_q;
  logic [     PASS_W-1:0] bundle_count_q;
  logic [     PASS_W-1:0] cce_bundles;

  logic [MAX_BUNDLES-1:0] below;
  logic [MAX_BUNDLES-1:0] lowest;
  logic [MAX_BUNDLES-1:0] remaining_after;
  logic [   BUNDLE_W-1:0] bundle;
  logic [    OWNER_W-1:0] level_step;
  logic                   pass_end;
  logic                   last_pass;
  logic                   image_end;
  logic                   advance;
  logic                   pick_free;

  assign lowest          = remaining_q & ~below;
  assign remaining_after = remaining_q & ~lowest;
  assign pass_end        = bundle_count_q == pass_last_q;
  assign last_pass       = symbol_q == duration - 1'b1;
  assign image_end       = pass_end && last_pass && (candidates_left_q == '0);
  assign advance         = scanning_q && pick_free;
  assign level_step      = OWNER_W'(1) << level_log2_q;
  assign first_cce       = scanning_q && last_pass ? next_cce_q : first_cce_q;

  // Prefix OR in log depth, so below[b] is set when any lower bit is
  always_comb begin
    logic [MAX_BUNDLES-1:0] prefix;
    prefix = remaining_q;
    for (int span = 1; span < MAX_BUNDLES; span = span * 2) begin
      prefix = prefix | (prefix << span);
    end
    below = prefix << 1;
  end

  // One-hot to index, one OR tree per index bit
  always_comb begin
    for (int k = 0; k < BUNDLE_W; k++) begin
      logic [MAX_BUNDLES-1:0] with_bit;
      for (int b = 0; b < MAX_BUNDLES; b++) begin
        with_bit[b] = ((b >> k) & 1) == 1;
      end
      bundle[k] = |(lowest & with_bit);
    end
  end

  always_comb begin
    case (bundle_size)
      3'd2:    cce_bundles = PASS_W'(3);
      3'd3:    cce_bundles = PASS_W'(2);
      default: cce_bundles = PASS_W'(1);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_last_q    <= '0;
      bundle_count_q <= '0;
    end else if (setup_q) begin
      pass_last_q    <= (cce_bundles << level_log2_q) - 1'b1;
      bundle_count_q <= '0;
    end else if (advance) begin
      bundle_count_q <= pass_end ? '0 : bundle_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scanning_q        <= 1'b0;
      remaining_q       <= '0;
      symbol_q          <= '0;
      candidate_start_q <= 1'b0;
      first_cce_q       <= '0;
      next_cce_q        <= '0;
      candidates_left_q <= '0;
    end else if (start) begin
      scanning_q  <= 1'b0;
      symbol_q    <= '0;
      first_cce_q <= '0;
    end else if (setup_q) begin
      scanning_q        <= 1'b1;
      remaining_q       <= members;
      candidate_start_q <= 1'b1;
      next_cce_q        <= level_step;
      candidates_left_q <= OWNER_W'(candidate_count - 1'b1);
    end else if (advance) begin
      candidate_start_q <= 1'b0;
      if (!pass_end) begin
        remaining_q <= remaining_after;
      end else if (!last_pass) begin
        remaining_q <= members;
        symbol_q    <= symbol_q + 1'b1;
      end else if (candidates_left_q != '0) begin
        remaining_q       <= members;
        symbol_q          <= '0;
        candidate_start_q <= 1'b1;
        first_cce_q       <= next_cce_q;
        next_cce_q        <= next_cce_q + level_step;
        candidates_left_q <= candidates_left_q - 1'b1;
      end else begin
        scanning_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Bundle to REG
  // ==========================================================================
  // Bundle b at symbol l covers REGs b L_b + l + j D for j below L_b / D.

  logic [STORE_ROW_W-1:0] bundle_base;
  logic [ RB_COUNT_W-1:0] rbs_last;

  always_comb begin
    case (bundle_size)
      3'd2:    bundle_base = STORE_ROW_W'({bundle, 1'b0});
      3'd3:    bundle_base = STORE_ROW_W'({bundle, 1'b0}) + STORE_ROW_W'(bundle);
      default: bundle_base = STORE_ROW_W'({bundle, 2'b0}) + STORE_ROW_W'({bundle, 1'b0});
    endcase
  end

  always_comb begin
    case ({
      bundle_size, duration
    })
      {3'd6, 2'd1} : rbs_last = RB_COUNT_W'(5);
      {3'd6, 2'd2} : rbs_last = RB_COUNT_W'(2);
      {3'd6, 2'd3} : rbs_last = RB_COUNT_W'(1);
      {3'd2, 2'd1} : rbs_last = RB_COUNT_W'(1);
      default:       rbs_last = RB_COUNT_W'(0);
    endcase
  end

  // ==========================================================================
  // Read issue
  // ==========================================================================
  // A read needs room for both of its items in the LLR FIFO, counting every
  // item already issued and not yet taken by the packer.

  logic                   pick_valid_q;
  logic [STORE_ROW_W-1:0] pick_row_q;
  logic [ RB_COUNT_W-1:0] pick_rbs_left_q;
  logic                   pick_first_q;
  logic                   pick_last_q;
  logic                   read_before_q;
  logic [   CREDIT_W-1:0] outstanding_q;
  logic                   room;

  assign room       = outstanding_q <= CREDIT_W'(ITEM_DEPTH - 2);
  // Gated in reset, so the store sees no access with an unknown row
  assign read       = rst_n && pick_valid_q && !read_before_q && room;
  assign read_row   = pick_row_q;
  assign pick_free  = !pick_valid_q || (read && (pick_rbs_left_q == '0));

  assign read_first = read && pick_first_q;
  assign read_last  = read && pick_last_q && (pick_rbs_left_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q    <= 1'b0;
      pick_row_q      <= '0;
      pick_rbs_left_q <= '0;
      pick_first_q    <= 1'b0;
      pick_last_q     <= 1'b0;
    end else if (advance) begin
      pick_valid_q    <= 1'b1;
      pick_row_q      <= bundle_base + STORE_ROW_W'(symbol_q);
      pick_rbs_left_q <= rbs_last;
      pick_first_q    <= candidate_start_q;
      pick_last_q     <= image_end;
    end else if (read) begin
      if (pick_rbs_left_q == '0) begin
        pick_valid_q <= 1'b0;
      end else begin
        pick_row_q      <= pick_row_q + STORE_ROW_W'(duration);
        pick_rbs_left_q <= pick_rbs_left_q - 1'b1;
        pick_first_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_before_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      read_before_q <= read;
      outstanding_q <= outstanding_q + (read ? CREDIT_W'(2) : '0) - CREDIT_W'(item_taken);
    end
  end

endmodule
