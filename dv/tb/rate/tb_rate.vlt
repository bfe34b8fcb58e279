// ----------------------------------------------------------------------------
// tb_rate.vlt : lint waivers of the rate recovery testbench
// ----------------------------------------------------------------------------
`verilator_config

// Shared package
// The bench builds three units of the block, which use a small part of the
// package's constants.
lint_off -rule UNUSEDPARAM -file "*/hfs_pkg.sv"
