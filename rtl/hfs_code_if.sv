// ----------------------------------------------------------------------------
// hfs_code_if.sv : code tables from constructor to decode core
// ----------------------------------------------------------------------------

interface hfs_code_if;
  import hfs_pkg::*;

  // Table set handshake: valid while the read copy is complete, done releases it
  logic                  valid;
  logic                  done;
  hyp_t                  hyp;
  logic [  N_LOG2_W-1:0] n_log2;
  logic [     CRC_W-1:0] crc_init;

  // Combinational lookups into the read copy
  logic [   STAGE_W-1:0] node_stage_a;
  logic [    NODE_W-1:0] node_index_a;
  node_type_e            node_type_a;
  logic [   STAGE_W-1:0] node_stage_b;
  logic [    NODE_W-1:0] node_index_b;
  node_type_e            node_type_b;
  logic [       K_W-1:0] info_index;
  logic [      PI_W-1:0] pi;

  modport src(
      output valid,
      input done,
      output hyp,
      output n_log2,
      output crc_init,
      input node_stage_a,
      input node_index_a,
      output node_type_a,
      input node_stage_b,
      input node_index_b,
      output node_type_b,
      input info_index,
      output pi
  );

  modport dst(
      input valid,
      output done,
      input hyp,
      input n_log2,
      input crc_init,
      output node_stage_a,
      output node_index_a,
      input node_type_a,
      output node_stage_b,
      output node_index_b,
      input node_type_b,
      output info_index,
      input pi
  );

endinterface
