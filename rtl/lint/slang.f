// ============================================================================
// slang.f  slang lint waivers for the shipped build
// ============================================================================

// Simulation models of the hard macros are not shipped RTL, so their style is
// not held to the design's lint rules.
--suppress-warnings rtl/macros/*

// The package constants are shared with the testbenches, and not every one
// is read by the RTL.
-Wno-unused-package-parameter
