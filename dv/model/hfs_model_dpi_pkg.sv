// ----------------------------------------------------------------------------
// hfs_model_dpi_pkg.sv : DPI-C imports of the reference model
// ----------------------------------------------------------------------------

package hfs_model_dpi_pkg;

  // ==========================================================================
  // Jobs
  // ==========================================================================

  import "DPI-C" function int hfs_model_new();
  import "DPI-C" function int hfs_model_load(input string path);
  import "DPI-C" function void hfs_model_free(input int h);
  import "DPI-C" function void hfs_model_set_cfg(
    input int h,
    input int mode,
    input int list_size,
    input int budget
  );
  import "DPI-C" function void hfs_model_set_rnti(
    input int h,
    input int entry,
    input int value,
    input int enable
  );
  import "DPI-C" function void hfs_model_push_desc(
    input int h,
    input int word
  );
  import "DPI-C" function void hfs_model_push_llr(
    input int h,
    input int llr
  );

  // Job contents
  import "DPI-C" function int hfs_model_mode(input int h);
  import "DPI-C" function int hfs_model_list_size(input int h);
  import "DPI-C" function int hfs_model_budget(input int h);
  import "DPI-C" function int hfs_model_rnti(
    input int h,
    input int entry
  );
  import "DPI-C" function int hfs_model_desc_count(input int h);
  import "DPI-C" function int hfs_model_desc(
    input int h,
    input int i
  );
  import "DPI-C" function int hfs_model_llr_count(input int h);
  import "DPI-C" function int hfs_model_llr(
    input int h,
    input int i
  );
  import "DPI-C" function int hfs_model_truth_kind(
    input int h,
    input int i
  );
  import "DPI-C" function int hfs_model_truth_rnti(
    input int h,
    input int i
  );
  import "DPI-C" function int hfs_model_truth_bit(
    input int h,
    input int i,
    input int bit_index
  );

  // Run and record stream
  import "DPI-C" function int hfs_model_run(
    input int h,
    input int l_max
  );
  import "DPI-C" function longint unsigned hfs_model_beat(
    input int h,
    input int j
  );
  import "DPI-C" function int hfs_model_beat_last(
    input int h,
    input int j
  );
  import "DPI-C" function int hfs_model_record_count(input int h);
  import "DPI-C" function int hfs_model_cnt(
    input int h,
    input int which
  );

  // ==========================================================================
  // Code construction
  // ==========================================================================

  import "DPI-C" function int hfs_model_code(
    input int a,
    input int e,
    input int pbch
  );
  import "DPI-C" function int hfs_model_code_rm_mode();
  import "DPI-C" function int hfs_model_code_frozen(input int pos);
  import "DPI-C" function int hfs_model_code_pi(input int k);
  import "DPI-C" function int hfs_model_code_crc_init();
  import "DPI-C" function int hfs_model_code_node_type(
    input int stage,
    input int index
  );
  import "DPI-C" function int hfs_model_crc_row(input int exponent);

  // ==========================================================================
  // Rate recovery
  // ==========================================================================

  import "DPI-C" function void hfs_model_rate(
    input int h,
    input int first_cce,
    input int agg_level,
    input int a,
    input int pbch
  );
  import "DPI-C" function int hfs_model_rate_llr(input int pos);

  // ==========================================================================
  // Decode of one hypothesis
  // ==========================================================================

  import "DPI-C" function void hfs_model_chan_set(
    input int pos,
    input int llr
  );
  import "DPI-C" function void hfs_model_decode(
    input int h,
    input int list_size,
    input int rnti_set,
    input int pbch
  );
  import "DPI-C" function int hfs_model_out_stopped();
  import "DPI-C" function int hfs_model_out_live(input int lane);
  import "DPI-C" function int hfs_model_out_mask(input int lane);
  import "DPI-C" function int hfs_model_out_metric(input int lane);
  import "DPI-C" function int hfs_model_out_bit(
    input int lane,
    input int i
  );
  import "DPI-C" function int hfs_model_out_selections();

endpackage
