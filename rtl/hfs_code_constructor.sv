// ----------------------------------------------------------------------------
// hfs_code_constructor.sv : per-hypothesis polar code tables
// ----------------------------------------------------------------------------

module hfs_code_constructor
  import hfs_pkg::*;
  import hfs_polar_tables_pkg::SUBBLOCK_PERM;
(
    input logic clk,
    input logic rst_n,

    hfs_hyp_if.dst  hyp,
    hfs_code_if.src code
);

  localparam int GROUP = 16;
  localparam int GROUP_W = $clog2(GROUP);
  localparam int COUNT_W = GROUP_W + 1;
  localparam int POS_GROUPS = N_MAX / GROUP;
  localparam int POS_GROUP_W = $clog2(POS_GROUPS);
  localparam int SIZE_W = N_LOG2_MAX + 1;
  localparam int SUBBLOCK_W = $clog2(SUBBLOCKS);
  localparam int SUBBLOCK_LOG2 = SUBBLOCK_W;
  localparam int WIDE_W = 15;

  // CRC24C without the x^24 term, bit p = coefficient of x^p
  localparam logic [CRC_W-1:0] CRC_TAPS = 24'hB2_B117;

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_SIZE,
    BUILD_LOG2,
    BUILD_MODE,
    BUILD_RANK,
    BUILD_MASK,
    BUILD_TOP,
    BUILD_HOLD
  } build_state_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [31:0][SUBBLOCK_W-1:0] invert(logic [31:0][SUBBLOCK_W-1:0] perm);
    logic [31:0][SUBBLOCK_W-1:0] inverse;
    inverse = '0;
    for (int i = 0; i < SUBBLOCKS; i++) inverse[perm[i]] = SUBBLOCK_W'(i);
    return inverse;
  endfunction

  localparam logic [31:0][SUBBLOCK_W-1:0] SUBBLOCK_INV = invert(SUBBLOCK_PERM);

  function automatic logic [N_LOG2_W-1:0] ceil_log2(logic [E_W-1:0] value);
    logic [E_W-1:0] below;
    logic [N_LOG2_W-1:0] result;
    below  = value - E_W'(1);
    result = '0;
    for (int i = 0; i < E_W; i++) begin
      if (below[i]) result = N_LOG2_W'(i + 1);
    end
    return result;
  endfunction

  function automatic logic [COUNT_W-1:0] count_ones(logic [GROUP-1:0] bits);
    logic [1:0] pair [8];
    logic [2:0] quad [4];
    logic [3:0] octet[2];
    for (int i = 0; i < 8; i++) pair[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    for (int i = 0; i < 4; i++) quad[i] = {1'b0, pair[2*i]} + {1'b0, pair[2*i+1]};
    for (int i = 0; i < 2; i++) octet[i] = {1'b0, quad[2*i]} + {1'b0, quad[2*i+1]};
    return {1'b0, octet[0]} + {1'b0, octet[1]};
  endfunction

  function automatic logic [CRC_W-1:0] times_x(logic [CRC_W-1:0] value);
    return {value[CRC_W-2:0], 1'b0} ^ (value[CRC_W-1] ? CRC_TAPS : '0);
  endfunction

  // Sum of the rows of 24 consecutive exponents, the first one given
  function automatic logic [CRC_W-1:0] span_sum(logic [CRC_W-1:0] first);
    logic [CRC_W-1:0] term;
    logic [CRC_W-1:0] sum;
    term = first;
    sum  = '0;
    for (int i = 0; i < CRC_W; i++) begin
      sum  = sum ^ term;
      term = times_x(term);
    end
    return sum;
  endfunction

  // The sum is linear in the first row. Its matrix is built at elaboration,
  // so each bit becomes one balanced XOR tree instead of 24 chained steps.
  function automatic logic [CRC_W-1:0][CRC_W-1:0] span_matrix();
    logic [CRC_W-1:0][CRC_W-1:0] rows;
    logic [CRC_W-1:0] column;
    rows = '0;
    for (int j = 0; j < CRC_W; j++) begin
      column = span_sum(CRC_W'(1) << j);
      for (int p = 0; p < CRC_W; p++) rows[p][j] = column[p];
    end
    return rows;
  endfunction

  localparam logic [CRC_W-1:0][CRC_W-1:0] SPAN_ROWS = span_matrix();

  // ==========================================================================
  // Hypothesis intake
  // ==========================================================================

  build_state_e state;
  logic         accept;
  hyp_t         build_hyp;

  // building is watched by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         building;
  /* verilator lint_on UNUSEDSIGNAL */

  assign building = (state != BUILD_IDLE) && (state != BUILD_HOLD);

  assign hyp.ready = rst_n && (state == BUILD_IDLE);
  assign accept    = hyp.valid && hyp.ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      build_hyp <= hyp.hyp;
    end
  end

  // ==========================================================================
  // Constant tables
  // ==========================================================================

  logic [POS_GROUP_W-1:0]            issue_group;
  logic [      GROUP-1:0][POS_W-1:0] reliability_position;
  logic [      GROUP-1:0][POS_W-1:0] rank_value;
  logic [      CRC_W-1:0]            crc_row;

  hfs_polar_rom u_rom (
      .clk                 (clk),
      .reliability_group   (issue_group),
      .reliability_position(reliability_position),
      .rank_group          (issue_group),
      .rank_value          (rank_value),
      .crc_index           (build_hyp.a_len),
      .crc_row             (crc_row)
  );

  // ==========================================================================
  // Code size and rate matching
  // ==========================================================================

  logic     [N_LOG2_W-1:0] e_log2;
  logic     [N_LOG2_W-1:0] k_log2;
  logic                    low_rate;
  logic     [N_LOG2_W-1:0] build_log2;
  logic     [  SIZE_W-1:0] code_size;
  // rm_mode is read by the testbench only.
  /* verilator lint_off UNUSEDSIGNAL */
  rm_mode_e                rm_mode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [  SIZE_W-1:0] low_limit;
  logic     [  SIZE_W-1:0] high_limit;
  logic     [  SIZE_W-1:0] front_limit;
  logic     [   CRC_W-1:0] build_crc;
  logic     [   CRC_W-1:0] crc_first;

  logic     [  WIDE_W-1:0] e_wide;
  logic     [  WIDE_W-1:0] k_wide;
  logic     [  WIDE_W-1:0] size_wide;
  logic     [N_LOG2_W-1:0] chosen_log2;
  logic                    repetition;
  logic                    puncturing;
  logic     [  SIZE_W-1:0] front;

  assign e_wide    = WIDE_W'(build_hyp.e_len);
  assign k_wide    = WIDE_W'(build_hyp.k_len);
  assign size_wide = WIDE_W'(code_size);

  // n = max(min(n1, n2, 9), 5) with n1 = c - 1 only for E just above 2^(c-1)
  always_comb begin
    logic                near_power;
    logic [N_LOG2_W-1:0] n1;
    logic [N_LOG2_W-1:0] n2;
    near_power  = (e_log2 != '0) && ((e_wide << 3) <= (WIDE_W'(9) << (e_log2 - N_LOG2_W'(1))));
    n1          = (near_power && low_rate) ? e_log2 - N_LOG2_W'(1) : e_log2;
    n2          = k_log2 + N_LOG2_W'(3);
    chosen_log2 = (n1 < n2) ? n1 : n2;
    if (chosen_log2 > N_LOG2_W'(N_LOG2_MAX)) chosen_log2 = N_LOG2_W'(N_LOG2_MAX);
    if (chosen_log2 < N_LOG2_W'(N_LOG2_MIN)) chosen_log2 = N_LOG2_W'(N_LOG2_MIN);
  end

  // Punctured prefix m < N - E, shortened suffix m >= E, and positions
  // below T. T is ceil((3N - 2E) / 4) or ceil((9N - 4E) / 16).
  always_comb begin
    repetition = e_wide >= size_wide;
    puncturing = !repetition && ((k_wide << 4) <= (e_wide << 3) - e_wide);
    if ((e_wide << 2) >= (size_wide << 1) + size_wide) begin
      front = SIZE_W'(((size_wide << 1) + size_wide - (e_wide << 1) + WIDE_W'(3)) >> 2);
    end else begin
      front = SIZE_W'(((size_wide << 3) + size_wide - (e_wide << 2) + WIDE_W'(15)) >> 4);
    end
  end

  always_ff @(posedge clk) begin
    if (state == BUILD_SIZE) begin
      e_log2   <= ceil_log2(build_hyp.e_len);
      k_log2   <= ceil_log2(E_W'(build_hyp.k_len));
      low_rate <= (k_wide << 4) < (e_wide << 3) + e_wide;
    end

    if (state == BUILD_LOG2) begin
      build_log2 <= chosen_log2;
      code_size  <= SIZE_W'(1) << chosen_log2;
      crc_first  <= crc_row;
    end

    if (state == BUILD_MODE) begin
      rm_mode     <= repetition ? RM_REPETITION : (puncturing ? RM_PUNCTURING : RM_SHORTENING);
      low_limit   <= puncturing ? SIZE_W'(size_wide - e_wide) : '0;
      high_limit  <= (!repetition && !puncturing) ? SIZE_W'(e_wide) : code_size;
      front_limit <= puncturing ? front : '0;
      for (int p = 0; p < CRC_W; p++) begin
        build_crc[p] <= !build_hyp.pbch && ^(crc_first & SPAN_ROWS[p]);
      end
    end
  end

  // ==========================================================================
  // Scan issue
  // ==========================================================================

  // Ranks are scanned from the most reliable group down, positions from
  // group 0 up. Each stage carries its scan kind, so groups of the rank scan
  // still in flight when the mask scan starts are ignored.
  logic                   rank_issue;
  logic                   mask_issue;
  logic                   issue_last;
  logic [POS_GROUP_W-1:0] mask_last_group;
  logic                   threshold_found;
  logic                   pi_built;
  logic                   mask_done;

  assign mask_last_group = POS_GROUP_W'((code_size >> GROUP_W) - SIZE_W'(1));
  assign issue_last      = rank_issue ? (issue_group == '0) : (issue_group == mask_last_group);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_issue  <= 1'b0;
      mask_issue  <= 1'b0;
      issue_group <= '0;
    end else begin
      if (state == BUILD_MODE) begin
        rank_issue  <= 1'b1;
        issue_group <= POS_GROUP_W'(POS_GROUPS - 1);
      end else if (state == BUILD_RANK && threshold_found && pi_built) begin
        rank_issue  <= 1'b0;
        mask_issue  <= 1'b1;
        issue_group <= '0;
      end else if (rank_issue) begin
        rank_issue  <= !issue_last && !threshold_found;
        issue_group <= issue_group - POS_GROUP_W'(1);
      end else if (mask_issue) begin
        mask_issue  <= !issue_last;
        issue_group <= issue_group + POS_GROUP_W'(1);
      end
    end
  end

  // ==========================================================================
  // Eligibility and information test
  // ==========================================================================

  logic                   read_rank;
  logic                   read_mask;
  logic                   read_last;
  logic [POS_GROUP_W-1:0] read_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_rank <= 1'b0;
      read_mask <= 1'b0;
      read_last <= 1'b0;
    end else begin
      read_rank <= rank_issue;
      read_mask <= mask_issue;
      read_last <= issue_last;
    end
  end

  always_ff @(posedge clk) read_group <= issue_group;

  // Codeword position p sits at m = P^-1(p >> (n-5)) * N/32 + (p mod N/32)
  // of the rate-matched order.
  logic [GROUP-1:0] eligible;
  logic [GROUP-1:0] above_threshold;
  logic [POS_W-1:0] threshold;

  always_comb begin
    logic [     POS_W-1:0] position;
    logic [  N_LOG2_W-1:0] shift;
    logic [SUBBLOCK_W-1:0] subblock;
    logic [    SIZE_W-1:0] order;
    logic [     POS_W-1:0] offset_mask;

    shift       = build_log2 - N_LOG2_W'(SUBBLOCK_LOG2);
    offset_mask = ~({POS_W{1'b1}} << shift);
    for (int lane = 0; lane < GROUP; lane++) begin
      position = read_mask ? {read_group, GROUP_W'(lane)} : reliability_position[lane];
      subblock = SUBBLOCK_W'(position >> shift);
      order = (SIZE_W'(SUBBLOCK_INV[subblock]) << shift) | SIZE_W'(position & offset_mask);
      eligible[lane] = (SIZE_W'(position) < code_size) && (order >= low_limit) &&
          (order < high_limit) && (SIZE_W'(position) >= front_limit);
      above_threshold[lane] = rank_value[lane] >= threshold;
    end
  end

  logic                   test_rank;
  logic                   test_mask;
  logic                   test_last;
  logic [POS_GROUP_W-1:0] test_group;
  logic [      GROUP-1:0] test_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_rank <= 1'b0;
      test_mask <= 1'b0;
      test_last <= 1'b0;
    end else begin
      test_rank <= read_rank;
      test_mask <= read_mask;
      test_last <= read_last;
    end
  end

  always_ff @(posedge clk) begin
    test_group <= read_group;
    test_hit   <= read_mask ? (eligible & above_threshold) : eligible;
  end

  // ==========================================================================
  // Rank threshold
  // ==========================================================================

  // The threshold is the rank of the K-th eligible position counted from the
  // most reliable end. Within a group lane 15 holds the highest rank.
  logic [    K_W-1:0] remaining;
  // The bound checker asserts that the scan is never exhausted.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               scan_exhausted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0] hit_count;

  assign hit_count = count_ones(test_hit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      threshold_found <= 1'b0;
      scan_exhausted  <= 1'b0;
      remaining       <= '0;
      threshold       <= '0;
    end else if (state == BUILD_MODE) begin
      threshold_found <= 1'b0;
      scan_exhausted  <= 1'b0;
      remaining       <= build_hyp.k_len;
    end else if (test_rank && !threshold_found) begin
      if (K_W'(hit_count) >= remaining) begin
        threshold_found <= 1'b1;
        for (int lane = 0; lane < GROUP; lane++) begin
          if (test_hit[lane] && K_W'(count_ones(test_hit >> lane)) == remaining) begin
            threshold <= {test_group, GROUP_W'(lane)};
          end
        end
      end else if (test_last) begin
        // Fewer than K eligible positions: every eligible one carries information.
        threshold_found <= 1'b1;
        scan_exhausted  <= 1'b1;
        threshold       <= '0;
      end else begin
        remaining <= remaining - K_W'(hit_count);
      end
    end
  end

  // ==========================================================================
  // Leaf types
  // ==========================================================================

  logic       [      K_MAX-1:0] parity;
  logic       [        K_W-1:0] info_count;
  logic                         leaf_valid;
  logic                         leaf_last;
  logic       [POS_GROUP_W-1:0] leaf_group;
  logic       [      GROUP-1:0] leaf_info;
  logic       [      GROUP-1:0] leaf_parity;
  node_type_e [      GROUP-1:0] leaf_type;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_valid <= 1'b0;
      leaf_last  <= 1'b0;
      info_count <= '0;
    end else begin
      leaf_valid <= test_mask;
      leaf_last  <= test_mask && test_last;
      if (state == BUILD_MODE) begin
        info_count <= '0;
      end else if (test_mask) begin
        info_count <= info_count + K_W'(hit_count);
      end
    end
  end

  // Parity flags of the information indices this group can hold
  always_ff @(posedge clk) begin
    leaf_group  <= test_group;
    leaf_info   <= test_hit;
    leaf_parity <= GROUP'(parity >> info_count);
  end

  always_comb begin
    logic [GROUP_W-1:0] lower_info;
    for (int lane = 0; lane < GROUP; lane++) begin
      lower_info = GROUP_W'(count_ones(leaf_info & GROUP'((1 << lane) - 1)));
      if (!leaf_info[lane]) begin
        leaf_type[lane] = NODE_RATE0;
      end else if (leaf_parity[lower_info]) begin
        leaf_type[lane] = NODE_MIXED;
      end else begin
        leaf_type[lane] = NODE_RATE1;
      end
    end
  end

  assign mask_done = leaf_valid && leaf_last;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic transfer;
  logic read_valid;

  assign transfer = (state == BUILD_HOLD) && (!read_valid || code.done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= BUILD_IDLE;
    end else begin
      case (state)
        BUILD_IDLE: if (accept) state <= BUILD_SIZE;
        BUILD_SIZE: state <= BUILD_LOG2;
        BUILD_LOG2: state <= BUILD_MODE;
        BUILD_MODE: state <= BUILD_RANK;
        BUILD_RANK: if (threshold_found && pi_built) state <= BUILD_MASK;
        BUILD_MASK: if (mask_done) state <= BUILD_TOP;
        BUILD_TOP:  state <= BUILD_HOLD;
        BUILD_HOLD: if (transfer) state <= BUILD_IDLE;
        default:    state <= BUILD_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Interleaver pattern and node types
  // ==========================================================================

  hfs_code_pi_table u_pi_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (accept),
      .k_len     (build_hyp.k_len),
      .built     (pi_built),
      .parity    (parity),
      .transfer  (transfer),
      .info_index(code.info_index),
      .pi        (code.pi)
  );

  hfs_code_node_table u_node_table (
      .clk       (clk),
      .leaf_we   (leaf_valid),
      .leaf_group(leaf_group),
      .leaf_type (leaf_type),
      .top_we    (state == BUILD_TOP),
      .transfer  (transfer),
      .stage_a   (code.node_stage_a),
      .index_a   (code.node_index_a),
      .type_a    (code.node_type_a),
      .stage_b   (code.node_stage_b),
      .index_b   (code.node_index_b),
      .type_b    (code.node_type_b)
  );

  // ==========================================================================
  // Read copy
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else if (transfer) begin
      read_valid <= 1'b1;
    end else if (code.done) begin
      read_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (transfer) begin
      code.hyp      <= build_hyp;
      code.n_log2   <= build_log2;
      code.crc_init <= build_crc;
    end
  end

  assign code.valid = read_valid;

endmodule
