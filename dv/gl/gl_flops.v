// ----------------------------------------------------------------------------
// gl_flops.v : two-state ASAP7 flop model for Verilator
// ----------------------------------------------------------------------------

`timescale 1ns / 10ps

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
