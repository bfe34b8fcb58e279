// ----------------------------------------------------------------------------
// hfs_desc_queue_formal.sv : proof harness of the descriptor queue
// ----------------------------------------------------------------------------

module hfs_desc_queue_formal
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input desc_t push_data,
    input logic clear,
    input logic [DESC_IDX_W-1:0] watched
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  hfs_desc_if desc ();

  assign desc.push      = push;
  assign desc.push_data = push_data;
  assign desc.clear     = clear;

  hfs_desc_queue u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .desc (desc.queue)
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
  // Reference queue
  // ==========================================================================
  // The count follows the specification, and one position, chosen freely
  // and then held, keeps the descriptor pushed into it.

  logic  [DESC_IDX_W-1:0] count_q;
  desc_t                  watched_entry_q;
  logic                   room;

  assign room = count_q < DESC_IDX_W'(QUEUE_DEPTH);

  always_ff @(posedge clk) begin
    assume (watched < DESC_IDX_W'(QUEUE_DEPTH));
    if (started_q) begin
      assume (watched == $past(watched));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_q <= '0;
    end else if (push && room) begin
      count_q <= count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !clear && push && room && (count_q == watched)) begin
      watched_entry_q <= push_data;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (desc.count == count_q);
      assert (desc.count <= DESC_IDX_W'(QUEUE_DEPTH));
      if (watched < desc.count) begin
        assert (desc.entries[watched] == watched_entry_q);
      end
    end
  end

  // A push into a full queue changes nothing
  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n) && $past(push && !clear && !room)) begin
      assert (desc.count == DESC_IDX_W'(QUEUE_DEPTH));
      assert (desc.entries == $past(desc.entries));
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  logic cleared_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_q <= 1'b0;
    end else if (clear && (count_q != '0)) begin
      cleared_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      cover (cleared_q && (desc.count == 6'd3) && (watched == 6'd1));
      cover ($past(push && !clear && !room) && (watched == 6'd47));
      cover ((watched == 6'd5) && (desc.count == 6'd6) && (desc.entries[5] == desc_t'(20'ha_5a5b)));
    end
  end

endmodule
