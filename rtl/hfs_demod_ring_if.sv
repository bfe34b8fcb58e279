// ----------------------------------------------------------------------------
// hfs_demod_ring_if.sv : RB ring write, read and occupancy
// ----------------------------------------------------------------------------

interface hfs_demod_ring_if;
  import hfs_demod_pkg::*;

  // One beat a cycle, beat address bit 0 picks the macro
  logic                        write;
  logic [RING_BEAT_ADDR_W-1:0] write_addr;
  logic [       IN_BEAT_W-1:0] write_data;

  // Two beats a row, read data in the cycle after read
  logic                        read;
  logic [     RING_ROW_W-1:0]  read_row;
  logic [  RING_ROW_BITS-1:0]  read_data;

  // Beats written and released since start, modulo 512
  logic [     RING_PTR_W-1:0]  written;
  logic [     RING_PTR_W-1:0]  released;

  modport intake(output write, output write_addr, output write_data, output written,
                 input released);

  modport combiner(output read, output read_row, input read_data, input written,
                   output released);

  modport memory(input write, input write_addr, input write_data, input read, input read_row,
                 output read_data);

endinterface
