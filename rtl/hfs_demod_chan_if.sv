// ----------------------------------------------------------------------------
// hfs_demod_chan_if.sv : smoothed pilots from estimator to combiner
// ----------------------------------------------------------------------------

interface hfs_demod_chan_if;
  import hfs_demod_pkg::*;

  localparam int ENTRY_W = 3;

  // One part of smoothed pilot 3n+k' of one antenna, kept in entry
  // (3n+k') mod 8, the in-phase part first
  logic                        write;
  logic                        write_part;
  logic        [ANTENNA_W-1:0] write_antenna;
  logic        [  ENTRY_W-1:0] write_entry;
  logic signed [   HEST_W-1:0] write_value;

  // Every pilot an RB needs is written, with the RB's region edges
  logic                        rb_ready;
  logic                        rb_lowest;
  logic                        rb_highest;

  // The combiner no longer reads the pilots of its oldest RB
  logic                        rb_release;

  modport estimator(
      output write,
      output write_part,
      output write_antenna,
      output write_entry,
      output write_value,
      output rb_ready,
      output rb_lowest,
      output rb_highest,
      input rb_release
  );

  modport combiner(
      input write,
      input write_part,
      input write_antenna,
      input write_entry,
      input write_value,
      input rb_ready,
      input rb_lowest,
      input rb_highest,
      output rb_release
  );

endinterface
