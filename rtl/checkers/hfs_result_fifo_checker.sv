// ----------------------------------------------------------------------------
// hfs_result_fifo_checker.sv : FIFO level and output stream assertions
// ----------------------------------------------------------------------------

module hfs_result_fifo_checker
  import hfs_pkg::*;
#(
    parameter int DEPTH   = 16,
    parameter int COUNT_W = 5
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic                  empty,
    input logic [   COUNT_W-1:0] count,
    input logic [OUT_BEAT_W-1:0] m_axis_tdata,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  m_axis_tlast
);

  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = m_axis_tvalid && m_axis_tready;

  // ==========================================================================
  // Level
  // ==========================================================================

  a_level_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < COUNT_W'(DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  a_level_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0));

  // ==========================================================================
  // Output stream
  // ==========================================================================

  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  // Checked in reset too, so the output is known from the first cycle
  a_tlast_needs_tvalid :
  assert property (@(posedge clk) m_axis_tlast |-> m_axis_tvalid);

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

endmodule

bind hfs_result_fifo hfs_result_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_result_fifo_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (result.valid),
    .push_ready   (result.ready),
    .empty        (result.empty),
    .count        (count_q),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast)
);
