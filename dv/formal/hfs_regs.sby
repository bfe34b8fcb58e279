# ----------------------------------------------------------------------------
# hfs_regs.sby : register block proof and reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfs_regs_formal hfs_pkg.sv hfs_cfg_if.sv hfs_stream_if.sv hfs_desc_if.sv hfs_regs.sv hfs_desc_queue.sv hfs_regs_formal.sv
prep -top hfs_regs_formal

[files]
rtl/hfs_pkg.sv
rtl/hfs_cfg_if.sv
rtl/hfs_stream_if.sv
rtl/hfs_desc_if.sv
rtl/hfs_regs.sv
rtl/hfs_desc_queue.sv
dv/formal/hfs_regs_formal.sv
