# ----------------------------------------------------------------------------
# hfs_search_scheduler.sby : search scheduler proof and reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top hfs_search_scheduler_formal hfs_pkg.sv hfs_cfg_if.sv hfs_stream_if.sv hfs_desc_if.sv hfs_hyp_if.sv hfs_record_cmd_if.sv hfs_search_scheduler.sv hfs_search_scheduler_formal.sv
prep -top hfs_search_scheduler_formal

[files]
rtl/hfs_pkg.sv
rtl/hfs_cfg_if.sv
rtl/hfs_stream_if.sv
rtl/hfs_desc_if.sv
rtl/hfs_hyp_if.sv
rtl/hfs_record_cmd_if.sv
rtl/hfs_search_scheduler.sv
dv/formal/hfs_search_scheduler_formal.sv
