// ----------------------------------------------------------------------------
// hfs_cce_buffer_formal.sv : proof harness of the CCE buffer
// ----------------------------------------------------------------------------

module hfs_cce_buffer_formal
  import hfs_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic [ IN_BEAT_W-1:0]                             s_axis_tdata,
    input logic                                              s_axis_tvalid,
    input logic                                              s_axis_tlast,
    input logic                                              discard,
    input logic                                              take,
    input logic                                              job_end,
    input logic                                              read,
    input logic [CCE_QUAD_W-1:0]                             read_quad,
    input logic                                              core_read,
    input logic [CCE_QUAD_W-1:0]                             watched_quad,
    input logic [           1:0][ROW_LLRS-1:0][LLR_IN_W-1:0] other_rows
);

  localparam int QUAD_W = QUAD_LLRS * LLR_IN_W;
  localparam int ROW_QUADS = ROW_LLRS / QUAD_LLRS;
  localparam int BEAT_W = 9;
  localparam int OFFSET_W = CCE_QUAD_W + 1;
  localparam logic [BEAT_W-1:0] LAST_STORED = BEAT_W'(MAX_BEATS - 1);
  localparam logic [BEAT_W-1:0] BEAT_CAP = BEAT_W'(MAX_BEATS + 1);

  typedef logic [ROW_QUADS-1:0][QUAD_W-1:0] row_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  hfs_stream_if stream ();
  hfs_cce_rd_if rd ();
  hfs_store_if store ();

  logic s_axis_tready;
  logic hold_q;

  assign stream.discard = discard;
  assign stream.take    = take;
  assign stream.hold    = hold_q;
  assign rd.re          = read;
  assign rd.quad        = read_quad;

  hfs_cce_buffer u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .stream       (stream.buffer),
      .rd           (rd.buffer),
      .store        (store.buffer)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  // The initial value marks the first step of every trace, which is held in
  // reset. Nothing else in the harness or the unit relies on initial values.

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Job side
  // ==========================================================================
  // A job takes a loaded buffer and holds it until it ends. DISCARD comes
  // from software while no job runs. Rate recovery reads only while the
  // buffer is held, and a request holds until granted. The watched quad is
  // chosen freely and then held.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else if (take) begin
      hold_q <= 1'b1;
    end else if (job_end) begin
      hold_q <= 1'b0;
    end
  end

  always_comb begin
    if (take) begin
      assume (stream.loaded && !hold_q);
    end
    if (discard) begin
      assume (!hold_q && !take);
    end
    if (job_end) begin
      assume (hold_q);
    end
    if (read) begin
      assume (hold_q);
    end
    assume (32'(watched_quad) < CCE_QUADS);
  end

  always_ff @(posedge clk) begin
    if (started_q) begin
      assume (watched_quad == $past(watched_quad));
      if (rst_n && $past(rst_n && read && !rd.grant)) begin
        assume (read && (read_quad == $past(read_quad)));
      end
    end
  end

  // ==========================================================================
  // Store model
  // ==========================================================================
  // The core wins the read port whenever it reads. Only the row that holds
  // the watched quad is kept, and every other row reads as a free value, so
  // the buffer cannot rely on anything but that row.

  logic [STORE_ROW_W-1:0] watched_row;
  logic [            1:0] watched_slot;
  row_t                   model_row_q;
  row_t                   read_row_q;
  logic                   read_low_watched_q;
  logic                   read_high_watched_q;

  assign watched_row  = watched_quad[CCE_QUAD_W-1:2];
  assign watched_slot = watched_quad[1:0];
  assign store.grant  = store.re && !core_read;

  always_ff @(posedge clk) begin
    if (store.we && !store.locked && (store.waddr == watched_row)) begin
      model_row_q <= store.wdata;
    end
    if (store.grant) begin
      read_row_q <= model_row_q;
      read_low_watched_q <= (store.raddr == watched_row);
      read_high_watched_q <= ((STORE_ROW_W + 1)'(store.raddr) + 1'b1 == (STORE_ROW_W + 1)'(watched_row));
    end
  end

  assign store.rdata[0] = read_low_watched_q ? read_row_q : other_rows[0];
  assign store.rdata[1] = read_high_watched_q ? read_row_q : other_rows[1];

  // ==========================================================================
  // Reference stream state
  // ==========================================================================
  // beats_q counts the beats of the stream in progress and stops one past the
  // last stored beat, which is all the rules below need.

  logic                   accept;
  logic                   stored;
  logic [     BEAT_W-1:0] beats_q;
  logic [     BEAT_W-1:0] stored_beats;
  logic [     BEAT_W+3:0] stored_llrs;
  logic                   loaded_q;
  logic [CCE_COUNT_W-1:0] cce_count_q;
  logic [CCE_COUNT_W-1:0] whole_cces;
  logic [     BEAT_W-1:0] beats_next;
  logic                   row_open;

  assign accept   = s_axis_tvalid && s_axis_tready;
  assign stored   = accept && (beats_q <= LAST_STORED);
  assign row_open = beats_q[0] && (beats_q <= BEAT_W'(MAX_BEATS));

  // Whole CCEs of the stream so far, this beat included, capped at 32
  always_comb begin
    beats_next   = (beats_q < BEAT_CAP) ? beats_q + 1'b1 : beats_q;
    stored_beats = (beats_next > BEAT_W'(MAX_BEATS)) ? BEAT_W'(MAX_BEATS) : beats_next;
    stored_llrs  = (BEAT_W + 4)'(stored_beats) * (BEAT_W + 4)'(LLRS_PER_BEAT);
    whole_cces   = CCE_COUNT_W'(stored_llrs / (BEAT_W + 4)'(LLRS_PER_CCE));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q     <= '0;
      loaded_q    <= 1'b0;
      cce_count_q <= '0;
    end else if (accept) begin
      beats_q <= s_axis_tlast ? '0 : beats_next;
      if (s_axis_tlast) begin
        loaded_q    <= 1'b1;
        cce_count_q <= whole_cces;
      end
    end else if (take) begin
      loaded_q <= 1'b0;
    end else if (discard && loaded_q) begin
      loaded_q    <= 1'b0;
      cce_count_q <= '0;
    end
  end

  // ==========================================================================
  // Reference quad
  // ==========================================================================
  // Beat b stores quads 2b and 2b+1 while b is below 432. A last beat of even
  // index also clears quads 2b+2 and 2b+3, the zero half of its row. The
  // watched quad is pending while its beat waits in the low half for the
  // beat that completes the row.

  logic              watched_valid_q;
  logic              watched_pending_q;
  logic [QUAD_W-1:0] watched_data_q;
  logic              watched_store;
  logic              watched_pad;

  assign watched_store = stored && (beats_q == BEAT_W'(watched_quad >> 1));
  assign watched_pad = stored && s_axis_tlast && !beats_q[0]
      && (beats_q + 1'b1 == BEAT_W'(watched_quad >> 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_valid_q   <= 1'b0;
      watched_pending_q <= 1'b0;
    end else begin
      if (watched_store || watched_pad) begin
        watched_valid_q <= 1'b1;
      end
      if (watched_store && !beats_q[0] && !s_axis_tlast) begin
        watched_pending_q <= 1'b1;
      end else if (store.we && (store.waddr == watched_row)) begin
        watched_pending_q <= 1'b0;
      end
    end
    if (watched_store) begin
      watched_data_q <= s_axis_tdata[watched_quad[0]*QUAD_W+:QUAD_W];
    end else if (watched_pad) begin
      watched_data_q <= '0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [CCE_QUAD_W-1:0] read_quad_q;
  logic [  OFFSET_W-1:0] past_quad;
  logic [  OFFSET_W-1:0] watched_offset;
  logic                  beyond_store;

  always_ff @(posedge clk) begin
    read_quad_q <= read_quad;
  end

  assign past_quad      = OFFSET_W'(read_quad_q);
  assign watched_offset = OFFSET_W'(watched_quad) - past_quad;
  assign beyond_store   = 32'(read_quad) >= CCE_QUADS;

  always_ff @(posedge clk) begin
    if (started_q) begin
      if (!rst_n) begin
        assert (!s_axis_tready);
      end

      if (rst_n) begin
        // Ready rule and load state
        assert (s_axis_tready == (!stream.loaded && !hold_q));
        assert (stream.loaded == loaded_q);
        assert (stream.receiving == (beats_q != '0));
        assert (stream.cce_count == cce_count_q);
        assert (!(stream.loaded && stream.receiving));

        // Row writes with the beat that completes a row or ends the stream
        assert (store.locked == hold_q);
        assert (store.we == (stored && (beats_q[0] || s_axis_tlast)));
        if (store.we) begin
          assert (32'(store.waddr) == 32'(beats_q >> 1));
          assert (32'(store.waddr) < STORE_ROWS);
          assert (!stream.loaded && !hold_q);
          if (!beats_q[0]) begin
            assert (store.wdata[ROW_LLRS-1:ROW_LLRS/2] == '0);
          end
        end

        // Reads take the port only inside the store and after the last row
        assert (store.re == (read && !beyond_store));
        assert (rd.grant == (read && (!core_read || beyond_store)));
        if (store.re) begin
          assert (32'(store.raddr) == 32'(read_quad >> 2));
          assert (!row_open);
        end
      end

      // Error exactly on the first beat past 432
      if (rst_n && $past(rst_n)) begin
        assert (stream.stream_error == $past(accept && (beats_q == BEAT_W'(MAX_BEATS))));
      end

      // Granted reads return the last stored data, zero past the store
      if (rst_n && $past(rst_n && rd.grant)) begin
        for (int quad = 0; quad < ROW_QUADS; quad++) begin
          if (past_quad + OFFSET_W'(quad) >= OFFSET_W'(CCE_QUADS)) begin
            assert (rd.data[quad*QUAD_LLRS+:QUAD_LLRS] == '0);
          end
          if ((watched_offset == OFFSET_W'(quad)) && $past(watched_valid_q)) begin
            assert (rd.data[quad*QUAD_LLRS+:QUAD_LLRS] == $past(watched_data_q));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Induction helpers
  // ==========================================================================
  // The intake counters follow the reference beat count. A watched quad that
  // is not pending sits in the model row, and a pending one in the buffer's
  // low half.

  logic [BEAT_W-1:0] capped_beats;
  logic [BEAT_W+3:0] capped_llrs;
  row_t              pending_half;

  assign capped_beats = (beats_q > BEAT_W'(MAX_BEATS)) ? BEAT_W'(MAX_BEATS) : beats_q;
  assign capped_llrs  = (BEAT_W + 4)'(capped_beats) * (BEAT_W + 4)'(LLRS_PER_BEAT);
  assign pending_half = row_t'(u_dut.low_half);

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (beats_q <= BEAT_CAP);
      assert (32'(u_dut.beat_count) == 32'(beats_q));
      assert (32'(u_dut.cce_run) == 32'(capped_llrs / (BEAT_W + 4)'(LLRS_PER_CCE)));
      assert (32'(u_dut.cce_fill) == 32'(capped_llrs % (BEAT_W + 4)'(LLRS_PER_CCE)));
      assert (stream.cce_count <= CCE_COUNT_W'(CCE_DEPTH));
      if (stream.loaded || hold_q) begin
        assert (beats_q == '0);
      end
      assert (watched_pending_q == (row_open && !watched_slot[1]
                                    && (32'(beats_q) == 32'(watched_quad >> 1) + 1)));
      if (watched_pending_q) begin
        assert (watched_valid_q);
        assert (pending_half[watched_slot] == watched_data_q);
      end else if (watched_valid_q) begin
        assert (model_row_q[watched_slot] == watched_data_q);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      cover (stream.loaded && (stream.cce_count == 6'd1));
      cover ($past(
          rd.grant && watched_valid_q
      ) && (watched_offset == 11'd2) && (watched_data_q != '0));
      cover ($past(read && !rd.grant) && rd.grant);
      cover ($past(watched_pad) && stream.loaded && (watched_slot == 2'd2));
      cover ($past(discard) && $past(stream.loaded) && !stream.loaded);
    end
  end

endmodule
