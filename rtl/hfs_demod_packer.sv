// ----------------------------------------------------------------------------
// hfs_demod_packer.sv : LLR item FIFO, beat packing and output stream
// ----------------------------------------------------------------------------

module hfs_demod_packer
  import hfs_demod_pkg::*;
#(
    parameter  int ITEM_DEPTH = 5,
    localparam int ITEM_LLRS  = REG_DATA_RES,
    localparam int ITEM_W     = ITEM_LLRS * LLR_W
) (
    input logic clk,
    input logic rst_n,

    // Image start
    input  logic             start,
    input  logic [CCE_W-1:0] n_cce,
    input  logic             no_candidates,
    output logic             active,
    output logic             done,

    // Items from the LLR stage
    input  logic              item_valid,
    input  logic [ITEM_W-1:0] item_llrs,
    input  logic              item_last,
    output logic              item_taken,

    // Output stream
    output logic [OUT_BEAT_W-1:0] m_axis_tdata,
    output logic                  m_axis_tvalid,
    input  logic                  m_axis_tready,
    output logic                  m_axis_tlast
);

  localparam int POINTER_W = $clog2(ITEM_DEPTH);
  localparam int COUNT_W = $clog2(ITEM_DEPTH + 1);
  localparam int HOLD_LLRS = 2 * OUT_LLRS;
  localparam int FILL_W = $clog2(HOLD_LLRS + 1);
  localparam int PACKET_W = $clog2(MAX_CCE * CCE_LLRS / OUT_LLRS + 1);
  localparam int HALF_BEATS_W = PACKET_W + 1;
  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(ITEM_DEPTH - 1);

  typedef logic [HOLD_LLRS-1:0][LLR_W-1:0] hold_t;

  // ==========================================================================
  // Item FIFO
  // ==========================================================================
  // The scan issues a read only with room for both of its items, so a push
  // always finds a free entry.

  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [  COUNT_W-1:0] count_q;
  logic [     ITEM_W:0] head;
  logic                 pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (item_valid) begin
        write_pointer_q <= write_pointer_q == LAST_ENTRY ? '0 : write_pointer_q + 1'b1;
      end
      if (item_taken) begin
        read_pointer_q <= read_pointer_q == LAST_ENTRY ? '0 : read_pointer_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(item_valid) - COUNT_W'(item_taken);
    end
  end

  hfs_flop_array #(
      .WIDTH          (ITEM_W + 1),
      .DEPTH          (ITEM_DEPTH),
      .REGISTERED_READ(1'b0)
  ) u_items (
      .clk  (clk),
      .we   (item_valid),
      .waddr(write_pointer_q),
      .wdata({item_last, item_llrs}),
      .re   (1'b1),
      .raddr(read_pointer_q),
      .rdata(head)
  );

  // ==========================================================================
  // Beat assembly
  // ==========================================================================
  // hold_q keeps up to 16 LLRs, the oldest in slot 0. A beat leaves from
  // slots 0 to 7, and an item of nine joins behind the rest once at most
  // seven remain. After the last data item the slots fill with zeros until
  // the packet ends.

  hold_t                 hold_q;
  logic  [   FILL_W-1:0] fill_q;
  logic                  zero_fill_q;
  logic  [ PACKET_W-1:0] beats_left_q;

  hold_t                 kept;
  logic  [   FILL_W-1:0] kept_fill;
  hold_t                 joined;
  logic  [HOLD_LLRS-1:0] join_mask;
  logic  [   ITEM_W-1:0] incoming;
  logic                  insert;
  logic                  last_beat;
  logic  [ PACKET_W-1:0] packet_beats;

  assign pop = m_axis_tvalid && m_axis_tready;
  assign last_beat = beats_left_q == PACKET_W'(1);
  assign kept = pop ? hold_t'(hold_q >> (OUT_LLRS * LLR_W)) : hold_q;
  assign kept_fill = pop ? fill_q - FILL_W'(OUT_LLRS) : fill_q;
  assign insert = active && (zero_fill_q || (count_q != '0)) && (kept_fill < FILL_W'(OUT_LLRS));
  assign incoming = zero_fill_q ? '0 : head[ITEM_W-1:0];
  assign joined = hold_t'(incoming) << (kept_fill * LLR_W);
  assign join_mask = HOLD_LLRS'({ITEM_LLRS{1'b1}}) << kept_fill;

  assign item_taken = insert && !zero_fill_q;

  // ceil(108 N / 8) = (27 N + 1) / 2
  assign packet_beats = PACKET_W'((HALF_BEATS_W'(n_cce) * HALF_BEATS_W'(27) + 1'b1) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      fill_q       <= '0;
      zero_fill_q  <= 1'b0;
      beats_left_q <= '0;
    end else if (start) begin
      active       <= 1'b1;
      fill_q       <= '0;
      zero_fill_q  <= no_candidates;
      beats_left_q <= packet_beats;
    end else if (pop && last_beat) begin
      active      <= 1'b0;
      fill_q      <= '0;
      zero_fill_q <= 1'b0;
    end else begin
      fill_q <= insert ? kept_fill + FILL_W'(ITEM_LLRS) : kept_fill;
      if (item_taken && head[ITEM_W]) begin
        zero_fill_q <= 1'b1;
      end
      if (pop) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < HOLD_LLRS; slot++) begin
      hold_q[slot] <= insert && join_mask[slot] ? joined[slot] : kept[slot];
    end
  end

  // ==========================================================================
  // Output stream
  // ==========================================================================

  // Low through the whole reset, including its first cycle
  assign m_axis_tvalid = rst_n && active && (fill_q >= FILL_W'(OUT_LLRS));
  assign m_axis_tdata  = hold_q[OUT_LLRS-1:0];
  assign m_axis_tlast  = m_axis_tvalid && last_beat;
  assign done          = pop && last_beat;

endmodule
