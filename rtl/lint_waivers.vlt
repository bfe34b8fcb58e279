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
