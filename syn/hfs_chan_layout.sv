// ----------------------------------------------------------------------------
// hfs_chan_layout.sv : channel LLR buffer with flat ports
// ----------------------------------------------------------------------------

module hfs_chan_layout
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Writes from rate recovery
    input logic [CHAN_COLUMNS-1:0]                            chan_we,
    input logic [CHAN_COLUMNS-1:0][CHAN_ROW_W-1:0]            chan_wrow,
    input logic [CHAN_COLUMNS-1:0][ QUAD_LLRS-1:0][LLR_W-1:0] chan_wdata,
    input logic                                               chan_fill_done,

    // Ownership
    output logic chan_full,

    // Reads from the decode core
    input  logic                             chan_re,
    input  logic [CHAN_ROW_W-1:0]            chan_raddr_a,
    input  logic [CHAN_ROW_W-1:0]            chan_raddr_b,
    output logic [  ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_a,
    output logic [  ROW_LLRS-1:0][LLR_W-1:0] chan_rdata_b,
    input  logic                             chan_release_buf
);

  hfs_chan_if chan ();

  // ==========================================================================
  // Port binding
  // ==========================================================================

  assign chan.we          = chan_we;
  assign chan.wrow        = chan_wrow;
  assign chan.wdata       = chan_wdata;
  assign chan.fill_done   = chan_fill_done;
  assign chan_full        = chan.full;

  assign chan.re          = chan_re;
  assign chan.raddr_a     = chan_raddr_a;
  assign chan.raddr_b     = chan_raddr_b;
  assign chan_rdata_a     = chan.rdata_a;
  assign chan_rdata_b     = chan.rdata_b;
  assign chan.release_buf = chan_release_buf;

  // ==========================================================================
  // Unit
  // ==========================================================================

  hfs_chan_buffer u_chan_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .chan (chan.buffer)
  );

endmodule
