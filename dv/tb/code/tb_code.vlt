// ----------------------------------------------------------------------------
// tb_code.vlt : Verilator waivers of the code-constructor bench
// ----------------------------------------------------------------------------
`verilator_config

// Partial design
// The bench elaborates the constructor without the other units, so the
// package constants those units use stay unread here.
lint_off -rule UNUSEDPARAM -file "*/hfs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/hfs_polar_tables_pkg.sv"
