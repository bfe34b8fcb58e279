// ----------------------------------------------------------------------------
// hfs_code_layout.sv : code constructor with flat ports for layout
// ----------------------------------------------------------------------------

module hfs_code_layout
  import hfs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Hypothesis from the scheduler
    input  logic hyp_valid,
    output logic hyp_ready,
    input  hyp_t hyp,

    // Code tables to the decode core
    output logic                      code_valid,
    input  logic                      code_done,
    output hyp_t                      code_hyp,
    output logic       [N_LOG2_W-1:0] code_n_log2,
    output logic       [   CRC_W-1:0] code_crc_init,
    input  logic       [ STAGE_W-1:0] node_stage_a,
    input  logic       [  NODE_W-1:0] node_index_a,
    output node_type_e                node_type_a,
    input  logic       [ STAGE_W-1:0] node_stage_b,
    input  logic       [  NODE_W-1:0] node_index_b,
    output node_type_e                node_type_b,
    input  logic       [     K_W-1:0] info_index,
    output logic       [    PI_W-1:0] pi
);

  hfs_hyp_if hyp_bus ();
  hfs_code_if code_bus ();

  // ==========================================================================
  // Port binding
  // ==========================================================================

  assign hyp_bus.valid         = hyp_valid;
  assign hyp_bus.hyp           = hyp;
  assign hyp_ready             = hyp_bus.ready;

  assign code_valid            = code_bus.valid;
  assign code_bus.done         = code_done;
  assign code_hyp              = code_bus.hyp;
  assign code_n_log2           = code_bus.n_log2;
  assign code_crc_init         = code_bus.crc_init;
  assign code_bus.node_stage_a = node_stage_a;
  assign code_bus.node_index_a = node_index_a;
  assign node_type_a           = code_bus.node_type_a;
  assign code_bus.node_stage_b = node_stage_b;
  assign code_bus.node_index_b = node_index_b;
  assign node_type_b           = code_bus.node_type_b;
  assign code_bus.info_index   = info_index;
  assign pi                    = code_bus.pi;

  // ==========================================================================
  // Unit
  // ==========================================================================

  hfs_code_constructor u_code_constructor (
      .clk  (clk),
      .rst_n(rst_n),
      .hyp  (hyp_bus.dst),
      .code (code_bus.src)
  );

endmodule
