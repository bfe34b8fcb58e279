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
read_slang --top hfs_ownership_formal hfs_pkg.sv hfs_bank_if.sv hfs_sc_pe.sv hfs_llr_mem.sv hfs_sc_datapath.sv hfs_psum_network.sv hfs_ownership_formal.sv
prep -top hfs_ownership_formal

[files]
rtl/hfs_pkg.sv
rtl/hfs_bank_if.sv
rtl/hfs_sc_pe.sv
rtl/hfs_llr_mem.sv
rtl/hfs_sc_datapath.sv
rtl/hfs_psum_network.sv
dv/formal/hfs_ownership_formal.sv
