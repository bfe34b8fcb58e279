# ----------------------------------------------------------------------------
# m01.eqy : CCE buffer read alignment reset value
# ----------------------------------------------------------------------------
# mutants.py runs this from a folder that holds gold, the unmutated tree, and
# gate, the copy with the mutant.

[gold]
read_slang --top hfs_cce_buffer_ports gold/rtl/hfs_pkg.sv gold/rtl/hfs_stream_if.sv gold/rtl/hfs_cce_rd_if.sv gold/rtl/hfs_store_if.sv gold/rtl/hfs_cce_buffer.sv gold/dv/mutants/eqy/hfs_cce_buffer_ports.sv
prep -top hfs_cce_buffer_ports

[gate]
read_slang --top hfs_cce_buffer_ports gate/rtl/hfs_pkg.sv gate/rtl/hfs_stream_if.sv gate/rtl/hfs_cce_rd_if.sv gate/rtl/hfs_store_if.sv gate/rtl/hfs_cce_buffer.sv gate/dv/mutants/eqy/hfs_cce_buffer_ports.sv
prep -top hfs_cce_buffer_ports

# Ports and intake registers
# Every port is matched, and so is each register of the stream intake. The
# read alignment registers and the window stay unmatched, so the partition of
# rd_data holds both copies of them.
[match *]
nodefault
gold-match /[a-z0-9_]+/
gold-match u_unit.beat_count
gold-match u_unit.cce_run
gold-match u_unit.cce_fill
gold-match u_unit.low_half

[collect *]
group rd_*
group store_*
group stream_*

[strategy pdr]
use sby
engine abc pdr
xprop on
timeout 300
