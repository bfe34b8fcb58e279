// ----------------------------------------------------------------------------
// fakeregfile_128x64_bb.v : black box of the 128x64 register-file macro
// ----------------------------------------------------------------------------

(* blackbox *)
module fakeregfile_128x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input         wen_in,
    input  [ 6:0] raddr_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    output [63:0] rdata_out
);
endmodule
