// ----------------------------------------------------------------------------
// hfs_demod_unit_tb_pkg.sv : shared helpers of the demodulator unit benches
// ----------------------------------------------------------------------------

package hfs_demod_unit_tb_pkg;
  import hfs_demod_pkg::*;
  import hfs_demod_dpi_pkg::*;

  // ==========================================================================
  // Results
  // ==========================================================================

  int checks_passed;
  int checks_failed;
  int max_reports = 20;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= max_reports) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  function automatic void figure(string name, longint value, longint limit);
    $display("figure %s %0d limit %0d", name, value, limit);
  endfunction

  function automatic void close_test();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0 || checks_passed == 0) $fatal(1);
  endfunction

  // ==========================================================================
  // CORESET configuration
  // ==========================================================================

  typedef struct {
    logic [63:0] groups;
    int          duration;
    int          first_symbol;
    int          extended_cp;
    int          interleaved;
    int          bundle_size;
    int          interleaver_size;
    int          precoder_all;
    int          antennas;
    int          crb_offset;
    int          slot;
    int          dmrs_id;
    int          shift;
    int          window;
    int          llr_scale;
    logic [31:0] fallback;
  } coreset_t;

  function automatic int group_count(coreset_t c);
    return $countones(c.groups[MAX_GROUPS-1:0]);
  endfunction

  function automatic int reg_count(coreset_t c);
    return RBS_PER_GROUP * group_count(c) * c.duration;
  endfunction

  function automatic int cce_count(coreset_t c);
    return group_count(c) * c.duration;
  endfunction

  function automatic int bundle_count(coreset_t c);
    return reg_count(c) / (c.interleaved != 0 ? c.bundle_size : RBS_PER_GROUP);
  endfunction

  function automatic int beat_count(coreset_t c);
    return BEATS_PER_GROUP * RBS_PER_GROUP * group_count(c) * c.duration * c.antennas;
  endfunction

  // Register words as software writes them
  function automatic logic [31:0] coreset_word(coreset_t c);
    logic [31:0] word = '0;
    word[1:0]   = 2'(c.duration);
    word[7:4]   = 4'(c.first_symbol);
    word[8]     = 1'(c.extended_cp);
    word[12]    = 1'(c.interleaved);
    word[18:16] = 3'(c.bundle_size);
    word[22:20] = 3'(c.interleaver_size);
    word[24]    = 1'(c.precoder_all);
    word[30:28] = 3'(c.antennas);
    return word;
  endfunction

  function automatic int model_configure(coreset_t c);
    logic [31:0] position = {6'd0, 10'(c.slot), 7'd0, 9'(c.crb_offset)};
    logic [31:0] scramble = {6'd0, 10'(c.shift), 16'(c.dmrs_id)};
    logic [31:0] demod = {16'd0, 8'(c.llr_scale), 5'd0, 3'(c.window)};
    logic [31:0] map_hi = {19'd0, c.groups[44:32]};
    logic [31:0] coreset = coreset_word(c);
    return hfs_demod_configure(
        int'(c.groups[31:0]),
        int'(map_hi),
        int'(coreset),
        int'(position),
        int'(scramble),
        int'(demod),
        int'(c.fallback)
    );
  endfunction

  function automatic demod_cfg_t shadow_of(coreset_t c);
    demod_cfg_t shadow;
    shadow.groups           = c.groups[MAX_GROUPS-1:0];
    shadow.duration         = 2'(c.duration);
    shadow.first_symbol     = 4'(c.first_symbol);
    shadow.extended_cp      = 1'(c.extended_cp);
    shadow.interleaved      = 1'(c.interleaved);
    shadow.bundle_size      = 3'(c.bundle_size);
    shadow.interleaver_size = 3'(c.interleaver_size);
    shadow.precoder_all     = 1'(c.precoder_all);
    shadow.antennas         = 3'(c.antennas);
    shadow.crb_offset       = 9'(c.crb_offset);
    shadow.slot             = 10'(c.slot);
    shadow.dmrs_id          = 16'(c.dmrs_id);
    shadow.shift            = 10'(c.shift);
    shadow.window           = 3'(c.window);
    shadow.llr_scale        = 8'(c.llr_scale);
    shadow.fallback         = c.fallback;
    return shadow;
  endfunction

  function automatic demod_size_t size_of(coreset_t c);
    demod_size_t size;
    size.n_rb      = RB_W'(RBS_PER_GROUP * group_count(c));
    size.n_reg     = REG_W'(reg_count(c));
    size.n_cce     = CCE_W'(cce_count(c));
    size.n_bundles = BUNDLE_W'(bundle_count(c));
    size.beats     = BEAT_COUNT_W'(beat_count(c));
    return size;
  endfunction

  function automatic string describe(coreset_t c);
    return $sformatf(
        {
          "map 0x%011h D %0d first %0d ecp %0d il %0d Lb %0d R %0d all %0d A %0d ",
          "crb %0d slot %0d id %0d shift %0d W %0d scale %0d fallback %0d"
        },
        c.groups[MAX_GROUPS-1:0],
        c.duration,
        c.first_symbol,
        c.extended_cp,
        c.interleaved,
        c.bundle_size,
        c.interleaver_size,
        c.precoder_all,
        c.antennas,
        c.crb_offset,
        c.slot,
        c.dmrs_id,
        c.shift,
        c.window,
        c.llr_scale,
        c.fallback
    );
  endfunction

  // ==========================================================================
  // Random legal configurations
  // ==========================================================================

  function automatic int pick3(int first, int second, int third);
    int choice = $urandom_range(2);
    case (choice)
      0:       return first;
      1:       return second;
      default: return third;
    endcase
  endfunction

  // Map of exactly count groups: one run, several runs or scattered
  function automatic logic [63:0] random_map(int count);
    int          choice;
    logic [63:0] map = '0;
    int          base;
    choice = $urandom_range(2);
    case (choice)
      0: begin
        base = $urandom_range(MAX_GROUPS - count);
        for (int g = 0; g < count; g++) map[base+g] = 1'b1;
      end
      1: begin
        int placed = 0;
        int g = $urandom_range(3);
        while (placed < count) begin
          if (g >= MAX_GROUPS) g = 0;
          if (!map[g]) begin
            map[g] = 1'b1;
            placed++;
            g += ($urandom_range(3) == 0) ? 1 + $urandom_range(3) : 1;
          end else begin
            g++;
          end
        end
      end
      default: begin
        int placed = 0;
        while (placed < count) begin
          int g = int'($urandom_range(MAX_GROUPS - 1));
          if (!map[g]) begin
            map[g] = 1'b1;
            placed++;
          end
        end
      end
    endcase
    return map;
  endfunction

  // Group counts that the mapping allows at this duration
  function automatic void legal_group_counts(int duration, int interleaved, int bundle_size,
                                             int interleaver_size, ref int counts[$]);
    counts.delete();
    for (int g = 1; g * duration <= MAX_CCE; g++) begin
      int regs = RBS_PER_GROUP * g * duration;
      if (interleaved == 0 || regs % (bundle_size * interleaver_size) == 0) counts.push_back(g);
    end
  endfunction

  function automatic coreset_t random_coreset();
    int       choice;
    coreset_t c;
    int       counts       [$];
    int       slot_symbols;

    c.duration    = 1 + $urandom_range(2);
    c.interleaved = $urandom_range(1);
    do begin
      if (c.interleaved != 0) begin
        c.bundle_size = (c.duration == 3) ? pick3(3, 6, 3) : pick3(2, 6, 2);
        c.interleaver_size = pick3(2, 3, 6);
        c.shift = ($urandom_range(3) == 0) ? $urandom_range(7) : $urandom_range(MAX_SHIFT);
      end else begin
        // R and SHIFT are ignored when non-interleaved, so they take any value
        c.bundle_size      = 6;
        c.interleaver_size = $urandom_range(7);
        c.shift            = $urandom_range(1023);
      end
      legal_group_counts(c.duration, c.interleaved, c.bundle_size, c.interleaver_size, counts);
    end while (counts.size() == 0);
    c.groups       = random_map(counts[$urandom_range(counts.size()-1)]);

    c.extended_cp  = int'($urandom_range(3) == 0);
    slot_symbols   = (c.extended_cp != 0) ? 12 : 14;
    c.first_symbol = $urandom_range(slot_symbols - c.duration);
    c.precoder_all = $urandom_range(1);
    c.antennas     = 1 + $urandom_range(MAX_ANTENNAS - 1);
    c.crb_offset   = ($urandom_range(3) == 0) ? 0 : $urandom_range(511);
    c.slot         = $urandom_range(1023);
    c.dmrs_id      = $urandom_range(65535);
    c.window       = pick3(1, 3, 5);
    choice         = $urandom_range(5);
    case (choice)
      0:       c.llr_scale = 0;
      1:       c.llr_scale = 255;
      2, 3:    c.llr_scale = 16;
      default: c.llr_scale = $urandom_range(255);
    endcase
    choice = $urandom_range(3);
    case (choice)
      0:       c.fallback = '0;
      1:       c.fallback = 32'hFFFF_FFFF;
      2:       c.fallback = 32'($urandom_range(1 << 20));
      default: c.fallback = $urandom;
    endcase
    return c;
  endfunction

  // A plain CORESET that directed cases start from
  function automatic coreset_t base_coreset(logic [63:0] map, int duration, int antennas);
    coreset_t c;
    c.groups           = map;
    c.duration         = duration;
    c.first_symbol     = 0;
    c.extended_cp      = 0;
    c.interleaved      = 0;
    c.bundle_size      = 6;
    c.interleaver_size = 2;
    c.precoder_all     = 0;
    c.antennas         = antennas;
    c.crb_offset       = 0;
    c.slot             = 0;
    c.dmrs_id          = 0;
    c.shift            = 0;
    c.window           = 3;
    c.llr_scale        = 16;
    c.fallback         = 32'd1000;
    return c;
  endfunction

  function automatic coreset_t interleaved_coreset(logic [63:0] map, int duration, int bundle_size,
                                                   int interleaver_size, int shift);
    coreset_t c = base_coreset(map, duration, 1);
    c.interleaved      = 1;
    c.bundle_size      = bundle_size;
    c.interleaver_size = interleaver_size;
    c.shift            = shift;
    return c;
  endfunction

  function automatic logic [63:0] first_groups(int count);
    return (64'd1 << count) - 64'd1;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  typedef enum {
    STIM_MODEL,
    STIM_EXACT,
    STIM_FULL_SCALE
  } stimulus_t;

  localparam int SNR_NONE = 10000;

  // Beats of one load for the configured model, which also runs the load
  function automatic void make_beats(coreset_t c, stimulus_t kind, int seed, int snr_centi_db,
                                     int channel, int amplitude, ref longint beats[$]);
    int choice;
    int count = beat_count(c);
    beats.delete();
    case (kind)
      STIM_MODEL: begin
        hfs_demod_make_load(seed, snr_centi_db, channel, amplitude);
        for (int b = 0; b < hfs_demod_stim_count(); b++) beats.push_back(hfs_demod_stim_beat(b));
      end
      default: begin
        logic [15:0] res[           $];
        int          u  [MAX_ANTENNAS];
        int          v  [MAX_ANTENNAS];
        for (int a = 0; a < MAX_ANTENNAS; a++) begin
          u[a] = 2 * ($urandom_range(8000) - 4000);
          v[a] = 2 * ($urandom_range(8000) - 4000);
        end
        for (int rb = 0; rb < RBS_PER_GROUP * group_count(c); rb++) begin
          for (int l = 0; l < c.duration; l++) begin
            for (int a = 0; a < c.antennas; a++) begin
              for (int k = 0; k < RB_SUBCARRIERS; k++) begin
                if (kind == STIM_EXACT && k % 4 == 1) begin
                  // y = e (a + jb) / 2 gives the LS estimate e on every pilot
                  int sign_a = hfs_demod_pilot_sign(rb, l, k / 4, 0);
                  int sign_b = hfs_demod_pilot_sign(rb, l, k / 4, 1);
                  res.push_back(16'((u[a] * sign_a - v[a] * sign_b) / 2));
                  res.push_back(16'((u[a] * sign_b + v[a] * sign_a) / 2));
                end else if (kind == STIM_EXACT) begin
                  res.push_back(16'($urandom_range(65535)));
                  res.push_back(16'($urandom_range(65535)));
                end else begin
                  for (int part = 0; part < 2; part++) begin
                    choice = $urandom_range(2);
                    case (choice)
                      0:       res.push_back(16'h8000);
                      1:       res.push_back(16'h7FFF);
                      default: res.push_back(16'h8001);
                    endcase
                  end
                end
              end
            end
          end
        end
        for (int b = 0; b < count; b++) begin
          beats.push_back({res[4*b+3], res[4*b+2], res[4*b+1], res[4*b]});
        end
      end
    endcase
  endfunction

  // Puts the beats into the model and runs the load; returns its flags
  function automatic int model_load(ref longint beats[$]);
    foreach (beats[b]) hfs_demod_put_beat(beats[b]);
    return hfs_demod_finish();
  endfunction

endpackage
