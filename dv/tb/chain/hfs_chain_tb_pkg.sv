// ----------------------------------------------------------------------------
// hfs_chain_tb_pkg.sv : case files and checks of the chain testbench
// ----------------------------------------------------------------------------

package hfs_chain_tb_pkg;

  // Lint does not follow class members set and read through handles,
  // register words are passed whole with only some fields read, and the
  // package holds several classes.
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off DECLFILENAME */

  // ==========================================================================
  // Checks
  // ==========================================================================

  localparam int FAIL_PRINT_LIMIT = 200;

  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  longint unsigned now;
  bit verbose;

  // Quiet checks count without a line when they pass, unless +verbose.
  function automatic void check(bit ok, string what, bit quiet = 1'b0);
    if (ok) begin
      checks_passed++;
      if (!quiet || verbose) $display("PASS %s", what);
    end else begin
      checks_failed++;
      if (checks_failed <= FAIL_PRINT_LIMIT) $display("FAIL @%0d %s", now, what);
      if (checks_failed == FAIL_PRINT_LIMIT) $display("NOTE further FAIL lines are not printed");
    end
  endfunction

  function automatic void info(string what);
    $display("INFO @%0d %s", now, what);
  endfunction

  function automatic void close_test();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0 || checks_passed == 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
  endfunction

  // ==========================================================================
  // Demodulator registers
  // ==========================================================================

  localparam logic [11:0] DEMOD_ID = 12'h000;
  localparam logic [11:0] DEMOD_CTRL = 12'h008;
  localparam logic [11:0] DEMOD_STATUS = 12'h00C;
  localparam logic [11:0] DEMOD_IRQ_STATUS = 12'h010;
  localparam logic [11:0] DEMOD_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] DEMOD_IMAGE_ID = 12'h018;
  localparam logic [11:0] DEMOD_IMAGE_CMD = 12'h01C;
  localparam logic [11:0] DEMOD_MAP_LO = 12'h020;
  localparam logic [11:0] DEMOD_MAP_HI = 12'h024;
  localparam logic [11:0] DEMOD_CORESET = 12'h028;
  localparam logic [11:0] DEMOD_POSITION = 12'h02C;
  localparam logic [11:0] DEMOD_SCRAMBLE = 12'h030;
  localparam logic [11:0] DEMOD_DEMOD = 12'h034;
  localparam logic [11:0] DEMOD_FALLBACK = 12'h038;

  localparam logic [31:0] DEMOD_ID_VALUE = 32'h4846_444D;

  localparam int DEMOD_LOADING = 0;
  localparam int DEMOD_READY = 1;
  localparam int DEMOD_IMAGING = 2;
  localparam int DEMOD_DRAINING = 3;

  localparam int DEMOD_LOAD_DONE = 0;
  localparam int DEMOD_IMAGE_DONE = 1;
  localparam int DEMOD_CONFIG_ERROR = 2;
  localparam int DEMOD_LENGTH_ERROR = 3;
  localparam int DEMOD_IMAGE_ERROR = 4;
  localparam int DEMOD_NOISE_FALLBACK = 6;

  // ==========================================================================
  // Decoder registers
  // ==========================================================================

  localparam logic [11:0] DECODER_ID = 12'h000;
  localparam logic [11:0] DECODER_CTRL = 12'h008;
  localparam logic [11:0] DECODER_JOB_CFG = 12'h00C;
  localparam logic [11:0] DECODER_STATUS = 12'h010;
  localparam logic [11:0] DECODER_IRQ_STATUS = 12'h014;
  localparam logic [11:0] DECODER_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] DECODER_DESC_PUSH = 12'h01C;
  localparam logic [11:0] DECODER_RNTI_BASE = 12'h100;

  localparam logic [31:0] DECODER_ID_VALUE = 32'h4846_5343;

  localparam int DECODER_BUSY = 0;
  localparam int DECODER_LOADED = 1;
  localparam int DECODER_RECEIVING = 2;

  localparam int DECODER_JOB_DONE = 0;
  localparam int DECODER_STREAM_ERR = 1;
  localparam int DECODER_CONFIG_ERR = 2;

  localparam int RNTI_ENTRIES = 32;
  localparam int RNTI_PER_LIST = 8;
  localparam int BUDGET_ALL = 48;

  // Record status
  localparam logic [1:0] REC_FOUND = 2'd0;
  localparam logic [1:0] REC_NOT_FOUND = 2'd1;
  localparam logic [1:0] REC_SKIPPED = 2'd2;
  localparam logic [1:0] REC_INVALID = 2'd3;

  // ==========================================================================
  // Stream sizes
  // ==========================================================================

  localparam int LLRS_PER_CCE = 108;
  localparam int LLRS_PER_BEAT = 8;
  localparam int LLR_BITS = 6;
  localparam int PAYLOAD_MAX = 256;

  function automatic int image_beats(int cce_count);
    return (LLRS_PER_CCE * cce_count + LLRS_PER_BEAT - 1) / LLRS_PER_BEAT;
  endfunction

  function automatic string status_name(logic [1:0] status);
    case (status)
      REC_FOUND:     return "FOUND";
      REC_NOT_FOUND: return "NOT_FOUND";
      REC_SKIPPED:   return "SKIPPED";
      default:       return "INVALID";
    endcase
  endfunction

  function automatic string header_text(logic [63:0] header);
    return $sformatf(
        "index %0d %s first %0d list %0d entry %0d pbch %0d A %0d AL %0d cce %0d",
        header[5:0],
        status_name(
            header[7:6]
        ),
        header[13:8],
        header[15:14],
        header[18:16],
        header[19],
        header[27:20],
        header[36:32],
        header[44:40]
    );
  endfunction

  // Beats of a record: the header, plus ceil(A/64) payload beats when FOUND
  function automatic int record_beats(logic [63:0] header);
    if (header[7:6] != REC_FOUND) return 1;
    return 1 + (int'(header[27:20]) + 63) / 64;
  endfunction

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // xorshift64, one generator per stream so one thread does not shift another
  class chain_rng;
    local bit [63:0] state;

    function new(int unsigned seed, int unsigned stream);
      state = {seed, stream ^ 32'h9E37_79B9} ^ 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'h1;
      repeat (8) void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32];
    endfunction

    function int range(int low, int high);
      int unsigned span;
      if (high <= low) return low;
      span = int'(high - low + 1);
      return low + int'(next() % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Text helpers
  // ==========================================================================

  function automatic void split(string line, ref string tokens[$]);
    string word = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte character = line[i];
      if (character == "#") break;
      if (character == " " || character == "\t" || character == "\n" || character == 8'd13) begin
        if (word.len() != 0) tokens.push_back(word);
        word = "";
      end else begin
        word = {word, string'(character)};
      end
    end
    if (word.len() != 0) tokens.push_back(word);
  endfunction

  // Hex digits with or without 0x. Any other character clears ok.
  function automatic logic [PAYLOAD_MAX-1:0] hex_value(string text, ref bit ok);
    logic [PAYLOAD_MAX-1:0] value = '0;
    int start = 0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) start = 2;
    if (text.len() <= start) ok = 1'b0;
    for (int i = start; i < text.len(); i++) begin
      byte character = text[i];
      logic [3:0] digit;
      if (character >= "0" && character <= "9") digit = 4'(int'(character) - int'("0"));
      else if (character >= "a" && character <= "f") digit = 4'(int'(character) - int'("a") + 10);
      else if (character >= "A" && character <= "F") digit = 4'(int'(character) - int'("A") + 10);
      else begin
        ok = 1'b0;
        digit = 4'd0;
      end
      value = {value[PAYLOAD_MAX-5:0], digit};
    end
    return value;
  endfunction

  function automatic int decimal_value(string text, ref bit ok);
    int value = 0;
    if (text.len() == 0) ok = 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      byte character = text[i];
      if (character < "0" || character > "9") ok = 1'b0;
      else value = 10 * value + int'(character) - int'("0");
    end
    return value;
  endfunction

  // Plain decimal, or hex with 0x
  function automatic logic [PAYLOAD_MAX-1:0] number_value(string text, ref bit ok);
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X"))
      return hex_value(text, ok);
    return PAYLOAD_MAX'(decimal_value(text, ok));
  endfunction

  // ==========================================================================
  // Case file
  // ==========================================================================

  typedef struct {
    int first_cce;
    int level;
    int payload;
    int list;
  } chain_desc_t;

  typedef struct {
    int                     first_cce;
    int                     level;
    int                     payload;
    bit                     found;
    int                     rnti;
    logic [PAYLOAD_MAX-1:0] bits;
  } chain_outcome_t;

  class chain_image;
    int             level;
    int             rnti;
    int             n_id;
    chain_desc_t    desc    [$];
    chain_outcome_t outcomes[$];

    function logic [31:0] command_word();
      return (32'(level) & 32'h1F) | ((32'(rnti) & 32'hFFFF) << 16);
    endfunction

    // The n-th descriptor of a key meets the n-th expect line of that key.
    function int outcome_of(int index);
      int rank = 0;
      int seen = 0;
      for (int i = 0; i < index; i++) if (same_key(desc[i], desc[index])) rank++;
      foreach (outcomes[k]) begin
        if (outcomes[k].first_cce == desc[index].first_cce && outcomes[k].level == desc[index].level
            && outcomes[k].payload == desc[index].payload) begin
          if (seen == rank) return k;
          seen++;
        end
      end
      return -1;
    endfunction

    static function bit same_key(chain_desc_t a, chain_desc_t b);
      return a.first_cce == b.first_cce && a.level == b.level && a.payload == b.payload;
    endfunction
  endclass

  class chain_case;
    string             name;
    string             path;
    int                errors;

    // Demodulator configuration
    logic       [44:0] map;
    int                duration                        = 1;
    int                first_symbol;
    int                extended_cp;
    int                interleaved;
    int                bundle_size                     = 6;
    int                interleaver_size                = 2;
    int                precoder_all;
    int                antennas                        = 1;
    int                crb_offset;
    int                slot;
    int                dmrs_id;
    int                shift;
    int                window                          = 1;
    int                llr_scale                       = 16;
    logic       [31:0] fallback;

    logic       [63:0] beats           [           $];

    // Decoder table and jobs
    int                rnti_value      [RNTI_ENTRIES];
    bit                rnti_enabled    [RNTI_ENTRIES];
    int                list_size                       = 1;
    chain_image        images          [           $];

    function new(string case_name);
      name = case_name;
    endfunction

    local function void error(int line_number, string what);
      errors++;
      check(1'b0, $sformatf("%s line %0d: %s", path, line_number, what));
    endfunction

    function bit load(string file);
      int    fd;
      int    line_number = 0;
      string line;
      string tokens[$];
      bit    has_config = 1'b0;
      bit    has_job = 1'b0;

      path = file;
      fd   = $fopen(file, "r");
      if (fd == 0) begin
        check(1'b0, $sformatf("case file %s opens", file));
        return 1'b0;
      end
      while ($fgets(
          line, fd
      ) != 0) begin
        bit ok = 1'b1;
        line_number++;
        split(line, tokens);
        if (tokens.size() == 0) continue;
        case (tokens[0])
          "config": begin
            has_config = 1'b1;
            for (int t = 1; t < tokens.size(); t++) set_field(tokens[t], line_number);
          end
          "beat": begin
            if (tokens.size() != 2) error(line_number, "beat takes one value");
            else beats.push_back(64'(hex_value(tokens[1], ok)));
          end
          "rnti": begin
            int entry;
            if (tokens.size() != 3) error(line_number, "rnti takes an entry and a value");
            else begin
              entry = decimal_value(tokens[1], ok);
              if (entry < 0 || entry >= RNTI_ENTRIES) error(line_number, "rnti entry out of range");
              else begin
                rnti_value[entry]   = int'(16'(hex_value(tokens[2], ok)));
                rnti_enabled[entry] = 1'b1;
              end
            end
          end
          "job": begin
            has_job = 1'b1;
            if (tokens.size() != 2 || tokens[1].substr(0, 9) != "list_size=")
              error(line_number, "job takes list_size=<n>");
            else list_size = decimal_value(tokens[1].substr(10, tokens[1].len() - 1), ok);
          end
          "image": begin
            chain_image image = new();
            if (tokens.size() != 4) error(line_number, "image takes a level, n_RNTI and n_ID");
            else begin
              image.level = decimal_value(tokens[1], ok);
              image.rnti  = int'(16'(hex_value(tokens[2], ok)));
              image.n_id  = int'(number_value(tokens[3], ok));
              images.push_back(image);
            end
          end
          "desc": begin
            chain_desc_t desc;
            if (tokens.size() != 5 || images.size() == 0)
              error(line_number, "desc takes four values and follows an image");
            else begin
              desc.first_cce = decimal_value(tokens[1], ok);
              desc.level     = decimal_value(tokens[2], ok);
              desc.payload   = decimal_value(tokens[3], ok);
              desc.list      = decimal_value(tokens[4], ok);
              images[$].desc.push_back(desc);
            end
          end
          "expect": begin
            chain_outcome_t expected;
            if (tokens.size() < 5 || images.size() == 0)
              error(line_number, "expect is incomplete or before an image");
            else begin
              expected.first_cce = decimal_value(tokens[1], ok);
              expected.level     = decimal_value(tokens[2], ok);
              expected.payload   = decimal_value(tokens[3], ok);
              expected.found     = tokens[4] == "found";
              expected.bits      = '0;
              if (expected.found && tokens.size() == 7) begin
                expected.rnti = int'(16'(hex_value(tokens[5], ok)));
                expected.bits = hex_value(tokens[6], ok);
              end else if (tokens[4] != "none" || tokens.size() != 5) begin
                error(line_number, "expect ends in found <rnti> <payload> or none");
              end
              images[$].outcomes.push_back(expected);
            end
          end
          default: error(line_number, $sformatf("unknown record %s", tokens[0]));
        endcase
        if (!ok) error(line_number, "malformed number");
      end
      $fclose(fd);

      // Whole-file rules
      if (!has_config) error(line_number, "no config line");
      if (!has_job) error(line_number, "no job line");
      if (beats.size() != input_beats())
        error(line_number, $sformatf(
              "%0d beats, the configuration needs %0d", beats.size(), input_beats()));
      foreach (images[k]) begin
        if (images[k].desc.size() != images[k].outcomes.size())
          error(line_number, $sformatf(
                "image %0d has %0d desc and %0d expect lines",
                k,
                images[k].desc.size(),
                images[k].outcomes.size()
                ));
        foreach (images[k].desc[i]) begin
          if (images[k].outcome_of(i) < 0)
            error(line_number, $sformatf("image %0d desc %0d has no expect line", k, i));
        end
      end
      return errors == 0;
    endfunction

    local function void set_field(string token, int line_number);
      int    split_at = -1;
      string key;
      string text;
      bit    ok = 1'b1;
      logic  [PAYLOAD_MAX-1:0] value;

      for (int i = 0; i < token.len(); i++) if (token[i] == "=" && split_at < 0) split_at = i;
      if (split_at <= 0) begin
        error(line_number, $sformatf("config field %s has no value", token));
        return;
      end
      key   = token.substr(0, split_at - 1);
      text  = token.substr(split_at + 1, token.len() - 1);
      value = number_value(text, ok);
      if (!ok) error(line_number, $sformatf("config field %s", token));
      case (key)
        "map":              map = 45'(value);
        "duration":         duration = int'(value[7:0]);
        "first_symbol":     first_symbol = int'(value[7:0]);
        "extended_cp":      extended_cp = int'(value[0]);
        "interleaved":      interleaved = int'(value[0]);
        "bundle_size":      bundle_size = int'(value[7:0]);
        "interleaver_size": interleaver_size = int'(value[7:0]);
        "precoder_all":     precoder_all = int'(value[0]);
        "antennas":         antennas = int'(value[7:0]);
        "crb_offset":       crb_offset = int'(value[15:0]);
        "slot":             slot = int'(value[15:0]);
        "dmrs_id":          dmrs_id = int'(value[15:0]);
        "shift":            shift = int'(value[15:0]);
        "window":           window = int'(value[7:0]);
        "llr_scale":        llr_scale = int'(value[7:0]);
        "fallback":         fallback = value[31:0];
        default:            error(line_number, $sformatf("unknown config field %s", key));
      endcase
    endfunction

    // Sizes of the configuration
    function int groups();
      return $countones(map);
    endfunction

    function int cce_count();
      return groups() * duration;
    endfunction

    function int input_beats();
      return 6 * 6 * groups() * duration * antennas;
    endfunction

    // Register words
    function logic [31:0] coreset_word();
      return (32'(duration) & 32'h3) | ((32'(first_symbol) & 32'hF) << 4)
          | ((32'(extended_cp) & 32'h1) << 8) | ((32'(interleaved) & 32'h1) << 12)
          | ((32'(bundle_size) & 32'h7) << 16) | ((32'(interleaver_size) & 32'h7) << 20)
          | ((32'(precoder_all) & 32'h1) << 24) | ((32'(antennas) & 32'h7) << 28);
    endfunction

    function logic [31:0] position_word();
      return (32'(crb_offset) & 32'h1FF) | ((32'(slot) & 32'h3FF) << 16);
    endfunction

    function logic [31:0] scramble_word();
      return (32'(dmrs_id) & 32'hFFFF) | ((32'(shift) & 32'h3FF) << 16);
    endfunction

    function logic [31:0] demod_word();
      return (32'(window) & 32'h7) | ((32'(llr_scale) & 32'hFF) << 8);
    endfunction

    function logic [31:0] rnti_word(int entry);
      return (32'(rnti_value[entry]) & 32'hFFFF) | (32'(rnti_enabled[entry]) << 16);
    endfunction

    function logic [31:0] job_cfg_word();
      return ((32'(list_size) & 32'hF) << 8) | (32'(BUDGET_ALL) << 16);
    endfunction
  endclass

  function automatic logic [31:0] desc_word(chain_desc_t desc);
    return (32'(desc.first_cce) & 32'h1F) | ((32'(desc.level) & 32'h1F) << 8)
        | ((32'(desc.payload) & 32'hFF) << 16) | ((32'(desc.list) & 32'h3) << 24);
  endfunction

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */

endpackage
