// ----------------------------------------------------------------------------
// hfs_result_fifo_formal.sv : proof harness of the result FIFO
// ----------------------------------------------------------------------------

module hfs_result_fifo_formal
  import hfs_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic [OUT_BEAT_W-1:0] push_data,
    input logic                  push_last,
    input logic                  m_axis_tready,
    input logic                  track
);

  localparam int DEPTH = 16;
  localparam int ORDINAL_W = 5;
  localparam int BEAT_W = OUT_BEAT_W + 1;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  hfs_result_if result ();

  logic [OUT_BEAT_W-1:0] m_axis_tdata;
  logic                  m_axis_tvalid;
  logic                  m_axis_tlast;

  assign result.valid = push_valid;
  assign result.data  = push_data;
  assign result.last  = push_last;

  hfs_result_fifo u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .result       (result.dst),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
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
  // Tracked beat
  // ==========================================================================
  // Every accepted beat gets an ordinal on entry and on exit. One beat,
  // picked freely, is remembered with its ordinal, so the proof covers every
  // beat and shows that the n-th beat to leave is the n-th that entered.
  // Five ordinal bits are enough, because at most 16 beats are in flight.

  logic                 push;
  logic                 pop;
  logic [ORDINAL_W-1:0] pushed_q;
  logic [ORDINAL_W-1:0] popped_q;
  logic [ORDINAL_W-1:0] occupancy;
  logic                 tracking_q;
  logic [ORDINAL_W-1:0] tracked_ordinal_q;
  logic [   BEAT_W-1:0] tracked_beat_q;
  logic                 tracked_out;

  assign push        = result.valid && result.ready;
  assign pop         = m_axis_tvalid && m_axis_tready;
  assign occupancy   = pushed_q - popped_q;
  assign tracked_out = pop && tracking_q && (popped_q == tracked_ordinal_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q          <= '0;
      popped_q          <= '0;
      tracking_q        <= 1'b0;
      tracked_ordinal_q <= '0;
      tracked_beat_q    <= '0;
    end else begin
      pushed_q <= pushed_q + ORDINAL_W'(push);
      popped_q <= popped_q + ORDINAL_W'(pop);
      if (push && track && !tracking_q) begin
        tracking_q        <= 1'b1;
        tracked_ordinal_q <= pushed_q;
        tracked_beat_q    <= {push_last, push_data};
      end else if (tracked_out) begin
        tracking_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q) begin
      // Output idle through reset
      if (!rst_n) begin
        assert (!m_axis_tvalid);
      end

      if (rst_n) begin
        // Level, empty flag and ready
        assert (occupancy <= ORDINAL_W'(DEPTH));
        assert (result.empty == (occupancy == '0));
        assert (result.ready == (occupancy != ORDINAL_W'(DEPTH)));
        assert (m_axis_tvalid == (occupancy != '0));

        // Order, loss and duplication
        if (tracking_q) begin
          assert (ORDINAL_W'(tracked_ordinal_q - popped_q) < occupancy);
        end
        if (tracked_out) begin
          assert ({m_axis_tlast, m_axis_tdata} == tracked_beat_q);
        end

        // The pointers follow the ordinals and the tracked beat stays in its
        // slot, which induction needs.
        assert (u_dut.count_q == occupancy);
        assert (u_dut.write_ptr_q == pushed_q[3:0]);
        assert (u_dut.read_ptr_q == popped_q[3:0]);
        if (tracking_q) begin
          assert (u_dut.u_storage.storage[tracked_ordinal_q[3:0]] == tracked_beat_q);
        end
      end

      // Beat held under backpressure
      if (rst_n && $past(rst_n) && $past(m_axis_tvalid) && !$past(m_axis_tready)) begin
        assert (m_axis_tvalid);
        assert (m_axis_tdata == $past(m_axis_tdata));
        assert (m_axis_tlast == $past(m_axis_tlast));
      end

      // A beat offered during reset is never kept
      if (rst_n && !$past(rst_n)) begin
        assert (result.empty);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (!result.ready);
      cover (tracked_out && (tracked_ordinal_q == 5'd20));
      cover ((occupancy == 5'd15) && push && !m_axis_tready);
    end
  end

endmodule
