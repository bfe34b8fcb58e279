// ----------------------------------------------------------------------------
// hfs_demod_combiner.sv : interpolation, MRC and block-float REG store
// ----------------------------------------------------------------------------

module hfs_demod_combiner
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hfs_demod_cfg_if.unit       cfg,
    hfs_demod_ring_if.combiner  ring,
    hfs_demod_store_if.combiner store,
    hfs_demod_chan_if.combiner  chan,
    hfs_demod_resid_if.combiner resid
);

  localparam int ENTRIES = 8;
  localparam int ENTRY_W = 3;
  localparam int ROW_RES = 3;
  localparam int ROW_PARTS = 2 * ROW_RES;
  localparam int REG_ROWS = 3;
  localparam int FLAG_DEPTH = 4;
  localparam int INTERP_W = HEST_W + 3;
  localparam int SUM_A_W = HEST_W + 1;
  localparam int SUM_B_W = RE_W + 1;
  localparam int TERM_W = SUM_A_W + RE_W;
  localparam int MAG_W = 6;
  localparam int EXP_MAX = 15;
  localparam int BEATS_W = 5;
  localparam int ROWS_W = 6;
  localparam int RB_BEATS_W = 7;
  localparam int RELEASE_LEAD = 2;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  logic [ SYMBOL_W-1:0] last_symbol;
  logic [ANTENNA_W-1:0] last_antenna;
  logic [     RB_W-1:0] n_rb;
  logic [  BEATS_W-1:0] reg_beats;

  assign last_symbol  = cfg.cfg.duration - 2'd1;
  assign last_antenna = ANTENNA_W'(cfg.cfg.antennas - 3'd1);
  assign n_rb         = cfg.size.n_rb;
  assign reg_beats    = BEATS_W'(BEATS_PER_GROUP) * BEATS_W'(cfg.cfg.antennas);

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

  logic flush;

  assign flush = cfg.start | cfg.cancel;

  // ==========================================================================
  // Smoothed pilots and RB edges
  // ==========================================================================

  hest_t pilots[MAX_ANTENNAS][ENTRIES];
  logic [FLAG_DEPTH-1:0] rb_lowest;
  logic [FLAG_DEPTH-1:0] rb_highest;
  logic [RB_W-1:0] estimated;

  always_ff @(posedge clk) begin
    if (chan.write && !chan.write_part) begin
      pilots[chan.write_antenna][chan.write_entry].i <= chan.write_value;
    end
    if (chan.write && chan.write_part) begin
      pilots[chan.write_antenna][chan.write_entry].q <= chan.write_value;
    end
    if (chan.rb_ready) begin
      rb_lowest[estimated[1:0]]  <= chan.rb_lowest;
      rb_highest[estimated[1:0]] <= chan.rb_highest;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      estimated <= '0;
    end else if (cfg.start) begin
      estimated <= '0;
    end else if (chan.rb_ready) begin
      estimated <= estimated + 1'b1;
    end
  end

  // ==========================================================================
  // Row issue
  // ==========================================================================
  // Rows go out symbol by symbol, then row by row, with the antennas
  // innermost, so one REG's three rows end on consecutive antenna runs. A row
  // takes two cycles, which matches the 1.5 data REs a cycle of the input.

  logic [RB_W-1:0] rb;
  logic [SYMBOL_W-1:0] symbol;
  logic [1:0] row;
  logic [ANTENNA_W-1:0] antenna;
  logic [RING_PTR_W-1:0] reg_base;
  logic [ENTRY_W-1:0] entry_rb;
  logic [RING_PTR_W-1:0] ring_filled;
  logic reg_written;
  logic issue;
  logic issue_hold;
  logic issue_reg_last;
  logic issue_rb_last;
  logic [ROWS_W-1:0] rb_rows;
  logic [ROWS_W-1:0] rows_left;
  logic [ROWS_W-1:0] release_row;
  logic [RING_PTR_W-1:0] rb_base;
  logic [RING_PTR_W-1:0] rb_filled;
  logic [RB_BEATS_W-1:0] rb_beats;
  logic rb_written;
  logic rb_released;
  logic release_now;

  // The intake is never more than 256 beats ahead of the oldest unreleased
  // beat, so a difference above 256 means the beats are not yet written.
  assign ring_filled = ring.written - reg_base;
  assign reg_written = (ring_filled <= RING_PTR_W'(RING_BEATS))
      && (ring_filled >= RING_PTR_W'(reg_beats));

  assign issue = active && !issue_hold && (rb < n_rb) && (estimated > rb) && reg_written;
  assign issue_reg_last = (row == 2'd2) && (antenna == last_antenna);
  assign issue_rb_last = issue_reg_last && (symbol == last_symbol);
  assign rb_rows = ROWS_W'(REG_ROWS) * ROWS_W'(cfg.cfg.duration) * ROWS_W'(cfg.cfg.antennas);
  assign release_row = (rb_rows > ROWS_W'(RELEASE_LEAD + 1)) ? ROWS_W'(RELEASE_LEAD + 1) : rb_rows;
  assign rb_beats = RB_BEATS_W'(reg_beats) * RB_BEATS_W'(cfg.cfg.duration);
  assign rb_filled = ring.written - rb_base;
  assign rb_written = (rb_filled <= RING_PTR_W'(RING_BEATS)) && (rb_filled >= RING_PTR_W'(rb_beats));
  assign release_now = issue && !rb_released
      && (issue_rb_last || (rows_left <= release_row && rb_written));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_hold <= 1'b0;
    end else begin
      issue_hold <= issue & ~flush;
    end
  end

  // A REG starts on an even beat, so its rows are whole ring rows
  assign ring.read = issue;
  assign ring.read_row = reg_base[RING_BEAT_ADDR_W-1:1] + RING_ROW_W'(row)
      + RING_ROW_W'(antenna) * RING_ROW_W'(BEATS_PER_GROUP / 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rb        <= '0;
      symbol    <= '0;
      row       <= '0;
      antenna   <= '0;
      reg_base  <= '0;
      entry_rb  <= '0;
      rows_left <= '0;
      rb_base   <= '0;
    end else if (cfg.start) begin
      rb        <= '0;
      symbol    <= '0;
      row       <= '0;
      antenna   <= '0;
      reg_base  <= '0;
      entry_rb  <= '0;
      rows_left <= rb_rows;
      rb_base   <= '0;
    end else if (issue) begin
      rows_left <= issue_rb_last ? rb_rows : rows_left - 1'b1;
      if (antenna != last_antenna) begin
        antenna <= antenna + 1'b1;
      end else begin
        antenna <= '0;
        if (row != 2'd2) begin
          row <= row + 1'b1;
        end else begin
          row      <= '0;
          reg_base <= reg_base + RING_PTR_W'(reg_beats);
          if (symbol != last_symbol) begin
            symbol <= symbol + 1'b1;
          end else begin
            symbol   <= '0;
            rb       <= rb + 1'b1;
            entry_rb <= entry_rb + ENTRY_W'(RB_PILOTS);
            rb_base  <= reg_base + RING_PTR_W'(reg_beats);
          end
        end
      end
    end
  end

  // Releases
  // The pilots of an RB are released up to RELEASE_LEAD rows before its last
  // row, once all of its beats are written. The estimator's first write for
  // the RB two ahead lands at least five cycles after the release, and the
  // remaining rows issue every other cycle, so every read comes first. A
  // cancel keeps the released count, which the intake still compares with
  // its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring.released   <= '0;
      chan.rb_release <= 1'b0;
      rb_released     <= 1'b0;
    end else if (cfg.start) begin
      ring.released   <= '0;
      chan.rb_release <= 1'b0;
      rb_released     <= 1'b0;
    end else if (cfg.cancel) begin
      chan.rb_release <= 1'b0;
    end else begin
      chan.rb_release <= release_now;
      if (issue && issue_rb_last) begin
        rb_released <= 1'b0;
      end else if (release_now) begin
        rb_released <= 1'b1;
      end
      if (issue && issue_reg_last) begin
        ring.released <= ring.released + RING_PTR_W'(reg_beats);
      end
    end
  end

  // ==========================================================================
  // Pilot fetch and interpolation
  // ==========================================================================
  // Every row holds one pilot and the data REs at row offsets 0, 2 and 3,
  // whose estimates weigh the pilots below, at and above the row's own one.

  function automatic logic signed [HEST_W-1:0] quarter(input logic signed [INTERP_W-1:0] value);
    return HEST_W'((value + INTERP_W'(2)) >>> 2);
  endfunction

  function automatic logic signed [INTERP_W-1:0] widen(input logic signed [HEST_W-1:0] value);
    return INTERP_W'(value);
  endfunction

  logic [ENTRY_W-1:0] entry_centre;
  logic issue_lowest;
  logic issue_highest;
  hest_t pilot_below;
  hest_t pilot_centre;
  hest_t pilot_above;
  hest_t estimate[ROW_RES];

  assign entry_centre  = entry_rb + ENTRY_W'(row);
  assign issue_lowest  = (row == 2'd0) && rb_lowest[rb[1:0]];
  assign issue_highest = (row == 2'd2) && rb_highest[rb[1:0]];

  // Antenna first, so the three reads share one selection
  hest_t antenna_pilots[ENTRIES];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      antenna_pilots[entry] = pilots[antenna][entry];
    end
  end

  assign pilot_below  = antenna_pilots[entry_centre-1'b1];
  assign pilot_centre = antenna_pilots[entry_centre];
  assign pilot_above  = antenna_pilots[entry_centre+1'b1];

  always_comb begin
    if (issue_lowest) begin
      estimate[0] = pilot_centre;
    end else begin
      estimate[0].i = quarter(widen(pilot_below.i) + 3 * widen(pilot_centre.i));
      estimate[0].q = quarter(widen(pilot_below.q) + 3 * widen(pilot_centre.q));
    end
    if (issue_highest) begin
      estimate[1] = pilot_centre;
      estimate[2] = pilot_centre;
    end else begin
      estimate[1].i = quarter(3 * widen(pilot_centre.i) + widen(pilot_above.i));
      estimate[1].q = quarter(3 * widen(pilot_centre.q) + widen(pilot_above.q));
      estimate[2].i = quarter(2 * widen(pilot_centre.i) + 2 * widen(pilot_above.i));
      estimate[2].q = quarter(2 * widen(pilot_centre.q) + 2 * widen(pilot_above.q));
    end
  end

  logic fetch_valid;
  logic fetch_second;
  logic fetch_first;
  logic fetch_last;
  logic fetch_reg_last;
  logic [1:0] fetch_row;
  hest_t fetch_hest[ROW_RES];
  re_t fetch_re[ROW_RES];
  re_t fetch_re_saved;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid  <= 1'b0;
      fetch_second <= 1'b0;
    end else begin
      fetch_valid  <= issue & ~flush;
      fetch_second <= fetch_valid & ~flush;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      fetch_first    <= antenna == '0;
      fetch_last     <= antenna == last_antenna;
      fetch_reg_last <= issue_reg_last;
      fetch_row      <= row;
      fetch_hest     <= estimate;
    end
  end

  // Ring data arrives with the fetch register and is read once, so the last
  // RE is kept for the second half of the row.
  assign fetch_re[0] = ring.read_data[0*32+:32];
  assign fetch_re[1] = ring.read_data[2*32+:32];
  assign fetch_re[2] = ring.read_data[3*32+:32];

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      fetch_re_saved <= fetch_re[2];
    end
  end

  // ==========================================================================
  // Complex multiply
  // ==========================================================================
  // conj(h) y takes three products: k1 = y_I (h_I - h_Q), k2 = h_I (y_Q - y_I)
  // and k3 = h_Q (y_I + y_Q), with z_I = k1 + k3 and z_Q = k1 + k2. A row
  // takes two cycles on five multipliers. Lane 0 has three and takes RE 0 and
  // then RE 2. Lane 1 has two and takes k1 and k2 of RE 1, then k3 of RE 1
  // on its wide multiplier.

  localparam int WIDE_A_W = HEST_W;
  localparam int WIDE_B_W = SUM_A_W;

  hest_t lane_hest;
  re_t lane_re;
  logic signed [SUM_B_W-1:0] deferred_re_sum;
  logic fetch_any;

  assign lane_hest = fetch_second ? fetch_hest[2] : fetch_hest[0];
  assign lane_re   = fetch_second ? fetch_re_saved : fetch_re[0];
  assign fetch_any = fetch_valid | fetch_second;

  always_ff @(posedge clk) begin
    if (fetch_valid) begin
      deferred_re_sum <= SUM_B_W'(fetch_re[1].i) + SUM_B_W'(fetch_re[1].q);
    end
  end

  logic operand_valid;
  logic operand_second;
  logic operand_first;
  logic operand_last;
  logic operand_reg_last;
  logic [1:0] operand_row;
  logic signed [SUM_A_W-1:0] operand_hest_diff;
  logic signed [SUM_B_W-1:0] operand_re_diff;
  logic signed [SUM_B_W-1:0] operand_re_sum;
  logic signed [HEST_W-1:0] operand_hest_i;
  logic signed [HEST_W-1:0] operand_hest_q;
  logic signed [RE_W-1:0] operand_re_i;
  logic signed [WIDE_A_W-1:0] operand_wide_a;
  logic signed [WIDE_B_W-1:0] operand_wide_b;
  logic signed [HEST_W-1:0] operand_narrow_a;
  logic signed [SUM_B_W-1:0] operand_narrow_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
    end else begin
      operand_valid <= fetch_any & ~flush;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_any) begin
      operand_second    <= fetch_second;
      operand_first     <= fetch_first;
      operand_last      <= fetch_last;
      operand_reg_last  <= fetch_reg_last;
      operand_row       <= fetch_row;
      operand_hest_diff <= SUM_A_W'(lane_hest.i) - SUM_A_W'(lane_hest.q);
      operand_re_diff   <= SUM_B_W'(lane_re.q) - SUM_B_W'(lane_re.i);
      operand_re_sum    <= SUM_B_W'(lane_re.i) + SUM_B_W'(lane_re.q);
      operand_hest_i    <= lane_hest.i;
      operand_hest_q    <= lane_hest.q;
      operand_re_i      <= lane_re.i;
      if (fetch_second) begin
        operand_wide_a <= fetch_hest[1].q;
        operand_wide_b <= WIDE_B_W'(deferred_re_sum);
      end else begin
        operand_wide_a <= WIDE_A_W'(fetch_re[1].i);
        operand_wide_b <= SUM_A_W'(fetch_hest[1].i) - SUM_A_W'(fetch_hest[1].q);
      end
      operand_narrow_a <= fetch_hest[1].i;
      operand_narrow_b <= SUM_B_W'(fetch_re[1].q) - SUM_B_W'(fetch_re[1].i);
    end
  end

  // Products go straight into the antenna sums
  logic signed [TERM_W-1:0] term_common;
  logic signed [TERM_W-1:0] term_quadrature;
  logic signed [TERM_W-1:0] term_in_phase;
  logic signed [TERM_W-1:0] term_wide;
  logic signed [TERM_W-1:0] term_narrow;

  // The wide product always fits in TERM_W bits, because its operands are
  // either y_I and h_I - h_Q or h_Q and y_I + y_Q.
  assign term_common     = operand_re_i * operand_hest_diff;
  assign term_quadrature = operand_hest_i * operand_re_diff;
  assign term_in_phase   = operand_hest_q * operand_re_sum;
  assign term_wide       = TERM_W'(operand_wide_a * operand_wide_b);
  assign term_narrow     = operand_narrow_a * operand_narrow_b;

  // ==========================================================================
  // Antenna sum
  // ==========================================================================
  // Lane 0 adds into RE 0 on the first half of a row and into RE 2 on the
  // second. Lane 1 adds k1 and k2 into RE 1 on the first half and k3 on the
  // second, so z_Q of RE 1 is final a cycle before z_I.

  logic sum_done;
  logic sum_reg_last;
  logic [1:0] sum_row;
  logic signed [Z_W-1:0] sum_i[ROW_RES];
  logic signed [Z_W-1:0] sum_q[ROW_RES];
  logic signed [Z_W-1:0] lane_base_i;
  logic signed [Z_W-1:0] lane_base_q;
  logic signed [Z_W-1:0] lane_sum_i;
  logic signed [Z_W-1:0] lane_sum_q;
  logic signed [Z_W-1:0] wide_base;
  logic signed [Z_W-1:0] wide_sum_i;
  logic signed [Z_W-1:0] narrow_sum_q;

  always_comb begin
    lane_base_i  = operand_second ? sum_i[2] : sum_i[0];
    lane_base_q  = operand_second ? sum_q[2] : sum_q[0];
    lane_sum_i   = (operand_first ? '0 : lane_base_i) + Z_W'(term_common) + Z_W'(term_in_phase);
    lane_sum_q   = (operand_first ? '0 : lane_base_q) + Z_W'(term_common) + Z_W'(term_quadrature);
    wide_base    = (operand_first && !operand_second) ? '0 : sum_i[1];
    wide_sum_i   = wide_base + Z_W'(term_wide);
    narrow_sum_q = (operand_first ? '0 : sum_q[1]) + Z_W'(term_wide) + Z_W'(term_narrow);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_done <= 1'b0;
    end else begin
      sum_done <= operand_valid & operand_second & operand_last & ~flush;
    end
  end

  always_ff @(posedge clk) begin
    if (operand_valid) begin
      sum_reg_last <= operand_reg_last;
      sum_row      <= operand_row;
      sum_i[1]     <= wide_sum_i;
      if (operand_second) begin
        sum_i[2] <= lane_sum_i;
        sum_q[2] <= lane_sum_q;
      end else begin
        sum_i[0] <= lane_sum_i;
        sum_q[0] <= lane_sum_q;
        sum_q[1] <= narrow_sum_q;
      end
    end
  end

  // ==========================================================================
  // Part exponents and REG exponent
  // ==========================================================================
  // Each part is kept as its own exponent x_v and six-bit mantissa
  // |v| >> (12 + x_v). Shifting that mantissa by x - x_v later gives
  // |v| >> (12 + x) exactly, because x is never below x_v.

  typedef struct packed {
    logic             negative;
    logic [EXP_W-1:0] exponent;
    logic [MAG_W-1:0] magnitude;
  } part_t;

  function automatic part_t normalize(input logic signed [Z_W-1:0] value);
    logic [Z_W-1:0] absolute;
    logic [Z_W-Z_SHIFT-1:0] shifted;
    logic [Z_W-Z_SHIFT-1:0] scaled;
    part_t result;
    absolute = value[Z_W-1] ? Z_W'(-value) : Z_W'(value);
    shifted = (Z_W - Z_SHIFT)'(absolute >> Z_SHIFT);
    result.exponent = '0;
    for (int bit_index = MAG_W; bit_index < Z_W - Z_SHIFT; bit_index++) begin
      if (shifted[bit_index]) begin
        result.exponent = (bit_index - MAG_W + 1 > EXP_MAX) ? EXP_W'(EXP_MAX)
            : EXP_W'(bit_index - MAG_W + 1);
      end
    end
    scaled = shifted >> result.exponent;
    result.magnitude = (scaled > (Z_W - Z_SHIFT)'(MANT_MAX)) ? MAG_W'(MANT_MAX) : MAG_W'(scaled);
    result.negative = value[Z_W-1];
    return result;
  endfunction

  // Three normalizers serve a row over two cycles. Both parts of RE 0 and
  // z_Q of RE 1 are final while the second half is still being added, so
  // they go a cycle early and wait in a staging register.
  localparam int SHARED_PARTS = ROW_PARTS / 2;

  part_t hold[REG_ROWS][ROW_PARTS];
  part_t row_part[ROW_PARTS];
  part_t early_part[SHARED_PARTS];
  part_t normalized[SHARED_PARTS];
  logic signed [Z_W-1:0] normalize_input[SHARED_PARTS];
  logic normalize_early;
  logic [EXP_W-1:0] row_exponent;
  logic [EXP_W-1:0] reg_running;
  logic [EXP_W-1:0] reg_exponent;

  assign normalize_early = operand_valid & operand_second & operand_last;

  always_comb begin
    if (normalize_early) begin
      normalize_input[0] = sum_i[0];
      normalize_input[1] = sum_q[0];
      normalize_input[2] = sum_q[1];
    end else begin
      normalize_input[0] = sum_i[1];
      normalize_input[1] = sum_i[2];
      normalize_input[2] = sum_q[2];
    end
    for (int part = 0; part < SHARED_PARTS; part++) begin
      normalized[part] = normalize(normalize_input[part]);
    end
  end

  always_ff @(posedge clk) begin
    if (normalize_early) begin
      early_part <= normalized;
    end
  end

  always_comb begin
    row_part[0]  = early_part[0];
    row_part[1]  = early_part[1];
    row_part[2]  = normalized[0];
    row_part[3]  = early_part[2];
    row_part[4]  = normalized[1];
    row_part[5]  = normalized[2];
    row_exponent = '0;
    for (int part = 0; part < ROW_PARTS; part++) begin
      if (row_part[part].exponent > row_exponent) begin
        row_exponent = row_part[part].exponent;
      end
    end
    reg_exponent = (sum_row != 2'd0 && reg_running > row_exponent) ? reg_running : row_exponent;
  end

  always_ff @(posedge clk) begin
    if (sum_done) begin
      reg_running   <= reg_exponent;
      hold[sum_row] <= row_part;
    end
  end

  // ==========================================================================
  // Mantissas
  // ==========================================================================
  // A REG's rows are scaled one a cycle while the next REG fills the hold
  // registers behind them, which the one-cycle row spacing allows.

  logic convert;
  logic [1:0] convert_row;
  logic [EXP_W-1:0] convert_exponent;
  logic [STORE_ROW_W-1:0] convert_reg;
  logic [STORE_ROW_W-1:0] reg_count;
  mant_t convert_mantissa[ROW_RES];
  mant_t saved_mantissa[REG_ROWS-1][ROW_RES];

  function automatic logic signed [MANT_W-1:0] mantissa(input part_t part,
                                                        input logic [EXP_W-1:0] exponent);
    logic [MAG_W-1:0] shifted;
    shifted = part.magnitude >> (exponent - part.exponent);
    return part.negative ? -MANT_W'(shifted) : MANT_W'(shifted);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      convert     <= 1'b0;
      convert_row <= '0;
      reg_count   <= '0;
    end else if (flush) begin
      convert     <= 1'b0;
      convert_row <= '0;
      reg_count   <= '0;
    end else if (sum_done && sum_reg_last) begin
      convert     <= 1'b1;
      convert_row <= '0;
      reg_count   <= reg_count + 1'b1;
    end else if (convert) begin
      convert     <= convert_row != 2'd2;
      convert_row <= convert_row + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_done && sum_reg_last) begin
      convert_exponent <= reg_exponent;
      convert_reg      <= reg_count;
    end
  end

  always_comb begin
    for (int index = 0; index < ROW_RES; index++) begin
      convert_mantissa[index].i = mantissa(hold[convert_row][2*index], convert_exponent);
      convert_mantissa[index].q = mantissa(hold[convert_row][2*index+1], convert_exponent);
    end
  end

  always_ff @(posedge clk) begin
    if (convert && convert_row != 2'd2) begin
      saved_mantissa[convert_row[0]] <= convert_mantissa;
    end
  end

  // ==========================================================================
  // Store write
  // ==========================================================================
  // The REG goes to the store straight from the conversion of its last row,
  // because the store macros register their own inputs.

  always_comb begin
    store.write          = convert && convert_row == 2'd2 && !flush;
    store.write_row      = convert_reg;
    store.write_exponent = convert_exponent;
    store.write_data.pad = '0;
    for (int index = 0; index < ROW_RES; index++) begin
      store.write_data.res[index]           = saved_mantissa[0][index];
      store.write_data.res[ROW_RES+index]   = saved_mantissa[1][index];
      store.write_data.res[2*ROW_RES+index] = convert_mantissa[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resid.stored <= 1'b0;
    end else if (flush) begin
      resid.stored <= 1'b0;
    end else begin
      resid.stored <= store.write && store.write_row == cfg.size.n_reg - 1'b1;
    end
  end

endmodule
