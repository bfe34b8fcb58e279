// ----------------------------------------------------------------------------
// hfs_rate_recovery.sv : candidate soft bits into channel LLRs
// ----------------------------------------------------------------------------

module hfs_rate_recovery
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hfs_hyp_if.dst       hyp,
    hfs_cce_rd_if.reader rd,
    hfs_chan_if.writer   chan
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int OFFSET_W = E_W + 2;
  localparam int GROUP_W = N_LOG2_MAX - 4;
  localparam int SPAN_W = $clog2(ROW_LLRS) + 1;
  localparam int QUAD_ROWS_W = N_LOG2_MAX - 2;
  localparam int SUM_W = LLR_W + 1;
  localparam int SHIFT_W = 3;
  localparam int WIDE_W = 16;

  // Sub-block pattern P, eight entries a row
  localparam logic [4:0] SUBBLOCK_PATTERN[SUBBLOCKS/8][8] = '{
      '{5'd0, 5'd1, 5'd2, 5'd4, 5'd3, 5'd5, 5'd6, 5'd7},
      '{5'd8, 5'd16, 5'd9, 5'd17, 5'd10, 5'd18, 5'd11, 5'd19},
      '{5'd12, 5'd20, 5'd13, 5'd21, 5'd14, 5'd22, 5'd15, 5'd23},
      '{5'd24, 5'd25, 5'd26, 5'd28, 5'd27, 5'd29, 5'd30, 5'd31}
  };

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SIZE,
    ST_MODE,
    ST_WAIT,
    ST_FILL,
    ST_DRAIN
  } state_e;

  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [LLR_W-1:0] llr_t;

  // ceil(log2 x), zero for x of zero or one
  function automatic logic [N_LOG2_W-1:0] ceil_log2(logic [E_W-1:0] x);
    logic [E_W-1:0] below;
    ceil_log2 = '0;
    below     = x - 1'b1;
    if (x > 1) begin
      for (int bit_index = 0; bit_index < E_W; bit_index++) begin
        if (below[bit_index]) ceil_log2 = N_LOG2_W'(bit_index + 1);
      end
    end
  endfunction

  // Saturate to the symmetric LLR range
  function automatic llr_t saturate(logic signed [SUM_W-1:0] total);
    if (total > SUM_W'(LLR_MAX)) saturate = llr_t'(LLR_MAX);
    else if (total < -SUM_W'(LLR_MAX)) saturate = -llr_t'(LLR_MAX);
    else saturate = llr_t'(total);
  endfunction

  // Channel row and column of quad `quad` of output group `step_group`. The
  // group counts 16 positions of the sub-block interleaved sequence, so a
  // punctured candidate's offset is already in it.
  typedef struct packed {
    logic [CHAN_ROW_W-1:0] row;
    logic [1:0]            column;
  } place_t;

  function automatic place_t quad_place(logic [GROUP_W-1:0] step_group, logic [SHIFT_W-1:0] shift,
                                        logic [1:0] quad);
    logic [N_LOG2_MAX-1:0] position;
    logic [N_LOG2_MAX-1:0] in_block;
    logic [           4:0] block;
    position          = {step_group, quad, 2'b00};
    block             = 5'(position >> shift);
    in_block          = position & ((N_LOG2_MAX'(1) << shift) - 1'b1);
    position          = (N_LOG2_MAX'(SUBBLOCK_PATTERN[block[4:3]][block[2:0]]) << shift) | in_block;
    quad_place.row    = position[N_LOG2_MAX-1:4];
    quad_place.column = position[3:2];
  endfunction

  // ==========================================================================
  // Hypothesis intake and code size
  // ==========================================================================

  state_e                    state;
  logic     [       E_W-1:0] e_len;
  logic     [       K_W-1:0] k_len;
  logic     [CCE_QUAD_W-1:0] base_quad;
  logic     [  N_LOG2_W-1:0] n_log2;
  logic                      puncture_rate;
  rm_mode_e                  mode;
  offset_t                   code_len;
  offset_t                   punctured;
  logic     [ QUAD_ROWS_W:0] code_quads;
  logic     [   GROUP_W-1:0] last_group;

  logic                      accept;
  logic                      fill_start;
  logic                      step_valid;
  logic                      step_done;

  assign hyp.ready = (state == ST_IDLE);
  assign accept    = hyp.valid & hyp.ready;

  // The soft-bit span follows from E, K and the first CCE alone
  logic unused_hyp_fields;
  assign unused_hyp_fields = ^{
    hyp.hyp.tag,
    hyp.hyp.pbch,
    hyp.hyp.list_size,
    hyp.hyp.agg_level,
    hyp.hyp.a_len,
    hyp.hyp.rnti_set
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE:  if (accept) state <= ST_SIZE;
        ST_SIZE:  state <= ST_MODE;
        ST_MODE:  state <= ST_WAIT;
        ST_WAIT:  if (fill_start) state <= ST_FILL;
        ST_FILL:  if (step_done) state <= ST_DRAIN;
        ST_DRAIN: if (chan.fill_done) state <= ST_IDLE;
        default:  state <= ST_IDLE;
      endcase
    end
  end

  // Hypothesis latch, 27 quads per CCE
  always_ff @(posedge clk) begin
    if (accept) begin
      e_len <= hyp.hyp.e_len;
      k_len <= hyp.hyp.k_len;
      base_quad <= (CCE_QUAD_W'(hyp.hyp.first_cce) << 4) + (CCE_QUAD_W'(hyp.hyp.first_cce) << 3)
          + (CCE_QUAD_W'(hyp.hyp.first_cce) << 1) + CCE_QUAD_W'(hyp.hyp.first_cce);
    end
  end

  // Mother code length, integer form
  logic [N_LOG2_W-1:0] e_log2;
  logic [N_LOG2_W-1:0] n1;
  logic [N_LOG2_W-1:0] n2;
  logic [N_LOG2_W-1:0] n_min;
  logic [  WIDE_W-1:0] e_times_8;
  logic [  WIDE_W-1:0] e_times_9;
  logic [  WIDE_W-1:0] k_times_16;

  always_comb begin
    e_log2     = ceil_log2(e_len);
    e_times_8  = WIDE_W'(e_len) << 3;
    e_times_9  = e_times_8 + WIDE_W'(e_len);
    k_times_16 = WIDE_W'(k_len) << 4;
  end

  // n1 drops by one for E just above a power of two at a low rate
  always_comb begin
    n1 = e_log2;
    if (e_log2 != 0 && e_times_8 <= (WIDE_W'(9) << (e_log2 - 1'b1)) && k_times_16 < e_times_9) begin
      n1 = e_log2 - 1'b1;
    end
    n2 = ceil_log2(E_W'(k_len)) + N_LOG2_W'(3);

    n_min = (n1 < n2) ? n1 : n2;
    if (n_min > N_LOG2_W'(N_LOG2_MAX)) n_min = N_LOG2_W'(N_LOG2_MAX);
    if (n_min < N_LOG2_W'(N_LOG2_MIN)) n_min = N_LOG2_W'(N_LOG2_MIN);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_log2        <= N_LOG2_W'(N_LOG2_MAX);
      puncture_rate <= 1'b0;
    end else if (state == ST_SIZE) begin
      n_log2        <= n_min;
      puncture_rate <= (k_times_16 <= (e_times_8 - WIDE_W'(e_len)));
    end
  end

  // ==========================================================================
  // Rate-matching mode
  // ==========================================================================

  offset_t               mother_len;
  logic    [SHIFT_W-1:0] block_shift;

  assign mother_len  = offset_t'(1) <<< n_log2;
  assign block_shift = SHIFT_W'(n_log2 - N_LOG2_W'(N_LOG2_MIN));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode <= RM_REPETITION;
    end else if (state == ST_MODE) begin
      if (offset_t'(e_len) >= mother_len) mode <= RM_REPETITION;
      else if (puncture_rate) mode <= RM_PUNCTURING;
      else mode <= RM_SHORTENING;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_len   <= '0;
      punctured  <= '0;
      code_quads <= '0;
      last_group <= '0;
    end else if (state == ST_MODE) begin
      code_len   <= mother_len;
      punctured  <= mother_len - offset_t'(e_len);
      code_quads <= (QUAD_ROWS_W + 1)'(mother_len >> 2);
      last_group <= GROUP_W'((mother_len >> 4) - 1'b1);
    end
  end

  // ==========================================================================
  // Step generator
  // ==========================================================================
  // One step reads 16 soft bits for output group t. Repetition visits the
  // copies of a group in ascending order before moving on, so each group is
  // written once. k_start is the soft-bit index of lane 0 of the step, and
  // lanes outside 0 to E-1 take the fill value. A step moves into the fetch
  // register whenever that register is empty, reads nothing or is granted.
  //
  // At N = 128 and 256 two quads of a step can fall in one channel column.
  // Such a step is marked double and written over two cycles, and the fetch
  // register stays empty for one cycle after it leaves, so the write stage
  // gets its second cycle however long the grant took.

  logic    [    GROUP_W-1:0] group;
  offset_t                   k_group;
  offset_t                   k_start;
  logic    [ CCE_QUAD_W-1:0] address;
  logic                      first_copy;

  offset_t                   room;
  offset_t                   next_k_group;
  offset_t                   next_read_k;
  logic    [     SPAN_W-1:0] lane_low;
  logic    [     SPAN_W-1:0] lane_high;
  logic                      step_read;
  logic                      copy_last;
  logic                      group_last;
  logic                      fetch_free;
  logic                      fetch_gap;
  logic                      advance;
  logic                      step_double;

  // The step needs only the columns of its quads
  /* verilator lint_off UNUSEDSIGNAL */
  place_t  [CHAN_GROUPS-1:0] step_place;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                      fetch_valid;
  logic                      fetch_double;

  assign step_valid = (state == ST_FILL);
  assign fill_start = (state == ST_WAIT) && !chan.full;
  assign fetch_free = !rd.re || rd.grant;
  assign fetch_gap  = fetch_valid && fetch_double;
  assign advance    = step_valid && fetch_free && !fetch_gap;

  // Two quads of the step in one column
  always_comb begin
    for (int quad = 0; quad < CHAN_GROUPS; quad++) begin
      step_place[quad] = quad_place(group, block_shift, 2'(quad));
    end
    step_double = 1'b0;
    for (int first = 0; first < CHAN_GROUPS; first++) begin
      for (int second = first + 1; second < CHAN_GROUPS; second++) begin
        if (step_place[first].column == step_place[second].column) step_double = 1'b1;
      end
    end
  end

  always_comb begin
    // Lanes lane_low to lane_high-1 carry soft bits
    room = offset_t'(e_len) - k_start;
    if (k_start >= 0) lane_low = '0;
    else if (k_start <= -offset_t'(ROW_LLRS)) lane_low = SPAN_W'(ROW_LLRS);
    else lane_low = SPAN_W'(-k_start);
    if (room <= 0) lane_high = '0;
    else if (room >= offset_t'(ROW_LLRS)) lane_high = SPAN_W'(ROW_LLRS);
    else lane_high = SPAN_W'(room);
    step_read = lane_high > lane_low;

    copy_last = (mode != RM_REPETITION) || (k_start + code_len >= offset_t'(e_len));
    group_last = (group == last_group);
    step_done = advance && copy_last && group_last;

    // First soft bit of the next group, clamped at the candidate start
    next_k_group = k_group + offset_t'(ROW_LLRS);
    next_read_k = (next_k_group > 0) ? next_k_group : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group      <= '0;
      k_group    <= '0;
      k_start    <= '0;
      address    <= '0;
      first_copy <= 1'b0;
    end else if (fill_start) begin
      group      <= '0;
      k_group    <= (mode == RM_PUNCTURING) ? -punctured : '0;
      k_start    <= (mode == RM_PUNCTURING) ? -punctured : '0;
      address    <= base_quad;
      first_copy <= 1'b1;
    end else if (advance && copy_last) begin
      group      <= group + 1'b1;
      k_group    <= next_k_group;
      k_start    <= next_k_group;
      address    <= base_quad + CCE_QUAD_W'(next_read_k >>> 2);
      first_copy <= 1'b1;
    end else if (advance) begin
      k_start    <= k_start + code_len;
      address    <= address + CCE_QUAD_W'(code_quads);
      first_copy <= 1'b0;
    end
  end

  // ==========================================================================
  // Fetch
  // ==========================================================================
  // The request comes from flops and holds until granted. Only this register
  // and the step generator wait for a grant, because the data of a granted
  // read lasts one cycle and the stages behind never stall.

  logic                  fetch_read;
  logic [CCE_QUAD_W-1:0] fetch_quad;
  logic                  fetch_first;
  logic                  fetch_last;
  logic                  fetch_final;
  logic [   GROUP_W-1:0] fetch_group;
  logic [    SPAN_W-1:0] fetch_low;
  logic [    SPAN_W-1:0] fetch_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid  <= 1'b0;
      fetch_read   <= 1'b0;
      fetch_quad   <= '0;
      fetch_first  <= 1'b0;
      fetch_last   <= 1'b0;
      fetch_final  <= 1'b0;
      fetch_double <= 1'b0;
      fetch_group  <= '0;
      fetch_low    <= '0;
      fetch_high   <= '0;
    end else if (fetch_free) begin
      fetch_valid  <= advance;
      fetch_read   <= advance && step_read;
      fetch_quad   <= address;
      fetch_first  <= first_copy;
      fetch_last   <= copy_last;
      fetch_final  <= group_last;
      fetch_double <= step_double;
      fetch_group  <= group;
      fetch_low    <= step_read ? lane_low : SPAN_W'(ROW_LLRS);
      fetch_high   <= lane_high;
    end
  end

  assign rd.re   = fetch_read;
  assign rd.quad = fetch_quad;

  // ==========================================================================
  // Read and capture
  // ==========================================================================
  // The macro output of a granted read is captured at the end of the read
  // cycle, and the lane select works from the captured copy.

  logic                              read_valid;
  logic                              capture;
  logic                              read_first;
  logic                              read_last;
  logic                              read_final;
  logic                              read_double;
  logic [ GROUP_W-1:0]               read_group;
  logic [  SPAN_W-1:0]               read_low;
  logic [  SPAN_W-1:0]               read_high;
  logic [ROW_LLRS-1:0][LLR_IN_W-1:0] captured;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      capture    <= 1'b0;
    end else begin
      read_valid <= fetch_valid && fetch_free;
      capture    <= rd.grant;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_first  <= 1'b0;
      read_last   <= 1'b0;
      read_final  <= 1'b0;
      read_double <= 1'b0;
      read_group  <= '0;
      read_low    <= '0;
      read_high   <= '0;
    end else begin
      read_first  <= fetch_first;
      read_last   <= fetch_last;
      read_final  <= fetch_final;
      read_double <= fetch_double;
      read_group  <= fetch_group;
      read_low    <= fetch_low;
      read_high   <= fetch_high;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      captured <= rd.data;
    end
  end

  // ==========================================================================
  // Lane select
  // ==========================================================================
  // A step that starts before the candidate reads from its first quad, and
  // the data moves up by whole quads.

  logic                select_valid;
  logic                select_first;
  logic                select_last;
  logic                select_final;
  logic                select_double;
  logic [ GROUP_W-1:0] select_group;
  logic [  SPAN_W-1:0] select_low;
  logic [  SPAN_W-1:0] select_high;
  llr_t                fill_value;
  llr_t [ROW_LLRS-1:0] lane_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
    end else begin
      select_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_first  <= 1'b0;
      select_last   <= 1'b0;
      select_final  <= 1'b0;
      select_double <= 1'b0;
      select_group  <= '0;
      select_low    <= '0;
      select_high   <= '0;
    end else if (read_valid) begin
      select_first  <= read_first;
      select_last   <= read_last;
      select_final  <= read_final;
      select_double <= read_double;
      select_group  <= read_group;
      select_low    <= read_low;
      select_high   <= read_high;
    end
  end

  assign fill_value = (mode == RM_SHORTENING) ? llr_t'(LLR_MAX) : '0;

  always_comb begin
    for (int lane = 0; lane < ROW_LLRS; lane++) begin
      int source;
      source = lane - int'(select_low[SPAN_W-2:2]) * QUAD_LLRS;
      lane_value[lane] = fill_value;
      if (SPAN_W'(lane) >= select_low && SPAN_W'(lane) < select_high && source >= 0) begin
        lane_value[lane] = llr_t'($signed(captured[source[3:0]]));
      end
    end
  end

  // ==========================================================================
  // Sub-block interleaver
  // ==========================================================================
  // Quad g of group t holds y[16t+4g .. 16t+4g+3], which stays inside one
  // sub-block for every N of 128 and above. A quad whose column an earlier
  // quad of the step already takes is late and goes in the second cycle.

  logic [CHAN_GROUPS-1:0][CHAN_ROW_W-1:0] row_of_quad;
  logic [CHAN_GROUPS-1:0][           1:0] column_of_quad;
  logic [CHAN_GROUPS-1:0]                 late_of_quad;

  always_comb begin
    for (int quad = 0; quad < CHAN_GROUPS; quad++) begin
      place_t place;
      place                = quad_place(select_group, block_shift, 2'(quad));
      row_of_quad[quad]    = place.row;
      column_of_quad[quad] = place.column;
    end
    for (int quad = 0; quad < CHAN_GROUPS; quad++) begin
      late_of_quad[quad] = 1'b0;
      for (int earlier = 0; earlier < quad; earlier++) begin
        if (column_of_quad[earlier] == column_of_quad[quad]) late_of_quad[quad] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Combine and write
  // ==========================================================================

  logic                                   write_valid;
  logic                                   write_first;
  logic                                   write_last;
  logic                                   write_final;
  logic                                   write_double;
  logic                                   write_second;
  logic                                   write_now;
  llr_t [   ROW_LLRS-1:0]                 write_value;
  logic [CHAN_GROUPS-1:0][CHAN_ROW_W-1:0] write_row;
  logic [CHAN_GROUPS-1:0][           1:0] write_column;
  logic [CHAN_GROUPS-1:0]                 write_late;
  llr_t [   ROW_LLRS-1:0]                 sum;
  llr_t [   ROW_LLRS-1:0]                 sum_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid  <= 1'b0;
      write_second <= 1'b0;
    end else begin
      write_valid  <= select_valid;
      write_second <= write_valid && write_last && write_double;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_first  <= 1'b0;
      write_last   <= 1'b0;
      write_final  <= 1'b0;
      write_double <= 1'b0;
    end else if (select_valid) begin
      write_first  <= select_first;
      write_last   <= select_last;
      write_final  <= select_final;
      write_double <= select_double;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      write_value  <= lane_value;
      write_row    <= row_of_quad;
      write_column <= column_of_quad;
      write_late   <= late_of_quad;
    end
  end

  // Copies add in ascending order and saturate after each addition
  always_comb begin
    for (int lane = 0; lane < ROW_LLRS; lane++) begin
      if (write_first) begin
        sum_next[lane] = write_value[lane];
      end else begin
        sum_next[lane] = saturate(SUM_W'(sum[lane]) + SUM_W'(write_value[lane]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      sum <= sum_next;
    end
  end

  // Quad crossbar
  // A double step has no copies to combine, so sum_next still holds its
  // values in the second cycle.
  assign write_now = (write_valid && write_last) || write_second;

  always_comb begin
    for (int column = 0; column < CHAN_COLUMNS; column++) begin
      chan.we[column]    = 1'b0;
      chan.wrow[column]  = '0;
      chan.wdata[column] = '0;
      for (int quad = 0; quad < CHAN_GROUPS; quad++) begin
        if (write_column[quad] == 2'(column) && write_late[quad] == write_second) begin
          chan.we[column]    = write_now;
          chan.wrow[column]  = write_row[quad];
          chan.wdata[column] = sum_next[quad*QUAD_LLRS+:QUAD_LLRS];
        end
      end
    end
  end

  assign chan.fill_done = write_final && ((write_valid && write_last && !write_double) || write_second);

endmodule
