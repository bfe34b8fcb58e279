// ----------------------------------------------------------------------------
// hfs_code_pi_table.sv : interleaver pattern build and lookup copies
// ----------------------------------------------------------------------------

module hfs_code_pi_table
  import hfs_pkg::*;
#(
    localparam int GROUP = 16,
    localparam int GROUP_W = $clog2(GROUP),
    localparam int COUNT_W = GROUP_W + 1,
    localparam int PI_GROUPS = (K_MAX + GROUP - 1) / GROUP,
    localparam int PI_GROUP_W = $clog2(PI_GROUPS)
) (
    input logic clk,
    input logic rst_n,

    // Build control
    input  logic           start,
    input  logic [K_W-1:0] k_len,
    output logic           built,

    // Table reads, data one cycle after the group
    output logic [PI_GROUP_W-1:0]           pi_group,
    input  logic [     GROUP-1:0][PI_W-1:0] pi_entry,
    input  logic [     GROUP-1:0]           pi_present,

    // Parity flag of every information index of the build copy
    output logic [K_MAX-1:0] parity,

    // Read copy
    input  logic            transfer,
    input  logic [ K_W-1:0] info_index,
    output logic [PI_W-1:0] pi
);

  // Table entries at or above 164 - 24 land on parity bits for every K.
  localparam int PARITY_BASE = K_MAX - CRC_W;
  localparam int SLOTS = 2 * GROUP - 1;

  typedef struct packed {
    logic            parity;
    logic [PI_W-1:0] value;
  } slot_t;

  function automatic logic [COUNT_W-1:0] count_ones(logic [GROUP-1:0] bits);
    logic [1:0] pair [8];
    logic [2:0] quad [4];
    logic [3:0] octet[2];
    for (int i = 0; i < 8; i++) pair[i] = {1'b0, bits[2*i]} + {1'b0, bits[2*i+1]};
    for (int i = 0; i < 4; i++) quad[i] = {1'b0, pair[2*i]} + {1'b0, pair[2*i+1]};
    for (int i = 0; i < 2; i++) octet[i] = {1'b0, quad[2*i]} + {1'b0, quad[2*i+1]};
    return {1'b0, octet[0]} + {1'b0, octet[1]};
  endfunction

  // ==========================================================================
  // Group issue
  // ==========================================================================

  logic issuing;
  logic read_valid;
  logic read_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing    <= 1'b0;
      pi_group   <= '0;
      read_valid <= 1'b0;
      read_last  <= 1'b0;
    end else begin
      read_valid <= issuing;
      read_last  <= issuing && (pi_group == PI_GROUP_W'(PI_GROUPS - 1));
      if (start) begin
        issuing  <= 1'b1;
        pi_group <= '0;
      end else if (issuing) begin
        issuing  <= (pi_group != PI_GROUP_W'(PI_GROUPS - 1));
        pi_group <= pi_group + PI_GROUP_W'(1);
      end
    end
  end

  // ==========================================================================
  // Filter and compaction of one group
  // ==========================================================================

  logic  [   PI_W-1:0] offset;
  logic                filter_valid;
  logic                filter_last;
  logic  [  GROUP-1:0] keep;
  slot_t [  GROUP-1:0] candidate;

  slot_t [  GROUP-1:0] packed_next;
  logic  [COUNT_W-1:0] packed_count_next;
  logic                packed_valid;
  logic                packed_last;
  slot_t [  GROUP-1:0] packed_slots;
  logic  [COUNT_W-1:0] packed_count;

  // The offset is registered at the first group read, once k_len has
  // settled, to keep the subtraction out of the compaction path.
  always_ff @(posedge clk) begin
    if (issuing && pi_group == '0) begin
      offset <= PI_W'(K_MAX) - k_len;
    end
  end

  // Filter
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GROUP; lane++) begin
      keep[lane]             <= pi_present[lane] && (pi_entry[lane] >= offset);
      candidate[lane].value  <= pi_entry[lane] - offset;
      candidate[lane].parity <= pi_entry[lane] >= PI_W'(PARITY_BASE);
    end
  end

  // Kept entry i moves to slot (kept entries below i).
  always_comb begin
    logic [COUNT_W-1:0] below;
    packed_next = '0;
    for (int lane = 0; lane < GROUP; lane++) begin
      below = count_ones(keep & GROUP'((1 << lane) - 1));
      for (int slot = 0; slot <= lane; slot++) begin
        if (keep[lane] && below == COUNT_W'(slot)) begin
          packed_next[slot] = packed_next[slot] | candidate[lane];
        end
      end
    end
    packed_count_next = count_ones(keep);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filter_valid <= 1'b0;
      filter_last  <= 1'b0;
      packed_valid <= 1'b0;
      packed_last  <= 1'b0;
    end else begin
      filter_valid <= read_valid;
      filter_last  <= read_valid && read_last;
      packed_valid <= filter_valid;
      packed_last  <= filter_valid && filter_last;
    end
  end

  always_ff @(posedge clk) begin
    packed_slots <= packed_next;
    packed_count <= packed_count_next;
  end

  // ==========================================================================
  // Gearbox into aligned groups of 16
  // ==========================================================================

  slot_t [   SLOTS-1:0] gear;
  logic  [ GROUP_W-1:0] fill;
  logic                 flush;
  logic  [PI_GROUP_W:0] write_group;

  slot_t [   SLOTS-1:0] merged;
  logic  [   COUNT_W:0] total;
  logic                 write_full;
  logic                 write_flush;

  always_comb begin
    logic [COUNT_W:0] distance;
    total = {1'b0, COUNT_W'(fill)} + {1'b0, packed_count};
    for (int slot = 0; slot < SLOTS; slot++) begin
      distance = (COUNT_W + 1)'(slot) - (COUNT_W + 1)'(fill);
      if (slot < int'(fill)) begin
        merged[slot] = gear[slot];
      end else if (distance < {1'b0, packed_count}) begin
        merged[slot] = packed_slots[distance[GROUP_W-1:0]];
      end else begin
        merged[slot] = '0;
      end
    end
  end

  assign write_full  = packed_valid && (total >= (COUNT_W + 1)'(GROUP));
  assign write_flush = flush && (fill != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill        <= '0;
      flush       <= 1'b0;
      write_group <= '0;
      built       <= 1'b0;
    end else begin
      flush <= packed_last;
      if (start) begin
        fill        <= '0;
        write_group <= '0;
        built       <= 1'b0;
      end else if (packed_valid) begin
        fill <= write_full ? GROUP_W'(total - (COUNT_W + 1)'(GROUP)) : GROUP_W'(total);
        if (write_full) begin
          write_group <= write_group + (PI_GROUP_W + 1)'(1);
        end
      end else if (flush) begin
        fill  <= '0;
        built <= 1'b1;
      end
    end
  end

  // Slots past the filled ones are cleared.
  slot_t [SLOTS-1:0] remainder;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      remainder[slot] = (slot + GROUP < SLOTS) ? merged[slot+GROUP] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      gear <= '0;
    end else if (packed_valid) begin
      gear <= write_full ? remainder : merged;
    end
  end

  // ==========================================================================
  // Build copy
  // ==========================================================================

  logic [PI_W-1:0] build_pi[K_MAX];
  slot_t [GROUP-1:0] write_slots;

  assign write_slots = write_full ? merged[GROUP-1:0] : gear[GROUP-1:0];

  for (genvar entry = 0; entry < K_MAX; entry++) begin : g_build
    always_ff @(posedge clk) begin
      if ((write_full || write_flush) && write_group == (PI_GROUP_W + 1)'(entry / GROUP)) begin
        build_pi[entry] <= write_slots[entry%GROUP].value;
        parity[entry]   <= write_slots[entry%GROUP].parity;
      end
    end
  end

  // ==========================================================================
  // Read copy
  // ==========================================================================

  logic [PI_W-1:0] read_pi[K_MAX];

  always_ff @(posedge clk) begin
    if (transfer) begin
      read_pi <= build_pi;
    end
  end

  // An index at or above K is outside the lookup contract.
  assign pi = read_pi[info_index];

endmodule
