# ----------------------------------------------------------------------------
# hfs_progress.sby : decode core progress bound and reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover
hold_prove
hold_cover
prove_n64
hold_prove_n64
hold_cover_n64

[options]
timeout 300
prove: mode prove
hold_prove: mode prove
prove_n64: mode prove
hold_prove_n64: mode prove
prove: depth 6
hold_prove: depth 6
prove_n64: depth 6
hold_prove_n64: depth 6
cover: mode cover
hold_cover: mode cover
hold_cover_n64: mode cover
cover: depth 24
hold_cover: depth 36
hold_cover_n64: depth 36

[engines]
prove: smtbmc yices
hold_prove: smtbmc yices
prove_n64: smtbmc yices
hold_prove_n64: smtbmc yices
cover: smtbmc yices
hold_cover: smtbmc yices
hold_cover_n64: smtbmc yices

# The elements, the CRC and path bits are cut to free outputs, and the
# macro read data is a free input. Decode timing does not depend on their
# values, and a free early stop only shortens a decode.
[script]
prove: read_slang -G HOLD=0 --blackboxed-module hfs_sc_pe --blackboxed-module hfs_path_crc --blackboxed-module hfs_path_bits --top hfs_progress_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_cfg_if.sv hfs_code_if.sv hfs_chan_if.sv hfs_outcome_if.sv hfs_decide_if.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_path_bits.sv hfs_path_prune.sv hfs_path_crc.sv hfs_path_unit.sv hfs_sc_sequencer.sv hfs_scl_core.sv hfs_progress_formal.sv
cover: read_slang -G HOLD=0 --blackboxed-module hfs_sc_pe --blackboxed-module hfs_path_crc --blackboxed-module hfs_path_bits --top hfs_progress_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_cfg_if.sv hfs_code_if.sv hfs_chan_if.sv hfs_outcome_if.sv hfs_decide_if.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_path_bits.sv hfs_path_prune.sv hfs_path_crc.sv hfs_path_unit.sv hfs_sc_sequencer.sv hfs_scl_core.sv hfs_progress_formal.sv
hold_prove: read_slang -G HOLD=1 --blackboxed-module hfs_sc_pe --blackboxed-module hfs_path_crc --blackboxed-module hfs_path_bits --top hfs_progress_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_cfg_if.sv hfs_code_if.sv hfs_chan_if.sv hfs_outcome_if.sv hfs_decide_if.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_path_bits.sv hfs_path_prune.sv hfs_path_crc.sv hfs_path_unit.sv hfs_sc_sequencer.sv hfs_scl_core.sv hfs_progress_formal.sv
prove_n64: read_slang -G HOLD=0 -G CODE_LOG2=6 -G BOUND=2400 --blackboxed-module hfs_sc_pe --blackboxed-module hfs_path_crc --blackboxed-module hfs_path_bits --top hfs_progress_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_cfg_if.sv hfs_code_if.sv hfs_chan_if.sv hfs_outcome_if.sv hfs_decide_if.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_path_bits.sv hfs_path_prune.sv hfs_path_crc.sv hfs_path_unit.sv hfs_sc_sequencer.sv hfs_scl_core.sv hfs_progress_formal.sv
hold_prove_n64: read_slang -G HOLD=1 -G CODE_LOG2=6 -G BOUND=2400 --blackboxed-module hfs_sc_pe --blackboxed-module hfs_path_crc --blackboxed-module hfs_path_bits --top hfs_progress_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_cfg_if.sv hfs_code_if.sv hfs_chan_if.sv hfs_outcome_if.sv hfs_decide_if.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_path_bits.sv hfs_path_prune.sv hfs_path_crc.sv hfs_path_unit.sv hfs_sc_sequencer.sv hfs_scl_core.sv hfs_progress_formal.sv
hold_cover_n64: read_slang -G HOLD=1 -G CODE_LOG2=6 -G BOUND=2400 --blackboxed-module hfs_sc_pe --blackboxed-module hfs_path_crc --blackboxed-module hfs_path_bits --top hfs_progress_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_cfg_if.sv hfs_code_if.sv hfs_chan_if.sv hfs_outcome_if.sv hfs_decide_if.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_path_bits.sv hfs_path_prune.sv hfs_path_crc.sv hfs_path_unit.sv hfs_sc_sequencer.sv hfs_scl_core.sv hfs_progress_formal.sv
hold_cover: read_slang -G HOLD=1 --blackboxed-module hfs_sc_pe --blackboxed-module hfs_path_crc --blackboxed-module hfs_path_bits --top hfs_progress_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_cfg_if.sv hfs_code_if.sv hfs_chan_if.sv hfs_outcome_if.sv hfs_decide_if.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_path_bits.sv hfs_path_prune.sv hfs_path_crc.sv hfs_path_unit.sv hfs_sc_sequencer.sv hfs_scl_core.sv hfs_progress_formal.sv
cutpoint -blackbox
prep -top hfs_progress_formal

[files]
rtl/hfs_pkg.sv
rtl/hfs_polar_tables_pkg.sv
rtl/hfs_cfg_if.sv
rtl/hfs_code_if.sv
rtl/hfs_chan_if.sv
rtl/hfs_outcome_if.sv
rtl/hfs_decide_if.sv
rtl/hfs_bank_if.sv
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
dv/formal/hfs_progress_formal.sv
