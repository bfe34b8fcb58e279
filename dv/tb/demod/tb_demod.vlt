// ----------------------------------------------------------------------------
// tb_demod.vlt : lint waivers of the demodulator testbench
// ----------------------------------------------------------------------------
`verilator_config

// Port bundle
// The classes drive and sample the bundle through a virtual interface, which
// lint does not follow.
lint_off -rule UNDRIVEN -file "*/tb_demod_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/tb_demod_if.sv"

// Testbench classes
// Members are set and read through class handles, which lint does not track,
// and register words are passed whole with only some fields read.
lint_off -rule UNDRIVEN -file "*/hfs_demod_tb_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/hfs_demod_tb_pkg.sv"
lint_off -rule UNDRIVEN -file "*/hfs_demod_tb_outcome_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/hfs_demod_tb_outcome_pkg.sv"
lint_off -rule UNDRIVEN -file "*/hfs_demod_tb_corner_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/hfs_demod_tb_corner_pkg.sv"

// Each package holds several classes of the bench.
lint_off -rule DECLFILENAME -file "*/hfs_demod_tb_pkg.sv"
lint_off -rule DECLFILENAME -file "*/hfs_demod_tb_outcome_pkg.sv"
lint_off -rule DECLFILENAME -file "*/hfs_demod_tb_corner_pkg.sv"
