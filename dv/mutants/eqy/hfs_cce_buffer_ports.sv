// ----------------------------------------------------------------------------
// hfs_cce_buffer_ports.sv : CCE buffer with flat ports for eqy
// ----------------------------------------------------------------------------

module hfs_cce_buffer_ports
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CORESET soft bits
    input  logic [IN_BEAT_W-1:0] s_axis_tdata,
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic                 s_axis_tlast,

    // Buffer state and control
    output logic                   stream_loaded,
    output logic                   stream_receiving,
    output logic [CCE_COUNT_W-1:0] stream_cce_count,
    output logic                   stream_error,
    input  logic                   stream_discard,
    input  logic                   stream_take,
    input  logic                   stream_hold,

    // Read port
    input  logic                                rd_re,
    input  logic [CCE_QUAD_W-1:0]               rd_quad,
    output logic                                rd_grant,
    output logic [  ROW_LLRS-1:0][LLR_IN_W-1:0] rd_data,

    // Store port
    output logic                                               store_locked,
    output logic                                               store_we,
    output logic [STORE_ROW_W-1:0]                             store_waddr,
    output logic [   ROW_LLRS-1:0][LLR_IN_W-1:0]               store_wdata,
    output logic                                               store_re,
    output logic [STORE_ROW_W-1:0]                             store_raddr,
    input  logic                                               store_grant,
    input  logic [            1:0][ROW_LLRS-1:0][LLR_IN_W-1:0] store_rdata
);

  hfs_stream_if stream ();
  hfs_cce_rd_if rd ();
  hfs_store_if store ();

  // Interface signals to ports
  assign stream.discard   = stream_discard;
  assign stream.take      = stream_take;
  assign stream.hold      = stream_hold;
  assign stream_loaded    = stream.loaded;
  assign stream_receiving = stream.receiving;
  assign stream_cce_count = stream.cce_count;
  assign stream_error     = stream.stream_error;

  assign rd.re            = rd_re;
  assign rd.quad          = rd_quad;
  assign rd_grant         = rd.grant;
  assign rd_data          = rd.data;

  assign store_locked     = store.locked;
  assign store_we         = store.we;
  assign store_waddr      = store.waddr;
  assign store_wdata      = store.wdata;
  assign store_re         = store.re;
  assign store_raddr      = store.raddr;
  assign store.grant      = store_grant;
  assign store.rdata      = store_rdata;

  hfs_cce_buffer u_unit (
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

endmodule
