# ----------------------------------------------------------------------------
# hfs_search_scheduler.sby : search scheduler proofs and reachability
# ----------------------------------------------------------------------------

[tasks]
prove
cover
slot

[options]
timeout 300
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
slot: mode prove

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
slot: abc pdr

# The slot proof has a harness of its own with every input free. Its AIG
# takes no x, so the values of out-of-range part selects are made free.
[script]
prove: read_slang --top hfs_search_scheduler_formal hfs_pkg.sv hfs_cfg_if.sv hfs_stream_if.sv hfs_desc_if.sv hfs_hyp_if.sv hfs_record_cmd_if.sv hfs_search_scheduler.sv hfs_search_scheduler_formal.sv
cover: read_slang --top hfs_search_scheduler_formal hfs_pkg.sv hfs_cfg_if.sv hfs_stream_if.sv hfs_desc_if.sv hfs_hyp_if.sv hfs_record_cmd_if.sv hfs_search_scheduler.sv hfs_search_scheduler_formal.sv
slot: read_slang --top hfs_search_scheduler_slot_formal hfs_pkg.sv hfs_cfg_if.sv hfs_stream_if.sv hfs_desc_if.sv hfs_hyp_if.sv hfs_record_cmd_if.sv hfs_search_scheduler.sv hfs_search_scheduler_slot_formal.sv
prove: prep -top hfs_search_scheduler_formal
cover: prep -top hfs_search_scheduler_formal
slot: prep -top hfs_search_scheduler_slot_formal
slot: flatten
slot: techmap t:$shiftx t:$shift
slot: setundef -anyseq

[files]
rtl/hfs_pkg.sv
rtl/hfs_cfg_if.sv
rtl/hfs_stream_if.sv
rtl/hfs_desc_if.sv
rtl/hfs_hyp_if.sv
rtl/hfs_record_cmd_if.sv
rtl/hfs_search_scheduler.sv
dv/formal/hfs_search_scheduler_formal.sv
dv/formal/hfs_search_scheduler_slot_formal.sv
