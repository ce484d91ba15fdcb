// ============================================================================
// hwd_dcls.vlt  Verilator lint waivers for the shipped build
// ============================================================================
`verilator_config

// ----------------------------------------------------------------------------
// Macro models
// ----------------------------------------------------------------------------
// Simulation models of the hard macros are not shipped RTL, so their style is
// not held to the design's lint rules.
lint_off -file "*rtl/macros/*"

// ----------------------------------------------------------------------------
// Shared package
// ----------------------------------------------------------------------------
// The package constants are shared with the testbenches, and not every one
// is read by the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/hwd_pkg.sv"

// ----------------------------------------------------------------------------
// Comparator with two cores
// ----------------------------------------------------------------------------
// Core 2's vector and the sequencer masks are read only with three cores.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_cmp.sv" -match "*'i_c'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_cmp.sv" -match "*'i_mask'*"
