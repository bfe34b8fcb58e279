// ----------------------------------------------------------------------------
// hfs_top.f : synthesizable file list of hfs_top
// ----------------------------------------------------------------------------
// Shared definitions
rtl/hfs_pkg.sv
rtl/hfs_polar_tables_pkg.sv
rtl/hfs_cfg_if.sv
rtl/hfs_stream_if.sv
rtl/hfs_desc_if.sv
rtl/hfs_hyp_if.sv
rtl/hfs_cce_rd_if.sv
rtl/hfs_store_if.sv
rtl/hfs_bank_if.sv
rtl/hfs_chan_if.sv
rtl/hfs_code_if.sv
rtl/hfs_outcome_if.sv
rtl/hfs_record_cmd_if.sv
rtl/hfs_result_if.sv
rtl/hfs_decide_if.sv
// Memory wrappers
rtl/hfs_flop_array.sv
rtl/hfs_rf_1r1w.sv
rtl/hfs_flop_1w2r.sv
// Control
rtl/hfs_regs.sv
rtl/hfs_desc_queue.sv
rtl/hfs_search_scheduler.sv
rtl/hfs_result_builder.sv
rtl/hfs_result_fifo.sv
// Bank array
rtl/hfs_bank_array.sv
// Front end
rtl/hfs_cce_buffer.sv
rtl/hfs_rate_recovery.sv
rtl/hfs_chan_buffer.sv
// Code construction
rtl/hfs_polar_rom.sv
rtl/hfs_code_pi_table.sv
rtl/hfs_code_node_table.sv
rtl/hfs_code_constructor.sv
// Decode core
rtl/hfs_sc_pe.sv
rtl/hfs_llr_mem.sv
rtl/hfs_sc_datapath.sv
rtl/hfs_psum_network.sv
rtl/hfs_path_bits.sv
rtl/hfs_path_prune.sv
rtl/hfs_path_crc.sv
rtl/hfs_path_unit.sv
rtl/hfs_sc_sequencer.sv
rtl/hfs_scl_core.sv
// Top
rtl/hfs_top.sv
