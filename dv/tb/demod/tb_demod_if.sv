// ----------------------------------------------------------------------------
// tb_demod_if.sv : port bundle of the demodulator testbench
// ----------------------------------------------------------------------------

interface tb_demod_if (
    input logic clk
);

  import hfs_demod_pkg::*;

  // Reset and edge count
  logic                             rst_n;
  longint unsigned                  cycle;

  // APB4
  logic            [          11:0] paddr;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic            [          31:0] pwdata;
  logic            [           3:0] pstrb;
  logic            [           2:0] pprot;
  logic            [          31:0] prdata;
  logic                             pready;
  logic                             pslverr;

  // Resource element stream
  logic            [ IN_BEAT_W-1:0] s_axis_tdata;
  logic                             s_axis_tvalid;
  logic                             s_axis_tready;
  logic                             s_axis_tlast;

  // Soft-bit stream
  logic            [OUT_BEAT_W-1:0] m_axis_tdata;
  logic                             m_axis_tvalid;
  logic                             m_axis_tready;
  logic                             m_axis_tlast;

  logic                             irq;

  // Interrupt registers, copied from the DUT by the top
  logic            [IRQ_CAUSES-1:0] irq_status;
  logic            [IRQ_CAUSES-1:0] irq_enable;

  // The count is read right after an edge, before it moves, so a class sees
  // the number of edges that came before the one it woke on.
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

endinterface
