// ----------------------------------------------------------------------------
// hfs_demod_estimator.sv : DMRS LS, time sums and pilot smoothing
// ----------------------------------------------------------------------------

module hfs_demod_estimator
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hfs_demod_cfg_if.unit        cfg,
    hfs_demod_pilot_if.estimator pilot,
    hfs_demod_dmrs_if.estimator  dmrs,
    hfs_demod_chan_if.estimator  chan,
    hfs_demod_resid_if.estimator resid
);

  localparam int SLOTS = 3;
  localparam int SLOT_W = 2;
  localparam int WINDOW_MAX = 5;
  localparam int ENTRY_W = 3;
  localparam int COUNT_W = 4;
  localparam int PRODUCT_W = WSUM_W + RECIP_W;
  localparam int GROUP_POS_W = 3;

  // Pilot steps of one antenna within an RB
  typedef enum logic [1:0] {
    STEP_P0   = 2'd0,
    STEP_P1   = 2'd1,
    STEP_P2   = 2'd2,
    STEP_NEXT = 2'd3
  } step_e;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  logic [ SYMBOL_W-1:0] duration;
  logic [ANTENNA_W-1:0] last_antenna;
  logic [          1:0] half_window;
  logic [     RB_W-1:0] n_rb;
  logic [          2:0] bundle_rbs;
  logic [          2:0] bundle_size;

  assign duration     = cfg.cfg.duration;
  assign last_antenna = ANTENNA_W'(cfg.cfg.antennas - 3'd1);
  assign half_window  = cfg.cfg.window[2:1];
  assign n_rb         = cfg.size.n_rb;
  assign bundle_size  = cfg.cfg.interleaved ? cfg.cfg.bundle_size : 3'd6;

  // RBs of one REG bundle, L_b / D
  always_comb begin
    unique case ({
      bundle_size, duration
    })
      {3'd6, 2'd1} : bundle_rbs = 3'd6;
      {3'd6, 2'd2} : bundle_rbs = 3'd3;
      {3'd6, 2'd3} : bundle_rbs = 3'd2;
      {3'd2, 2'd1} : bundle_rbs = 3'd2;
      default:       bundle_rbs = 3'd1;
    endcase
  end

  // ==========================================================================
  // Load state
  // ==========================================================================

  logic active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (cfg.cancel) begin
      active <= 1'b0;
    end else if (cfg.start) begin
      active <= 1'b1;
    end
  end

  // ==========================================================================
  // Pilot intake and LS estimate
  // ==========================================================================

  logic [RB_W-1:0] step_rb;
  logic [ANTENNA_W-1:0] step_antenna;
  step_e step;

  logic ls_valid;
  logic accept;
  logic last_of_symbol;
  logic pilot_free;
  logic [RB_W:0] issue_ahead;
  logic sign_a;
  logic sign_b;
  logic signed [LS_W-1:0] re_i;
  logic signed [LS_W-1:0] re_q;
  logic signed [LS_W-1:0] term_a_i;
  logic signed [LS_W-1:0] term_a_q;
  logic signed [LS_W-1:0] term_b_i;
  logic signed [LS_W-1:0] term_b_q;

  // A pilot of RB m lands in the slot of RB m-3, whose last reader is the
  // P1 step of RB m-2, so pilot 2 waits until that step has been issued.
  assign issue_ahead = {1'b0, step_rb} + (RB_W + 1)'(2);

  always_comb begin
    if (issue_ahead > {1'b0, pilot.rb}) begin
      pilot_free = 1'b1;
    end else if (issue_ahead == {1'b0, pilot.rb}) begin
      pilot_free = (pilot.pilot != 2'd2) || (step_antenna > pilot.antenna)
          || (step_antenna == pilot.antenna && step > STEP_P1);
    end else begin
      pilot_free = 1'b0;
    end
  end

  // Pilots sit on even beats, so taking one at most every other cycle costs
  // nothing and lets the noise unit square both parts on one multiplier.
  assign last_of_symbol = (pilot.antenna == last_antenna) && (pilot.pilot == 2'd2);
  assign pilot.ready    = active & ~ls_valid & dmrs.valid & pilot_free;
  assign accept         = pilot.valid & pilot.ready;
  assign dmrs.ready     = accept & last_of_symbol;

  assign sign_a         = dmrs.bits[{pilot.pilot, 1'b0}];
  assign sign_b         = dmrs.bits[{pilot.pilot, 1'b1}];
  assign re_i           = LS_W'(pilot.re.i);
  assign re_q           = LS_W'(pilot.re.q);
  assign term_a_i       = sign_a ? -re_i : re_i;
  assign term_a_q       = sign_a ? -re_q : re_q;
  assign term_b_i       = sign_b ? -re_i : re_i;
  assign term_b_q       = sign_b ? -re_q : re_q;

  logic signed [     LS_W-1:0] ls_i;
  logic signed [     LS_W-1:0] ls_q;
  logic        [   SLOT_W-1:0] ls_slot;
  logic        [ANTENNA_W-1:0] ls_antenna;
  logic        [          1:0] ls_pilot;
  logic                        ls_first;
  logic                        ls_complete;
  logic        [   SLOT_W-1:0] fill_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ls_valid    <= 1'b0;
      ls_complete <= 1'b0;
      fill_slot   <= '0;
    end else if (cfg.start || cfg.cancel) begin
      ls_valid    <= 1'b0;
      ls_complete <= 1'b0;
      fill_slot   <= '0;
    end else begin
      ls_valid    <= accept;
      ls_complete <= accept && last_of_symbol && pilot.symbol == duration - 2'd1;
      if (accept && last_of_symbol && pilot.symbol == duration - 2'd1) begin
        fill_slot <= (fill_slot == SLOT_W'(SLOTS - 1)) ? '0 : fill_slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      ls_i       <= term_a_i + term_b_q;
      ls_q       <= term_a_q - term_b_i;
      ls_slot    <= fill_slot;
      ls_antenna <= pilot.antenna;
      ls_pilot   <= pilot.pilot;
      ls_first   <= pilot.symbol == '0;
    end
  end

  // Received pilots for the noise energy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resid.received <= 1'b0;
    end else begin
      resid.received <= accept & ~cfg.start & ~cfg.cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      resid.received_re <= pilot.re;
    end
  end

  // ==========================================================================
  // Time sums of three RBs
  // ==========================================================================

  logic signed [TSUM_W-1:0] tsum_i[SLOTS][MAX_ANTENNAS][RB_PILOTS];
  logic signed [TSUM_W-1:0] tsum_q[SLOTS][MAX_ANTENNAS][RB_PILOTS];
  logic [RB_W-1:0] filled;

  always_ff @(posedge clk) begin
    if (ls_valid) begin
      if (ls_first) begin
        tsum_i[ls_slot][ls_antenna][ls_pilot] <= TSUM_W'(ls_i);
        tsum_q[ls_slot][ls_antenna][ls_pilot] <= TSUM_W'(ls_q);
      end else begin
        tsum_i[ls_slot][ls_antenna][ls_pilot] <= tsum_i[ls_slot][ls_antenna][ls_pilot]
            + TSUM_W'(ls_i);
        tsum_q[ls_slot][ls_antenna][ls_pilot] <= tsum_q[ls_slot][ls_antenna][ls_pilot]
            + TSUM_W'(ls_q);
      end
    end
  end

  // RBs whose time sums are complete
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= '0;
    end else if (cfg.start) begin
      filled <= '0;
    end else if (ls_complete) begin
      filled <= filled + 1'b1;
    end
  end

  // ==========================================================================
  // Region walker
  // ==========================================================================

  logic [GROUP_W-1:0] group;
  logic [GROUP_W-1:0] next_group;
  logic [GROUP_W-1:0] first_group;
  logic [GROUP_POS_W-1:0] group_pos;
  logic [2:0] bundle_pos;
  logic contiguous;
  logic lowest;
  logic highest;
  logic highest_next;
  logic advance_rb;

  // Lowest set group above the present one
  always_comb begin
    next_group  = '0;
    first_group = '0;
    for (int index = MAX_GROUPS - 1; index >= 0; index--) begin
      if (cfg.cfg.groups[index] && GROUP_W'(index) > group) begin
        next_group = GROUP_W'(index);
      end
      if (cfg.cfg.groups[index]) begin
        first_group = GROUP_W'(index);
      end
    end
  end

  assign contiguous = (next_group == group + 1'b1);

  always_comb begin
    if (cfg.cfg.precoder_all) begin
      highest      = (group_pos == GROUP_POS_W'(RBS_PER_GROUP - 1)) && !contiguous;
      highest_next = (group_pos == GROUP_POS_W'(RBS_PER_GROUP - 2)) && !contiguous;
    end else begin
      highest      = (bundle_pos == bundle_rbs - 3'd1);
      highest_next = (bundle_rbs == 3'd1) || (bundle_pos == bundle_rbs - 3'd2);
    end
    if (step_rb == n_rb - 1'b1) begin
      highest = 1'b1;
    end
    if (step_rb + 1'b1 == n_rb - 1'b1) begin
      highest_next = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lowest     <= 1'b1;
      group      <= '0;
      group_pos  <= '0;
      bundle_pos <= '0;
    end else if (cfg.start) begin
      lowest     <= 1'b1;
      group      <= first_group;
      group_pos  <= '0;
      bundle_pos <= '0;
    end else if (advance_rb) begin
      lowest     <= highest;
      bundle_pos <= (bundle_pos == bundle_rbs - 3'd1) ? '0 : bundle_pos + 1'b1;
      if (group_pos == GROUP_POS_W'(RBS_PER_GROUP - 1)) begin
        group_pos <= '0;
        group     <= next_group;
      end else begin
        group_pos <= group_pos + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Smoothing steps
  // ==========================================================================
  // RB s takes steps P1, P2 and P0 of RB s+1 for every antenna. Its pilots
  // need the time sums of RBs s-1 to s+1 and the combiner's release of RB
  // s-2, whose pilot entries they overwrite. P0 of RB 0 needs RB 0 alone and
  // goes first for every antenna, in a prologue that runs while RB 1
  // arrives. A step takes two cycles, the in-phase part and then the
  // quadrature part, which still keeps up with the input at one symbol.

  logic [RB_W-1:0] released_rbs;
  logic [SLOT_W-1:0] slot_rb;
  logic [ENTRY_W-1:0] entry_rb;
  logic sums_ready;
  logic entries_free;
  logic issue;
  logic issue_q;
  logic prologue;
  step_e last_step;
  logic last_of_rb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_rbs <= '0;
    end else if (cfg.start) begin
      released_rbs <= '0;
    end else if (chan.rb_release) begin
      released_rbs <= released_rbs + 1'b1;
    end
  end

  assign sums_ready   = prologue ? (filled != '0)
      : ({1'b0, filled} >= issue_ahead) || (filled == n_rb);
  assign entries_free = ({1'b0, released_rbs} + 1'b1) >= {1'b0, step_rb};
  assign issue = active & ~issue_q & (step_rb < n_rb) & sums_ready & entries_free;

  assign last_step = (step_rb == n_rb - 1'b1) ? STEP_P2 : STEP_NEXT;
  assign last_of_rb = !prologue && (step == last_step) && (step_antenna == last_antenna);
  assign advance_rb = issue_q & last_of_rb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= issue & ~cfg.start & ~cfg.cancel;
    end
  end

  // The step moves on after its quadrature part
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_rb      <= '0;
      step_antenna <= '0;
      step         <= STEP_P0;
      prologue     <= 1'b1;
      slot_rb      <= '0;
      entry_rb     <= '0;
    end else if (cfg.start) begin
      step_rb      <= '0;
      step_antenna <= '0;
      step         <= STEP_P0;
      prologue     <= 1'b1;
      slot_rb      <= '0;
      entry_rb     <= '0;
    end else if (issue_q) begin
      if (prologue) begin
        if (step_antenna != last_antenna) begin
          step_antenna <= step_antenna + 1'b1;
        end else begin
          step_antenna <= '0;
          step    <= STEP_P1;
          prologue   <= 1'b0;
        end
      end else if (step != last_step) begin
        step <= step_e'(step + 2'd1);
      end else if (step_antenna != last_antenna) begin
        step_antenna <= step_antenna + 1'b1;
        step    <= STEP_P1;
      end else begin
        step_rb      <= step_rb + 1'b1;
        step_antenna <= '0;
        step         <= STEP_P1;
        slot_rb      <= (slot_rb == SLOT_W'(SLOTS - 1)) ? '0 : slot_rb + 1'b1;
        entry_rb     <= entry_rb + ENTRY_W'(RB_PILOTS);
      end
    end
  end

  // ==========================================================================
  // Window selection
  // ==========================================================================

  logic [1:0] target_pilot;
  logic target_lowest;
  logic target_highest;
  logic [SLOT_W-1:0] target_slot;
  logic [SLOT_W-1:0] slot_below;
  logic [SLOT_W-1:0] slot_above;
  logic [WINDOW_MAX-1:0] included;
  logic [2:0] window_count;
  logic [COUNT_W-1:0] estimate_count;
  logic [RECIP_W-1:0] reciprocal;
  logic signed [TSUM_W-1:0] window[WINDOW_MAX];

  always_comb begin
    if (step == STEP_NEXT) begin
      target_pilot   = 2'd0;
      target_lowest  = highest;
      target_highest = highest_next;
      target_slot    = (slot_rb == SLOT_W'(SLOTS - 1)) ? '0 : slot_rb + 1'b1;
    end else begin
      target_pilot   = step;
      target_lowest  = lowest;
      target_highest = highest;
      target_slot    = slot_rb;
    end
    slot_below = (target_slot == '0) ? SLOT_W'(SLOTS - 1) : target_slot - 1'b1;
    slot_above = (target_slot == SLOT_W'(SLOTS - 1)) ? '0 : target_slot + 1'b1;
  end

  // One part of the step antenna's pilots, RB below to RB above
  logic signed [TSUM_W-1:0] line[3*RB_PILOTS];

  always_comb begin
    for (int pilot_index = 0; pilot_index < RB_PILOTS; pilot_index++) begin
      if (issue_q) begin
        line[pilot_index]             = tsum_q[slot_below][step_antenna][pilot_index];
        line[RB_PILOTS+pilot_index]   = tsum_q[target_slot][step_antenna][pilot_index];
        line[2*RB_PILOTS+pilot_index] = tsum_q[slot_above][step_antenna][pilot_index];
      end else begin
        line[pilot_index]             = tsum_i[slot_below][step_antenna][pilot_index];
        line[RB_PILOTS+pilot_index]   = tsum_i[target_slot][step_antenna][pilot_index];
        line[2*RB_PILOTS+pilot_index] = tsum_i[slot_above][step_antenna][pilot_index];
      end
    end
  end

  // Tap t sits at offset t - 2 from the target pilot
  always_comb begin
    window_count = '0;
    for (int tap = 0; tap < WINDOW_MAX; tap++) begin
      int position;
      int distance;
      position = int'(target_pilot) + tap - 2;
      distance = (tap < 2) ? 2 - tap : tap - 2;
      included[tap] = (distance <= int'(half_window)) && (position >= 0 || !target_lowest)
          && (position <= 2 || !target_highest);
      window[tap] = included[tap] ? line[position+RB_PILOTS] : '0;
      window_count = window_count + 3'(included[tap]);
    end
    estimate_count = COUNT_W'(window_count) * COUNT_W'(duration);
  end

  // Reciprocals R(n) = 65536 / n rounded
  always_comb begin
    unique case (estimate_count)
      4'd1:    reciprocal = 17'd65536;
      4'd2:    reciprocal = 17'd32768;
      4'd3:    reciprocal = 17'd21845;
      4'd4:    reciprocal = 17'd16384;
      4'd5:    reciprocal = 17'd13107;
      4'd6:    reciprocal = 17'd10923;
      4'd8:    reciprocal = 17'd8192;
      4'd9:    reciprocal = 17'd7282;
      4'd10:   reciprocal = 17'd6554;
      4'd12:   reciprocal = 17'd5461;
      4'd15:   reciprocal = 17'd4369;
      default: reciprocal = '0;
    endcase
  end

  // ==========================================================================
  // Smoothing pipeline
  // ==========================================================================
  // Each step goes down the pipeline as two parts on consecutive cycles.

  logic beat;

  assign beat = issue | issue_q;

  // Window sum
  logic sum_valid;
  logic sum_part;
  logic signed [WSUM_W-1:0] sum;
  logic signed [TSUM_W-1:0] sum_own;
  logic [RECIP_W-1:0] sum_reciprocal;
  logic [COUNT_W-1:0] sum_count;
  logic [ANTENNA_W-1:0] sum_antenna;
  logic [ENTRY_W-1:0] sum_entry;
  logic sum_rb_last;
  logic sum_load_last;
  logic sum_lowest;
  logic sum_highest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= beat & ~cfg.start & ~cfg.cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      sum <= WSUM_W'(window[0]) + WSUM_W'(window[1]) + WSUM_W'(window[2])
          + WSUM_W'(window[3]) + WSUM_W'(window[4]);
      sum_part <= issue_q;
      sum_own <= window[2];
      sum_reciprocal <= reciprocal;
      sum_count <= estimate_count;
      sum_antenna <= step_antenna;
      sum_entry <= entry_rb + ((step == STEP_NEXT) ? ENTRY_W'(RB_PILOTS) : ENTRY_W'(step));
      sum_rb_last <= issue_q && last_of_rb;
      sum_load_last <= issue_q && last_of_rb && (step_rb == n_rb - 1'b1);
      sum_lowest <= lowest;
      sum_highest <= highest;
    end
  end

  // Reciprocal product and rounding
  logic signed [PRODUCT_W-1:0] product;
  logic signed [HEST_W-1:0] smoothed;
  logic outgoing;

  assign product  = sum * $signed({1'b0, sum_reciprocal});
  assign smoothed = HEST_W'((product + PRODUCT_W'(1 << (RECIP_SHIFT - 1))) >>> RECIP_SHIFT);
  assign outgoing = sum_valid & ~cfg.start & ~cfg.cancel;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan.write          <= 1'b0;
      chan.rb_ready       <= 1'b0;
      resid.smoothed      <= 1'b0;
      resid.smoothed_last <= 1'b0;
    end else begin
      chan.write          <= outgoing;
      chan.rb_ready       <= outgoing & sum_rb_last;
      resid.smoothed      <= outgoing;
      resid.smoothed_last <= outgoing & sum_load_last;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      chan.write_part      <= sum_part;
      chan.write_antenna   <= sum_antenna;
      chan.write_entry     <= sum_entry;
      chan.write_value     <= smoothed;
      chan.rb_lowest       <= sum_lowest;
      chan.rb_highest      <= sum_highest;
      resid.smoothed_part  <= sum_part;
      resid.smoothed_value <= smoothed;
      resid.smoothed_tsum  <= sum_own;
      resid.smoothed_count <= sum_count;
    end
  end

endmodule
