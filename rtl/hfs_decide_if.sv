// ----------------------------------------------------------------------------
// hfs_decide_if.sv : decision events between tree walk and path state
// ----------------------------------------------------------------------------

interface hfs_decide_if #(
    parameter int L_MAX = 8
);
  import hfs_pkg::*;

  // Request from the tree walk
  logic                               valid;
  logic                               ready;
  decide_op_e                         op;
  hyp_t                               hyp;
  logic       [         CRC_W-1:0]    crc_init;
  logic       [L_MAX-1:0][LLR_W-1:0]  llr;
  logic       [L_MAX-1:0][METRIC_W-1:0] penalty;
  logic       [L_MAX-1:0]             bits;
  logic       [          PI_W-1:0]    pi;

  // Selection result for DEC_INFO and DEC_FORK
  logic                               resp_valid;
  logic       [L_MAX-1:0]             live;
  logic       [L_MAX-1:0][LANE_W-1:0] parent;
  logic       [L_MAX-1:0]             decided;
  logic                               stop;

  modport tree(
      output valid,
      input ready,
      output op,
      output hyp,
      output crc_init,
      output llr,
      output penalty,
      output bits,
      output pi,
      input resp_valid,
      input live,
      input parent,
      input decided,
      input stop
  );

  modport path(
      input valid,
      output ready,
      input op,
      input hyp,
      input crc_init,
      input llr,
      input penalty,
      input bits,
      input pi,
      output resp_valid,
      output live,
      output parent,
      output decided,
      output stop
  );

endinterface
