// ----------------------------------------------------------------------------
// hfs_top.sv : Heifer-SCL polar list decoder top level
// ----------------------------------------------------------------------------

module hfs_top
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // CORESET soft bits
    input  logic [ IN_BEAT_W-1:0] s_axis_tdata,
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,
    input  logic                  s_axis_tlast,

    // Result records
    output logic [OUT_BEAT_W-1:0] m_axis_tdata,
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic                  m_axis_tlast,

    output logic                  irq
);

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================

  hfs_cfg_if cfg ();
  hfs_stream_if stream ();
  hfs_desc_if desc ();
  hfs_hyp_if hyp_code ();
  hfs_hyp_if hyp_rate ();
  hfs_cce_rd_if cce_rd ();
  hfs_store_if store ();
  hfs_bank_if #(.L_MAX(L_MAX)) bank ();
  hfs_chan_if chan ();
  hfs_code_if code ();
  hfs_outcome_if #(.L_MAX(L_MAX)) outcome ();
  hfs_record_cmd_if record_cmd ();
  hfs_result_if result ();

  // ==========================================================================
  // Control
  // ==========================================================================

  hfs_regs #(
      .L_MAX(L_MAX)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .cfg    (cfg.regs),
      .stream (stream.regs),
      .desc   (desc.regs)
  );

  hfs_desc_queue u_desc_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .desc (desc.queue)
  );

  hfs_search_scheduler u_search_scheduler (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.sched),
      .stream    (stream.sched),
      .desc      (desc.sched),
      .hyp_code  (hyp_code.src),
      .hyp_rate  (hyp_rate.src),
      .record_cmd(record_cmd.src)
  );

  // ==========================================================================
  // Soft-bit front end
  // ==========================================================================

  hfs_cce_buffer u_cce_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .stream       (stream.buffer),
      .rd           (cce_rd.buffer),
      .store        (store.buffer)
  );

  hfs_rate_recovery u_rate_recovery (
      .clk  (clk),
      .rst_n(rst_n),
      .hyp  (hyp_rate.dst),
      .rd   (cce_rd.reader),
      .chan (chan.writer)
  );

  hfs_chan_buffer u_chan_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .chan (chan.buffer)
  );

  // ==========================================================================
  // LLR banks and CORESET store
  // ==========================================================================

  hfs_bank_array #(
      .L_MAX(L_MAX)
  ) u_bank_array (
      .clk  (clk),
      .rst_n(rst_n),
      .bank (bank.array),
      .store(store.array)
  );

  hfs_code_constructor u_code_constructor (
      .clk  (clk),
      .rst_n(rst_n),
      .hyp  (hyp_code.dst),
      .code (code.src)
  );

  // ==========================================================================
  // Decode and results
  // ==========================================================================

  hfs_scl_core #(
      .L_MAX(L_MAX)
  ) u_scl_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.core),
      .code   (code.dst),
      .chan   (chan.reader),
      .bank   (bank.core),
      .outcome(outcome.src)
  );

  hfs_result_builder #(
      .L_MAX(L_MAX)
  ) u_result_builder (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg.builder),
      .record_cmd(record_cmd.dst),
      .outcome   (outcome.dst),
      .result    (result.src)
  );

  hfs_result_fifo u_result_fifo (
      .clk          (clk),
      .rst_n        (rst_n),
      .result       (result.dst),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

endmodule
