// ----------------------------------------------------------------------------
// hfs_checkers.f : bound checker modules for simulation
// ----------------------------------------------------------------------------
rtl/checkers/hfs_regs_checker.sv
rtl/checkers/hfs_search_scheduler_checker.sv
rtl/checkers/hfs_result_builder_checker.sv
rtl/checkers/hfs_result_fifo_checker.sv
rtl/checkers/hfs_front_checker.sv
rtl/checkers/hfs_rate_checker.sv
rtl/checkers/hfs_code_checker.sv
rtl/checkers/hfs_core_checker.sv
rtl/checkers/hfs_path_checker.sv
rtl/checkers/hfs_cover_checker.sv
rtl/checkers/hfs_bank_checker.sv
