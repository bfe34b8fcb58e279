// ----------------------------------------------------------------------------
// fakeregfile_32x46_bb.v : black box of the register-file macro
// ----------------------------------------------------------------------------

(* blackbox *)
module fakeregfile_32x46 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input         wen_in,
    input  [ 4:0] raddr_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in,
    output [45:0] rdata_out
);
endmodule
