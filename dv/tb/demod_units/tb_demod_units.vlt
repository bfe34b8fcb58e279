// ----------------------------------------------------------------------------
// tb_demod_units.vlt : lint waivers of the demodulator unit benches
// ----------------------------------------------------------------------------
`verilator_config

// Shared definitions
// Each bench builds a part of the block, so some constants of the package
// and some signals of the interfaces have no reader or no driver here.
lint_off -rule UNUSEDPARAM -file "*/hfs_demod_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/hfs_demod_*_if.sv"
lint_off -rule UNDRIVEN -file "*/hfs_demod_*_if.sv"

// The ABORT pulse keeps the register name of the specification.
lint_off -rule SYMRSVDWORD -file "*/hfs_demod_cfg_if.sv" -match "*'abort'*"

// Stand-ins and monitors
// They keep their own queues and counters in blocking variables, read in the
// same edge, and drive the units with nonblocking assignments.
lint_off -rule BLKSEQ -file "*/tb_demod_backend.sv"
lint_off -rule BLKSEQ -file "*/tb_demod_emitter.sv"

// Group indices are ints, and only their low bits index the map.
lint_off -rule UNUSEDSIGNAL -file "*/hfs_demod_unit_tb_pkg.sv"

// The model returns every measurement in one call, and the emitter bench
// takes only the gain.
lint_off -rule UNUSEDSIGNAL -file "*/tb_demod_emitter.sv" -match "*unction variable*"
