// ----------------------------------------------------------------------------
// hfs_demod_emitter_checker.sv : emitter handshake, table and FIFO assertions
// ----------------------------------------------------------------------------

module hfs_demod_emitter_checker
  import hfs_demod_pkg::*;
#(
    parameter  int ITEM_DEPTH = 5,
    localparam int COUNT_W    = $clog2(ITEM_DEPTH + 1),
    localparam int OWNER_W    = $clog2(MAX_CCE),
    localparam logic signed [MANT_W-1:0] MANT_MIN = {1'b1, {(MANT_W - 1) {1'b0}}}
) (
    input logic clk,
    input logic rst_n,

    // Output stream
    input logic [OUT_BEAT_W-1:0] m_axis_tdata,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic                  m_axis_tlast,

    // Commands and load
    input logic start,
    input logic valid,
    input logic take,
    input logic busy,
    input logic done,
    input logic table_ready,

    // Scan passes
    input logic scan_advance,
    input logic scan_pass_end,
    input logic scan_set_empty,

    // Owner table writes
    input logic                table_write,
    input logic [BUNDLE_W-1:0] table_index,
    input logic [ OWNER_W-1:0] table_owner,
    input logic [BUNDLE_W-1:0] n_bundles,
    input logic [   CCE_W-1:0] n_cce,

    // Store reads and the item FIFO
    input logic                     store_read,
    input logic                     store_data_valid,
    input mant_t [REG_DATA_RES-1:0] store_res,
    input logic                     item_push,
    input logic                     item_pop,
    input logic  [     COUNT_W-1:0] item_count,
    input logic  [     COUNT_W-1:0] outstanding
);

  // ==========================================================================
  // Output stream
  // ==========================================================================

  // Checked in reset too, so no beat is offered while rst_n is low
  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  a_tlast_needs_tvalid :
  assert property (@(posedge clk) m_axis_tlast |-> m_axis_tvalid);

  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  a_beats_in_image :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> busy);

  // ==========================================================================
  // Commands
  // ==========================================================================

  a_take_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> valid && !busy && table_ready);

  a_busy_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> busy);

  a_done_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      done == (m_axis_tvalid && m_axis_tready && m_axis_tlast));

  a_idle_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !busy);

  a_no_start_in_image :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // ==========================================================================
  // Owner table
  // ==========================================================================

  a_table_index_inside :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> table_index < n_bundles);

  a_table_owner_inside :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> CCE_W'(table_owner) < n_cce);

  // Every pass holds 6L / L_b bundles, so the counter that ends a pass must
  // see the set run out at the same bundle
  a_pass_matches_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_advance |-> scan_pass_end == scan_set_empty);

  a_table_not_in_image :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> !busy);

  // ==========================================================================
  // Store reads
  // ==========================================================================
  // A load runs from start until the command queue offers a command, which
  // needs READY.

  logic load_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_open_q <= 1'b0;
    end else if (start) begin
      load_open_q <= 1'b1;
    end else if (valid) begin
      load_open_q <= 1'b0;
    end
  end

  a_no_read_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) store_read |-> !load_open_q && !start);

  a_read_in_image :
  assert property (@(posedge clk) disable iff (!rst_n) store_read |-> busy);

  // A mantissa of -64 has no six-bit magnitude
  logic most_negative;

  always_comb begin
    most_negative = 1'b0;
    for (int re = 0; re < REG_DATA_RES; re++) begin
      if (store_res[re].i == MANT_MIN || store_res[re].q == MANT_MIN) begin
        most_negative = 1'b1;
      end
    end
  end

  a_mantissa_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n) store_data_valid |-> !most_negative);

  a_reads_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) store_read |=> !store_read);

  // ==========================================================================
  // Item FIFO
  // ==========================================================================

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_push && !item_pop |-> item_count < COUNT_W'(ITEM_DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) item_pop |-> item_count != '0);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding <= COUNT_W'(ITEM_DEPTH) && item_count <= outstanding);

  a_empty_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> outstanding == '0);

endmodule

bind hfs_demod_emitter hfs_demod_emitter_checker #(
    .ITEM_DEPTH(ITEM_DEPTH)
) u_emitter_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tlast    (m_axis_tlast),
    .start           (cfg.start),
    .valid           (cmd.valid),
    .take            (take),
    .busy            (active),
    .done            (cmd.done),
    .table_ready     (table_ready),
    .scan_advance    (u_scan.advance),
    .scan_pass_end   (u_scan.pass_end),
    .scan_set_empty  (u_scan.remaining_after == '0),
    .table_write     (u_owner_table.write),
    .table_index     (u_owner_table.position_q),
    .table_owner     (u_owner_table.owner_q),
    .n_bundles       (cfg.size.n_bundles),
    .n_cce           (cfg.size.n_cce),
    .store_read      (store.read),
    .store_data_valid(u_llr.data_valid_q),
    .store_res       (store.read_data.res),
    .item_push       (item_valid),
    .item_pop        (item_taken),
    .item_count      (u_packer.count_q),
    .outstanding     (u_scan.outstanding_q)
);
