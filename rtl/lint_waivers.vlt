// ----------------------------------------------------------------------------
// lint_waivers.vlt : Verilator lint waivers of the shipped build
// ----------------------------------------------------------------------------
`verilator_config

// Macro tiling
// The last macro of a row is padded to 46 bits, and its spare outputs are
// never read.
lint_off -rule UNUSEDSIGNAL -file "*/hfs_rf_1r1w.sv" -match "*'rdata_padded'*"

// Flop arrays
// A combinational read has no use for the read enable, which is kept so both
// read styles share one port list.
lint_off -rule UNUSEDSIGNAL -file "*/hfs_flop_array.sv" -match "Signal is not used: 're'"

// Decision interface
// It carries the whole hypothesis record; its placement fields (first CCE,
// level, E and K) have no use once the code tables exist.
lint_off -rule UNUSEDSIGNAL -file "*/hfs_decide_if.sv" -match "*'hyp'*"

// Demodulator limits
// The largest RB count and the subcarriers of an RB size the testbenches'
// arrays, and the RTL derives its own widths from them only indirectly.
lint_off -rule UNUSEDPARAM -file "*/hfs_demod_pkg.sv" -match "*'MAX_RB'*"
lint_off -rule UNUSEDPARAM -file "*/hfs_demod_pkg.sv" -match "*'RB_SUBCARRIERS'*"

// Demodulator command name
// ABORT is the register field's name. Verilator only notes that it is also a
// C library function.
lint_off -rule SYMRSVDWORD -file "*/hfs_demod_cfg_if.sv" -match "*'abort'*"

// Ring rows
// RE 1 of every even beat is a pilot, which the estimator takes from the
// intake, so the combiner never reads those bits of a ring row.
lint_off -rule UNUSEDSIGNAL -file "*/hfs_demod_ring_if.sv" -match "*'read_data'[63:32]*"

// Store padding
// Bits 127:126 of a store row are padding and are written as zero.
lint_off -rule UNUSEDSIGNAL -file "*/hfs_demod_store_if.sv" -match "*'read_data'[127:126]*"

// Pilot tags
// The RB and symbol of a DMRS pattern are checked against the pilot by the
// estimator checker only, because both sides count the same input order.
lint_off -rule UNUSEDSIGNAL -file "*/hfs_demod_dmrs_if.sv" -match "*'rb'*"
lint_off -rule UNUSEDSIGNAL -file "*/hfs_demod_dmrs_if.sv" -match "*'symbol'*"
