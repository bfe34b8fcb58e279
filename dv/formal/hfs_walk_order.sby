# ----------------------------------------------------------------------------
# hfs_walk_order.sby : tree walk reaches a parity leaf, proof and reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top hfs_walk_order_formal hfs_pkg.sv hfs_polar_tables_pkg.sv hfs_code_if.sv hfs_decide_if.sv hfs_sc_sequencer.sv hfs_walk_order_formal.sv
prep -top hfs_walk_order_formal

[files]
rtl/hfs_pkg.sv
rtl/hfs_polar_tables_pkg.sv
rtl/hfs_code_if.sv
rtl/hfs_decide_if.sv
rtl/hfs_sc_sequencer.sv
dv/formal/hfs_walk_order_formal.sv
