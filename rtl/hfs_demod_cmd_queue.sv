// ----------------------------------------------------------------------------
// hfs_demod_cmd_queue.sv : image command queue of eight entries
// ----------------------------------------------------------------------------

module hfs_demod_cmd_queue
  import hfs_demod_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           push,
    input  image_cmd_t                     push_command,
    input  logic                           pop,
    input  logic                           clear,
    output logic       [QUEUE_COUNT_W-1:0] count,
    output image_cmd_t                     head
);

  localparam int POINTER_W = $clog2(QUEUE_DEPTH);

  logic       [QUEUE_COUNT_W-1:0] count_q;
  logic       [    POINTER_W-1:0] read_pointer_q;
  logic       [    POINTER_W-1:0] write_pointer_q;
  image_cmd_t                     entries_q       [QUEUE_DEPTH];
  logic                           push_ok;
  logic                           pop_ok;

  // A pop in the same cycle frees the slot of a push into a full queue.
  assign pop_ok  = pop && (count_q != '0);
  assign push_ok = push && ((count_q != QUEUE_COUNT_W'(QUEUE_DEPTH)) || pop_ok);

  // Pointers and fill level
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_q         <= '0;
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
    end else begin
      if (push_ok) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop_ok) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      count_q <= count_q + QUEUE_COUNT_W'(push_ok) - QUEUE_COUNT_W'(pop_ok);
    end
  end

  // Entries outside the fill level are never read, so they carry no reset.
  always_ff @(posedge clk) begin
    if (push_ok) begin
      entries_q[write_pointer_q] <= push_command;
    end
  end

  assign count = count_q;
  assign head  = entries_q[read_pointer_q];

endmodule
