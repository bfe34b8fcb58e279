# ----------------------------------------------------------------------------
# m11.eqy : sequencer decided-bit reset value
# ----------------------------------------------------------------------------
# mutants.py runs this from a folder that holds gold, the unmutated tree, and
# gate, the copy with the mutant.

[gold]
read_slang --top hfs_sc_sequencer_ports gold/rtl/hfs_pkg.sv gold/rtl/hfs_code_if.sv gold/rtl/hfs_decide_if.sv gold/rtl/hfs_sc_sequencer.sv gold/dv/mutants/eqy/hfs_sc_sequencer_ports.sv
prep -top hfs_sc_sequencer_ports

[gate]
read_slang --top hfs_sc_sequencer_ports gate/rtl/hfs_pkg.sv gate/rtl/hfs_code_if.sv gate/rtl/hfs_decide_if.sv gate/rtl/hfs_sc_sequencer.sv gate/dv/mutants/eqy/hfs_sc_sequencer_ports.sv
prep -top hfs_sc_sequencer_ports

# Ports and walk registers
# Every port is matched, and so is every register of the walk, the request
# queue and the lookahead. decided and beta_source stay unmatched, so the
# partition of combine_beta holds both copies of them.
[match *]
nodefault
gold-match /[a-z0-9_]+/
gold-match u_unit.state
gold-match u_unit.node_stage
gold-match u_unit.node_index
gold-match u_unit.node_type
gold-match u_unit.right_type
gold-match u_unit.op_g
gold-match u_unit.op_row
gold-match u_unit.n_reg
gold-match u_unit.list_size
gold-match u_unit.live_reg
gold-match u_unit.fork_step
gold-match u_unit.fork_total
gold-match u_unit.bit_index
gold-match u_unit.settle
gold-match u_unit.released
gold-match u_unit.release_pulse
gold-match u_unit.info_next
gold-match u_unit.pi_current
gold-match u_unit.queue
gold-match u_unit.queue_count
gold-match u_unit.queue_head
gold-match u_unit.queue_tail

[collect *]
group code_*
group decide_*
group remap_*
group issue_*
group target_*
group combine_*
group live
group n_log2
group u_unit.queue
group u_unit.right_type

[strategy pdr]
use sby
engine abc pdr
xprop on
timeout 300
