# ----------------------------------------------------------------------------
# hfs_ownership.sby : lazy-copy row ownership proof and reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
timeout 800
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --blackboxed-module fakeregfile_32x46 --top hfs_ownership_formal hfs_pkg.sv fakeregfile_32x46.sv hfs_flop_array.sv hfs_rf_1r1w.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_ownership_formal.sv
cutpoint -blackbox
prep -top hfs_ownership_formal

[files]
rtl/hfs_pkg.sv
dv/models/fakeregfile_32x46.sv
rtl/hfs_flop_array.sv
rtl/hfs_rf_1r1w.sv
rtl/hfs_sc_pe.sv
rtl/hfs_llr_mem.sv
rtl/hfs_sc_datapath.sv
rtl/hfs_psum_network.sv
dv/formal/hfs_ownership_formal.sv
