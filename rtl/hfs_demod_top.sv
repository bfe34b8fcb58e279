// ----------------------------------------------------------------------------
// hfs_demod_top.sv : PDCCH demodulator top level
// ----------------------------------------------------------------------------

module hfs_demod_top
  import hfs_demod_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // Received REs
    input  logic [IN_BEAT_W-1:0] s_axis_tdata,
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic                 s_axis_tlast,

    // Soft-bit images
    output logic [OUT_BEAT_W-1:0] m_axis_tdata,
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic                  m_axis_tlast,

    output logic irq
);

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================

  // The configuration and pilot interfaces hold members named cfg and pilot,
  // so their instances take other names to keep them apart.
  hfs_demod_cfg_if configuration ();
  hfs_demod_load_if load ();
  hfs_demod_cmd_if cmd ();
  hfs_demod_pilot_if pilots ();
  hfs_demod_dmrs_if dmrs ();
  hfs_demod_ring_if ring ();
  hfs_demod_store_if store ();
  hfs_demod_chan_if chan ();
  hfs_demod_resid_if resid ();

  // ==========================================================================
  // Registers
  // ==========================================================================

  hfs_demod_regs u_regs (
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
      .cfg    (configuration.regs),
      .load   (load.regs),
      .cmd    (cmd.regs)
  );

  // ==========================================================================
  // Load path
  // ==========================================================================

  hfs_demod_intake u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .cfg          (configuration.unit),
      .load         (load.intake),
      .pilot        (pilots.intake),
      .ring         (ring.intake)
  );

  hfs_demod_dmrs u_dmrs (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (configuration.unit),
      .dmrs (dmrs.dmrs)
  );

  hfs_demod_estimator u_estimator (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (configuration.unit),
      .pilot(pilots.estimator),
      .dmrs (dmrs.estimator),
      .chan (chan.estimator),
      .resid(resid.estimator)
  );

  hfs_demod_combiner u_combiner (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (configuration.unit),
      .ring (ring.combiner),
      .store(store.combiner),
      .chan (chan.combiner),
      .resid(resid.combiner)
  );

  hfs_demod_noise u_noise (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (configuration.unit),
      .resid(resid.noise),
      .load (load.backend)
  );

  // ==========================================================================
  // Image path
  // ==========================================================================

  hfs_demod_emitter u_emitter (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (configuration.unit),
      .load         (load.emitter),
      .cmd          (cmd.emitter),
      .store        (store.emitter),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

  // ==========================================================================
  // Memories
  // ==========================================================================

  hfs_demod_ring u_ring (
      .clk (clk),
      .ring(ring.memory)
  );

  hfs_demod_store u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .store(store.memory)
  );

endmodule
