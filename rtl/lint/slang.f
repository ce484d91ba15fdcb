// ============================================================================
// slang.f  slang lint waivers for the shipped build
// ============================================================================

// Simulation models of the hard macros are not shipped RTL, so their style is
// not held to the design's lint rules.
--suppress-warnings rtl/macros/*

// The package constants are shared with the testbenches, and not every one
// is read by the RTL.
-Wno-unused-package-parameter

// Core 2's interrupt and debug request inputs are read in neither build,
// because the lock-mode request source is core 0 or core 1. slang cannot
// waive a single port, so unused ports are left to Verilator, whose waiver
// names these two alone.
-Wno-unused-port
