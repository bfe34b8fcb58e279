// ----------------------------------------------------------------------------
// hfs_demod_top.f : synthesizable file list of hfs_demod_top
// ----------------------------------------------------------------------------
// Shared definitions
rtl/hfs_demod_pkg.sv
rtl/hfs_demod_cfg_if.sv
rtl/hfs_demod_load_if.sv
rtl/hfs_demod_cmd_if.sv
rtl/hfs_demod_pilot_if.sv
rtl/hfs_demod_dmrs_if.sv
rtl/hfs_demod_ring_if.sv
rtl/hfs_demod_store_if.sv
rtl/hfs_demod_chan_if.sv
rtl/hfs_demod_resid_if.sv
// Memory wrappers
rtl/hfs_flop_array.sv
rtl/hfs_rf_1r1w_128x64.sv
rtl/hfs_ram_1p_128x64.sv
rtl/hfs_demod_ring.sv
rtl/hfs_demod_store.sv
// Control
rtl/hfs_demod_cmd_queue.sv
rtl/hfs_demod_regs.sv
// Load path
rtl/hfs_demod_intake.sv
rtl/hfs_demod_gold_jump.sv
rtl/hfs_demod_dmrs.sv
rtl/hfs_demod_estimator.sv
rtl/hfs_demod_combiner.sv
rtl/hfs_demod_noise.sv
// Image path
rtl/hfs_demod_owner_table.sv
rtl/hfs_demod_scan.sv
rtl/hfs_demod_scrambler.sv
rtl/hfs_demod_llr.sv
rtl/hfs_demod_packer.sv
rtl/hfs_demod_emitter.sv
// Top
rtl/hfs_demod_top.sv
