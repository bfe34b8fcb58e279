# ----------------------------------------------------------------------------
# hfs_result_fifo.sby : result FIFO proof and reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top hfs_result_fifo_formal hfs_pkg.sv hfs_result_if.sv hfs_flop_array.sv hfs_result_fifo.sv hfs_result_fifo_formal.sv
prep -top hfs_result_fifo_formal

[files]
rtl/hfs_pkg.sv
rtl/hfs_result_if.sv
rtl/hfs_flop_array.sv
rtl/hfs_result_fifo.sv
dv/formal/hfs_result_fifo_formal.sv
