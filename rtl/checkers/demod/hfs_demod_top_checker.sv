// ----------------------------------------------------------------------------
// hfs_demod_top_checker.sv : demodulator stream and store ownership checks
// ----------------------------------------------------------------------------

module hfs_demod_top_checker
  import hfs_demod_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   pready,
    // Input stream
    input logic [  IN_BEAT_W-1:0] s_axis_tdata,
    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic                   s_axis_tlast,
    // Output stream
    input logic [ OUT_BEAT_W-1:0] m_axis_tdata,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic                   m_axis_tlast,
    // Load and image state
    input logic                   loading,
    input logic                   cancel,
    input logic                   draining,
    input logic                   imaging,
    input logic                   image_done,
    input logic                   take,
    input logic [      CCE_W-1:0] n_cce,
    // Ring occupancy
    input logic                   ring_write,
    input logic [ RING_PTR_W-1:0] ring_written,
    input logic [ RING_PTR_W-1:0] ring_released,
    // Store port
    input logic                   store_write,
    input logic [STORE_ROW_W-1:0] store_write_row,
    input logic                   store_read,
    input logic [STORE_ROW_W-1:0] store_read_row
);

  localparam int PACKET_W = 10;

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Checked in reset, so no transfer completes while rst_n is low
  a_no_input_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_no_output_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  a_no_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  // ==========================================================================
  // Input stream
  // ==========================================================================

  // Master side, checks the testbench
  a_input_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ));

  a_input_ready_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |-> loading);

  a_drain_takes_every_beat :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> s_axis_tready);

  // ==========================================================================
  // Output stream
  // ==========================================================================

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  a_tlast_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tlast |-> m_axis_tvalid);

  a_output_in_image :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> imaging);

  a_image_done_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      image_done |-> m_axis_tvalid && m_axis_tready && m_axis_tlast);

  a_last_gives_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tlast |-> image_done);

  // An image is ceil(108 N_CCE / 8) beats of the shadow N_CCE.
  logic [PACKET_W-1:0] beat_q;
  logic [PACKET_W-1:0] packet_beats;

  assign packet_beats = PACKET_W'((CCE_LLRS * 32'(n_cce) + OUT_LLRS - 1) / OUT_LLRS);

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      beat_q <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  a_packet_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready |-> m_axis_tlast == (beat_q + 1'b1 == packet_beats));

  a_take_between_images :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !imaging);

  // ==========================================================================
  // Ring occupancy
  // ==========================================================================

  // No beat that the combiner still needs is overwritten.
  logic [RING_PTR_W-1:0] ring_fill;

  assign ring_fill = ring_written - ring_released;

  a_ring_fill_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) ring_fill <= RING_PTR_W'(RING_BEATS));

  a_ring_write_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_write |-> ring_fill < RING_PTR_W'(RING_BEATS));

  // ==========================================================================
  // Store ownership
  // ==========================================================================

  a_store_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(store_write && store_read));

  a_store_write_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write |-> store_write_row < STORE_ROW_W'(STORE_ROWS));

  a_store_read_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_read |-> store_read_row < STORE_ROW_W'(STORE_ROWS));

  // A load that fails may still write a row in the cycle of its cancel, after
  // LOADING has cleared.
  a_store_write_in_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write |-> (loading || cancel) && !imaging);

  a_store_read_in_image :
  assert property (@(posedge clk) disable iff (!rst_n) store_read |-> imaging && !loading);

endmodule

bind hfs_demod_top hfs_demod_top_checker u_top_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .pready         (pready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tlast   (s_axis_tlast),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tlast   (m_axis_tlast),
    .loading        (u_regs.loading_q),
    .cancel         (configuration.cancel),
    .draining       (load.draining),
    .imaging        (cmd.busy),
    .image_done     (cmd.done),
    .take           (cmd.take),
    .n_cce          (configuration.size.n_cce),
    .ring_write     (ring.write),
    .ring_written   (ring.written),
    .ring_released  (ring.released),
    .store_write    (store.write),
    .store_write_row(store.write_row),
    .store_read     (store.read),
    .store_read_row (store.read_row)
);
