// ----------------------------------------------------------------------------
// gl.vlt : waivers of the gate-level build
// ----------------------------------------------------------------------------
`verilator_config

// Cell models
// The ASAP7 models are read unchanged, and Verilator ignores their specify
// paths. Those carry zero delay, and nothing else in the build has any.
lint_off -rule SPECIFYIGN
