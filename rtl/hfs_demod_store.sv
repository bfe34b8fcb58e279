// ----------------------------------------------------------------------------
// hfs_demod_store.sv : data store of 192 REG rows and exponents
// ----------------------------------------------------------------------------

module hfs_demod_store
  import hfs_demod_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          hfs_demod_store_if.memory store
);

  localparam int MACRO_ROW_W = 7;
  localparam int MACRO_BITS = 64;
  localparam int BANKS = 2;
  localparam int HALVES = STORE_BITS / MACRO_BITS;

  // ==========================================================================
  // Shared port
  // ==========================================================================

  // Loads write and images read, never both in one cycle, so one address
  // serves both.
  logic                   access;
  logic [STORE_ROW_W-1:0] row;
  logic                   bank;
  logic [ STORE_BITS-1:0] write_bits;
  logic                   read_bank_q;

  assign access     = store.write || store.read;
  assign row        = store.write ? store.write_row : store.read_row;
  assign bank       = row[MACRO_ROW_W];
  assign write_bits = store.write_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_bank_q <= 1'b0;
    end else if (store.read) begin
      read_bank_q <= bank;
    end
  end

  // ==========================================================================
  // Macros
  // ==========================================================================

  // Rows 0 to 127 in bank 0, rows 128 to 191 in the lower half of bank 1
  logic [BANKS-1:0][STORE_BITS-1:0] bank_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_enable;

    assign bank_enable = access && (bank == 1'(b));

    for (genvar half = 0; half < HALVES; half++) begin : g_half
      hfs_ram_1p_128x64 u_ram (
          .clk  (clk),
          .ce   (bank_enable),
          .we   (store.write),
          .addr (row[MACRO_ROW_W-1:0]),
          .wdata(write_bits[half*MACRO_BITS+:MACRO_BITS]),
          .rdata(bank_data[b][half*MACRO_BITS+:MACRO_BITS])
      );
    end
  end

  assign store.read_data = bank_data[read_bank_q];

  // ==========================================================================
  // Exponents
  // ==========================================================================

  // Kept in flops with the macros' read latency. Entries are data and carry
  // no reset.
  logic [EXP_W-1:0] exponents_q[STORE_ROWS];
  logic [EXP_W-1:0] read_exponent_q;

  always_ff @(posedge clk) begin
    if (store.write) begin
      exponents_q[store.write_row] <= store.write_exponent;
    end
  end

  always_ff @(posedge clk) begin
    if (store.read) begin
      read_exponent_q <= exponents_q[store.read_row];
    end
  end

  assign store.read_exponent = read_exponent_q;

endmodule
