# ----------------------------------------------------------------------------
# hfs_walk_waits.sby : tree-walk wait arms, proof and reachability
# ----------------------------------------------------------------------------

[tasks]
fork
end
cover

[options]
timeout 600
fork: mode prove
end: mode prove
cover: mode cover
cover: depth 40

[engines]
fork: abc pdr
end: abc pdr
cover: smtbmc yices

# The elements, the CRC and path bits are cut to free outputs, and the
# macro read data is a free input. The walk does not depend on their values,
# and a free early stop only ends a decode sooner. The end task also cuts the
# LLR and partial-sum stores, whose contents the walk never reads.
[script]
fork: read_slang --blackboxed-module hfs_sc_pe --blackboxed-module hfs_path_crc --blackboxed-module hfs_path_bits --top hfs_walk_waits_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_cfg_if.sv hfs_code_if.sv hfs_chan_if.sv hfs_outcome_if.sv hfs_decide_if.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_path_bits.sv hfs_path_prune.sv hfs_path_crc.sv hfs_path_unit.sv hfs_sc_sequencer.sv hfs_scl_core.sv hfs_walk_waits_formal.sv
cover: read_slang --blackboxed-module hfs_sc_pe --blackboxed-module hfs_path_crc --blackboxed-module hfs_path_bits --top hfs_walk_waits_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_cfg_if.sv hfs_code_if.sv hfs_chan_if.sv hfs_outcome_if.sv hfs_decide_if.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_path_bits.sv hfs_path_prune.sv hfs_path_crc.sv hfs_path_unit.sv hfs_sc_sequencer.sv hfs_scl_core.sv hfs_walk_waits_formal.sv
end: read_slang -G CHECK_END=1 --blackboxed-module hfs_llr_mem --blackboxed-module hfs_psum_network --blackboxed-module hfs_sc_pe --blackboxed-module hfs_path_crc --blackboxed-module hfs_path_bits --top hfs_walk_waits_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_cfg_if.sv hfs_code_if.sv hfs_chan_if.sv hfs_outcome_if.sv hfs_decide_if.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_path_bits.sv hfs_path_prune.sv hfs_path_crc.sv hfs_path_unit.sv hfs_sc_sequencer.sv hfs_scl_core.sv hfs_walk_waits_formal.sv
cutpoint -blackbox
prep -top hfs_walk_waits_formal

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
dv/formal/hfs_walk_waits_formal.sv
