// ----------------------------------------------------------------------------
// hfs_demod_ring.sv : RB ring of 256 beats in two register files
// ----------------------------------------------------------------------------

module hfs_demod_ring
  import hfs_demod_pkg::*;
(
    input logic                    clk,
          hfs_demod_ring_if.memory ring
);

  localparam int BANKS = 2;

  logic [RING_ROW_W-1:0] write_row;

  assign write_row = ring.write_addr[RING_BEAT_ADDR_W-1:1];

  // Even beats in bank 0, odd beats in bank 1
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic write_bank;

    assign write_bank = ring.write && (ring.write_addr[0] == 1'(bank));

    hfs_rf_1r1w_128x64 #(
        .USE_MACRO(1'b1)
    ) u_rf (
        .clk  (clk),
        .we   (write_bank),
        .waddr(write_row),
        .wdata(ring.write_data),
        .re   (ring.read),
        .raddr(ring.read_row),
        .rdata(ring.read_data[bank*IN_BEAT_W+:IN_BEAT_W])
    );
  end

endmodule
