// ----------------------------------------------------------------------------
// hfs_chan_buffer_formal.sv : proof harness of the channel buffer
// ----------------------------------------------------------------------------

module hfs_chan_buffer_formal
  import hfs_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic [CHAN_COLUMNS-1:0]                            we,
    input logic [CHAN_COLUMNS-1:0][CHAN_ROW_W-1:0]            wrow,
    input logic [CHAN_COLUMNS-1:0][ QUAD_LLRS-1:0][LLR_W-1:0] wdata,
    input logic                                               fill_done,
    input logic                                               re,
    input logic [  CHAN_ROW_W-1:0]                            raddr_a,
    input logic [  CHAN_ROW_W-1:0]                            raddr_b,
    input logic                                               release_buf,
    input logic [  CHAN_ROW_W-1:0]                            watched_row,
    input logic [             1:0]                            watched_quarter
);

  localparam int QUAD_W = QUAD_LLRS * LLR_W;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  hfs_chan_if chan ();

  assign chan.we          = we;
  assign chan.wrow        = wrow;
  assign chan.wdata       = wdata;
  assign chan.fill_done   = fill_done;
  assign chan.re          = re;
  assign chan.raddr_a     = raddr_a;
  assign chan.raddr_b     = raddr_b;
  assign chan.release_buf = release_buf;

  hfs_chan_buffer u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .chan (chan.buffer)
  );

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  // The initial value marks the first step of every trace, which is held in
  // reset. Nothing else in the harness or the unit relies on initial values.

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Writer and reader rules
  // ==========================================================================
  // Rate recovery writes only while the buffer is free, at most one row per
  // column a cycle, and the decode core reads only while it is full. The
  // watched cell is chosen freely and then held.

  always_ff @(posedge clk) begin
    if (started_q) begin
      assume (watched_row == $past(watched_row));
      assume (watched_quarter == $past(watched_quarter));
    end
  end

  always_comb begin
    if (chan.full) begin
      assume (we == '0);
      assume (!fill_done);
    end else begin
      assume (!re);
      assume (!release_buf);
    end
  end

  // ==========================================================================
  // Reference cell
  // ==========================================================================

  logic              watched_written_q;
  logic [QUAD_W-1:0] watched_data_q;
  logic              watched_hit;
  logic [QUAD_W-1:0] watched_wdata;

  assign watched_hit   = we[watched_quarter] && (wrow[watched_quarter] == watched_row);
  assign watched_wdata = wdata[watched_quarter];

  // Storage has no reset, so a cell counts only once it has been written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watched_written_q <= 1'b0;
    end else if (watched_hit) begin
      watched_written_q <= 1'b1;
    end
    if (watched_hit) begin
      watched_data_q <= watched_wdata;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [QUAD_W-1:0] read_quad_a;
  logic [QUAD_W-1:0] read_quad_b;
  logic [QUAD_W-1:0] stored_quad [CHAN_COLUMNS];

  for (genvar column = 0; column < CHAN_COLUMNS; column++) begin : g_stored
    assign stored_quad[column] = u_dut.g_column[column].u_column.storage[watched_row];
  end

  assign read_quad_a = chan.rdata_a[watched_quarter*QUAD_LLRS+:QUAD_LLRS];
  assign read_quad_b = chan.rdata_b[watched_quarter*QUAD_LLRS+:QUAD_LLRS];

  always_ff @(posedge clk) begin
    if (started_q) begin
      // Ownership flag
      if (!$past(rst_n)) begin
        assert (!chan.full);
      end else if ($past(fill_done)) begin
        assert (chan.full);
      end else if ($past(release_buf)) begin
        assert (!chan.full);
      end else begin
        assert (chan.full == $past(chan.full));
      end

      // Reads return what was written before fill_done
      if ($past(rst_n && re && watched_written_q)) begin
        if ($past(raddr_a) == watched_row) begin
          assert (read_quad_a == $past(watched_data_q));
        end
        if ($past(raddr_b) == watched_row) begin
          assert (read_quad_b == $past(watched_data_q));
        end
      end

      // The watched cell holds its reference value, which induction needs
      if (rst_n && watched_written_q) begin
        assert (stored_quad[watched_quarter] == watched_data_q);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      cover ($past(re && watched_written_q && (raddr_b == watched_row)) && (read_quad_b != '0));
      cover ($past(release_buf) && $past(chan.full, 3) && !chan.full);
    end
  end

endmodule
