// ----------------------------------------------------------------------------
// hfs_demod_resid_if.sv : pilot sums for the noise estimate
// ----------------------------------------------------------------------------

interface hfs_demod_resid_if;
  import hfs_demod_pkg::*;

  localparam int COUNT_W = 4;

  // Every received pilot, whose LS energy is twice its own
  logic                      received;
  re_t                       received_re;

  // Every smoothed pilot with its time sum and estimate count, one part a
  // cycle, the in-phase part first
  logic                      smoothed;
  logic                      smoothed_part;
  logic signed [ HEST_W-1:0] smoothed_value;
  logic signed [ TSUM_W-1:0] smoothed_tsum;
  logic        [COUNT_W-1:0] smoothed_count;
  logic                      smoothed_last;

  // The last REG of the load is in the store
  logic                      stored;

  modport estimator(
      output received,
      output received_re,
      output smoothed,
      output smoothed_part,
      output smoothed_value,
      output smoothed_tsum,
      output smoothed_count,
      output smoothed_last
  );

  modport combiner(output stored);

  modport noise(
      input received,
      input received_re,
      input smoothed,
      input smoothed_part,
      input smoothed_value,
      input smoothed_tsum,
      input smoothed_count,
      input smoothed_last,
      input stored
  );

endinterface
