// ----------------------------------------------------------------------------
// tb_core.vlt : Verilator waivers of the decode-core benches
// ----------------------------------------------------------------------------
`verilator_config

// Partial design
// The benches elaborate the decode core without the other units, so the
// package constants and interface members those units use stay unread here.
lint_off -rule UNUSEDPARAM -file "*/hfs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/hfs_polar_tables_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/hfs_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/hfs_decide_if.sv" -match "*'hyp'*"

// Testbench classes
// Lint treats class members as module signals and misses the writes made
// through handles, so the members of the hypothesis class are waived.
lint_off -rule DECLFILENAME -file "*/tb_core.sv" -match "*CLASS name*"
lint_off -rule UNDRIVEN -file "*/tb_core.sv"
lint_off -rule UNUSEDSIGNAL -file "*/tb_core.sv"

// Channel writer
// The bench plays the channel buffer from the reader side, so the writer
// members of the channel interface are unused.
lint_off -rule UNUSEDSIGNAL -file "*/hfs_chan_if.sv"
