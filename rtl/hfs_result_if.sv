// ----------------------------------------------------------------------------
// hfs_result_if.sv : record beats from builder to output FIFO
// ----------------------------------------------------------------------------

interface hfs_result_if;
  import hfs_pkg::*;

  logic                  valid;
  logic                  ready;
  logic [OUT_BEAT_W-1:0] data;
  logic                  last;
  logic                  empty;

  modport src(output valid, output data, output last, input ready, input empty);

  modport dst(input valid, input data, input last, output ready, output empty);

endinterface
