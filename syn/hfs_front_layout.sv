// ----------------------------------------------------------------------------
// hfs_front_layout.sv : soft-bit front end with flat ports
// ----------------------------------------------------------------------------

module hfs_front_layout
  import hfs_pkg::*;
#(
    parameter int L_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // CORESET soft bits
    input  logic [IN_BEAT_W-1:0] s_axis_tdata,
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic                 s_axis_tlast,

    // CCE buffer state and control
    output logic                   stream_loaded,
    output logic                   stream_receiving,
    output logic [CCE_COUNT_W-1:0] stream_cce_count,
    output logic                   stream_error,
    input  logic                   stream_discard,
    input  logic                   stream_take,
    input  logic                   stream_hold,

    // Hypothesis from the scheduler
    input  logic hyp_valid,
    output logic hyp_ready,
    input  hyp_t hyp,

    // Channel LLR writes to the channel buffer
    output logic [CHAN_COLUMNS-1:0]                            chan_we,
    output logic [CHAN_COLUMNS-1:0][CHAN_ROW_W-1:0]            chan_wrow,
    output logic [CHAN_COLUMNS-1:0][ QUAD_LLRS-1:0][LLR_W-1:0] chan_wdata,
    output logic                                               chan_fill_done,
    input  logic                                               chan_full,

    // LLR banks of the decode core
    input  logic                                                        bank_re,
    input  logic [LLR_ROW_W-1:0]                                        bank_raddr,
    output logic [    L_MAX-1:0][         1:0][ROW_LLRS-1:0][LLR_W-1:0] bank_rdata,
    input  logic [    L_MAX-1:0][         1:0]                          bank_we,
    input  logic [LLR_ROW_W-1:0]                                        bank_waddr,
    input  logic [    L_MAX-1:0][ROW_LLRS-1:0][   LLR_W-1:0]            bank_wdata
);

  hfs_stream_if stream ();
  hfs_hyp_if hyp_bus ();
  hfs_cce_rd_if cce_rd ();
  hfs_store_if store ();
  hfs_chan_if chan ();
  hfs_bank_if #(.L_MAX(L_MAX)) bank ();

  // ==========================================================================
  // Port binding
  // ==========================================================================

  assign stream_loaded    = stream.loaded;
  assign stream_receiving = stream.receiving;
  assign stream_cce_count = stream.cce_count;
  assign stream_error     = stream.stream_error;
  assign stream.discard   = stream_discard;
  assign stream.take      = stream_take;
  assign stream.hold      = stream_hold;

  assign hyp_bus.valid    = hyp_valid;
  assign hyp_bus.hyp      = hyp;
  assign hyp_ready        = hyp_bus.ready;

  assign chan_we          = chan.we;
  assign chan_wrow        = chan.wrow;
  assign chan_wdata       = chan.wdata;
  assign chan_fill_done   = chan.fill_done;
  assign chan.full        = chan_full;

  assign bank.re          = bank_re;
  assign bank.raddr       = bank_raddr;
  assign bank_rdata       = bank.rdata;
  assign bank.we          = bank_we;
  assign bank.waddr       = bank_waddr;
  assign bank.wdata       = bank_wdata;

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
      .hyp  (hyp_bus.dst),
      .rd   (cce_rd.reader),
      .chan (chan.writer)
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

endmodule
