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
// Core 2 ports with two cores
// ----------------------------------------------------------------------------
// The third core exists only with CORES = 3. Its outputs are tied to 0 by the
// port unit, because a core held in reset gets no valid or ready, and its
// inputs are unused there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_ports.sv" -match "*'i_c2_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_cop_ports.sv" -match "*'i_c2_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_cop_ports.sv" -match "*'i_cp2_*"

// Core 2's interrupt and debug request inputs stay unused with three cores as
// well, because the lock-mode request source is core 0 or core 1.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_dcls.sv" -match "*'i_c2_irq_in'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_dcls.sv" -match "*'i_c2_dbg_req_in'*"

// The per-core hold and mask of the channel act only with three cores.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_chan.sv" -match "*'i_core_hold'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_chan.sv" -match "*'i_mask'*"

// The control fields of the two system majorities are compared in the
// forward pipeline only with three cores.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_chan_stage.sv" -match "*'i_ctrl*"

// ----------------------------------------------------------------------------
// Comparator with two cores
// ----------------------------------------------------------------------------
// Core 2's vector and the sequencer masks are read only with three cores.
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_cmp.sv" -match "*'i_c'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/hwd_cmp.sv" -match "*'i_mask'*"
