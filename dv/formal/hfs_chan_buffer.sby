# ----------------------------------------------------------------------------
# hfs_chan_buffer.sby : channel buffer proof and reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfs_chan_buffer_formal hfs_pkg.sv hfs_chan_if.sv hfs_flop_1w2r.sv hfs_chan_buffer.sv hfs_chan_buffer_formal.sv
prep -top hfs_chan_buffer_formal
memory_map
opt -fast

[files]
rtl/hfs_pkg.sv
rtl/hfs_chan_if.sv
rtl/hfs_flop_1w2r.sv
rtl/hfs_chan_buffer.sv
dv/formal/hfs_chan_buffer_formal.sv
