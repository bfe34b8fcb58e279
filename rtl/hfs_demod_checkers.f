// ----------------------------------------------------------------------------
// hfs_demod_checkers.f : bound checker modules of hfs_demod_top
// ----------------------------------------------------------------------------
rtl/checkers/demod/hfs_demod_regs_checker.sv
rtl/checkers/demod/hfs_demod_intake_checker.sv
rtl/checkers/demod/hfs_demod_dmrs_checker.sv
rtl/checkers/demod/hfs_demod_estimator_checker.sv
rtl/checkers/demod/hfs_demod_combiner_checker.sv
rtl/checkers/demod/hfs_demod_noise_checker.sv
rtl/checkers/demod/hfs_demod_emitter_checker.sv
rtl/checkers/demod/hfs_demod_top_checker.sv
