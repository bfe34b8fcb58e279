// ----------------------------------------------------------------------------
// hfs_desc_queue.sv : descriptor queue with parallel read-out
// ----------------------------------------------------------------------------

module hfs_desc_queue
  import hfs_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          hfs_desc_if.queue desc
);

  logic  [ DESC_IDX_W-1:0] count_q;
  desc_t [QUEUE_DEPTH-1:0] entries_q;
  logic                    push_ok;

  assign push_ok = desc.push && (count_q < DESC_IDX_W'(QUEUE_DEPTH));

  // Fill level
  always_ff @(posedge clk) begin
    if (!rst_n || desc.clear) begin
      count_q <= '0;
    end else if (push_ok) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Entries past the count are never read, so they carry no reset.
  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (push_ok && (count_q == DESC_IDX_W'(i))) begin
        entries_q[i] <= desc.push_data;
      end
    end
  end

  assign desc.count   = count_q;
  assign desc.entries = entries_q;

endmodule
