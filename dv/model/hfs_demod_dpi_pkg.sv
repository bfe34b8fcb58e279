// ----------------------------------------------------------------------------
// hfs_demod_dpi_pkg.sv : DPI-C imports of the demodulator model
// ----------------------------------------------------------------------------

package hfs_demod_dpi_pkg;

  // ==========================================================================
  // Configuration and load
  // ==========================================================================

  import "DPI-C" function int hfs_demod_configure(
    input int map_lo,
    input int map_hi,
    input int coreset,
    input int position,
    input int scramble,
    input int demod,
    input int fallback
  );
  import "DPI-C" function int hfs_demod_beats();
  import "DPI-C" function int hfs_demod_cce_count();
  import "DPI-C" function void hfs_demod_put_beat(input longint data);
  import "DPI-C" function int hfs_demod_finish();
  import "DPI-C" function void hfs_demod_measurements(
    output longint energy,
    output int     weight,
    output longint power,
    output int     pilots,
    output int     gain,
    output int     gain_shift
  );

  // ==========================================================================
  // Images
  // ==========================================================================

  import "DPI-C" function int hfs_demod_image(
    input int level,
    input int rnti,
    input int n_id
  );
  import "DPI-C" function longint hfs_demod_image_beat(input int index);
  import "DPI-C" function int hfs_demod_image_llr(input int index);

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  import "DPI-C" function void hfs_demod_make_load(
    input int seed,
    input int snr_centi_db,
    input int channel,
    input int amplitude
  );
  import "DPI-C" function int hfs_demod_stim_count();
  import "DPI-C" function longint hfs_demod_stim_beat(input int index);

  // ==========================================================================
  // Stages
  // ==========================================================================

  import "DPI-C" function int hfs_demod_illegal();
  import "DPI-C" function int hfs_demod_owner(input int bundle);
  import "DPI-C" function int hfs_demod_exponent(input int reg_index);
  import "DPI-C" function int hfs_demod_mantissa(
    input int reg_index,
    input int data_re,
    input int part
  );
  import "DPI-C" function int hfs_demod_pilot_sign(
    input int rb,
    input int symbol,
    input int pilot,
    input int which
  );
  import "DPI-C" function void hfs_demod_candidate_re(
    input  int level,
    input  int candidate,
    input  int index,
    output int reg_index,
    output int data_re
  );
  import "DPI-C" function void hfs_demod_ls(
    input  int antenna,
    input  int rb,
    input  int symbol,
    input  int pilot,
    output int value_i,
    output int value_q
  );
  import "DPI-C" function void hfs_demod_hest(
    input  int antenna,
    input  int rb,
    input  int pilot,
    output int value_i,
    output int value_q
  );
  import "DPI-C" function void hfs_demod_chan(
    input  int antenna,
    input  int rb,
    input  int subcarrier,
    output int value_i,
    output int value_q
  );
  import "DPI-C" function void hfs_demod_z(
    input  int     reg_index,
    input  int     data_re,
    output longint value_i,
    output longint value_q
  );

  // ==========================================================================
  // Store and gain overrides
  // ==========================================================================

  import "DPI-C" function void hfs_demod_set_mantissa(
    input int reg_index,
    input int data_re,
    input int part,
    input int value
  );
  import "DPI-C" function void hfs_demod_set_exponent(
    input int reg_index,
    input int value
  );
  import "DPI-C" function void hfs_demod_set_gain(
    input int gain,
    input int shift
  );

endpackage
