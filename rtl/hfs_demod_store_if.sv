// ----------------------------------------------------------------------------
// hfs_demod_store_if.sv : data store and REG exponents
// ----------------------------------------------------------------------------

interface hfs_demod_store_if;
  import hfs_demod_pkg::*;

  // Load side
  logic                   write;
  logic [STORE_ROW_W-1:0] write_row;
  store_row_t             write_data;
  logic [      EXP_W-1:0] write_exponent;

  // Image side, data and exponent in the cycle after read
  logic                   read;
  logic [STORE_ROW_W-1:0] read_row;
  store_row_t             read_data;
  logic [      EXP_W-1:0] read_exponent;

  modport combiner(output write, output write_row, output write_data, output write_exponent);

  modport emitter(output read, output read_row, input read_data, input read_exponent);

  modport memory(input write, input write_row, input write_data, input write_exponent,
                 input read, input read_row, output read_data, output read_exponent);

endinterface
