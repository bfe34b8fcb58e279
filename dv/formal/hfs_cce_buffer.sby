# ----------------------------------------------------------------------------
# hfs_cce_buffer.sby : CCE buffer proof and reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfs_cce_buffer_formal hfs_pkg.sv hfs_stream_if.sv hfs_cce_rd_if.sv hfs_store_if.sv hfs_cce_buffer.sv hfs_cce_buffer_formal.sv
prep -top hfs_cce_buffer_formal

[files]
rtl/hfs_pkg.sv
rtl/hfs_stream_if.sv
rtl/hfs_cce_rd_if.sv
rtl/hfs_store_if.sv
rtl/hfs_cce_buffer.sv
dv/formal/hfs_cce_buffer_formal.sv
