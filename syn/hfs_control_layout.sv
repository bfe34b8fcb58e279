// ----------------------------------------------------------------------------
// hfs_control_layout.sv : registers, queue and scheduler with flat ports
// ----------------------------------------------------------------------------

module hfs_control_layout
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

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
    output logic                  irq,

    // CCE buffer state and control
    input  logic                   stream_loaded,
    input  logic                   stream_receiving,
    input  logic [CCE_COUNT_W-1:0] stream_cce_count,
    input  logic                   stream_error,
    output logic                   stream_discard,
    output logic                   stream_take,
    output logic                   stream_hold,

    // Hypotheses to the code constructor and rate recovery
    output logic hyp_code_valid,
    input  logic hyp_code_ready,
    output hyp_t hyp_code,
    output logic hyp_rate_valid,
    input  logic hyp_rate_ready,
    output hyp_t hyp_rate,

    // Record order to the result builder
    output logic     record_cmd_valid,
    input  logic     record_cmd_ready,
    output rec_cmd_t record_cmd,
    input  logic     record_cmd_drained,

    // RNTI table to the decode core and the result builder
    output logic [RNTI_ENTRIES-1:0][RNTI_W-1:0] rnti_value,
    output logic [RNTI_ENTRIES-1:0]             rnti_enable
);

  hfs_cfg_if cfg ();
  hfs_stream_if stream ();
  hfs_desc_if desc ();
  hfs_hyp_if hyp_code_bus ();
  hfs_hyp_if hyp_rate_bus ();
  hfs_record_cmd_if record_cmd_bus ();

  // ==========================================================================
  // Port binding
  // ==========================================================================

  assign stream.loaded          = stream_loaded;
  assign stream.receiving       = stream_receiving;
  assign stream.cce_count       = stream_cce_count;
  assign stream.stream_error    = stream_error;
  assign stream_discard         = stream.discard;
  assign stream_take            = stream.take;
  assign stream_hold            = stream.hold;

  assign hyp_code_valid         = hyp_code_bus.valid;
  assign hyp_code               = hyp_code_bus.hyp;
  assign hyp_code_bus.ready     = hyp_code_ready;
  assign hyp_rate_valid         = hyp_rate_bus.valid;
  assign hyp_rate               = hyp_rate_bus.hyp;
  assign hyp_rate_bus.ready     = hyp_rate_ready;

  assign record_cmd_valid       = record_cmd_bus.valid;
  assign record_cmd             = record_cmd_bus.cmd;
  assign record_cmd_bus.ready   = record_cmd_ready;
  assign record_cmd_bus.drained = record_cmd_drained;

  assign rnti_value             = cfg.rnti_value;
  assign rnti_enable            = cfg.rnti_enable;

  // ==========================================================================
  // Registers and search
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
      .hyp_code  (hyp_code_bus.src),
      .hyp_rate  (hyp_rate_bus.src),
      .record_cmd(record_cmd_bus.src)
  );

endmodule
