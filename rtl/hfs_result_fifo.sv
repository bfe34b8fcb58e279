// ----------------------------------------------------------------------------
// hfs_result_fifo.sv : record beat FIFO to the output stream
// ----------------------------------------------------------------------------

module hfs_result_fifo
  import hfs_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           hfs_result_if.dst                  result,
    output logic             [OUT_BEAT_W-1:0] m_axis_tdata,
    output logic                              m_axis_tvalid,
    input  logic                              m_axis_tready,
    output logic                              m_axis_tlast
);

  localparam int DEPTH = 16;
  localparam int WIDTH = OUT_BEAT_W + 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;

  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               push;
  logic               pop;
  logic [  WIDTH-1:0] head;

  assign result.ready = count_q != COUNT_W'(DEPTH);
  assign result.empty = count_q == '0;

  assign push = result.valid && result.ready;
  assign pop = m_axis_tvalid && m_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  hfs_flop_array #(
      .WIDTH          (WIDTH),
      .DEPTH          (DEPTH),
      .REGISTERED_READ(1'b0)
  ) u_storage (
      .clk  (clk),
      .we   (push),
      .waddr(write_ptr_q),
      .wdata({result.last, result.data}),
      .re   (1'b1),
      .raddr(read_ptr_q),
      .rdata(head)
  );

  // Low through the whole reset, including its first cycle. TLAST is gated
  // with TVALID, because the storage has no reset and its head is unknown
  // until the first record arrives.
  assign m_axis_tvalid = rst_n && (count_q != '0);
  assign m_axis_tdata  = head[OUT_BEAT_W-1:0];
  assign m_axis_tlast  = m_axis_tvalid && head[OUT_BEAT_W];

endmodule
