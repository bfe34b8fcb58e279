# ----------------------------------------------------------------------------
# hfs_desc_queue.sby : descriptor queue proof and reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 52

[engines]
smtbmc yices

[script]
read_slang --top hfs_desc_queue_formal hfs_pkg.sv hfs_desc_if.sv hfs_desc_queue.sv hfs_desc_queue_formal.sv
prep -top hfs_desc_queue_formal

[files]
rtl/hfs_pkg.sv
rtl/hfs_desc_if.sv
rtl/hfs_desc_queue.sv
dv/formal/hfs_desc_queue_formal.sv
