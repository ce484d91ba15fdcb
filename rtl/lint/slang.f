// ============================================================================
// slang.f  slang lint waivers for the shipped build
// ============================================================================

// Simulation models of the hard macros are not shipped RTL, so their style is
// not held to the design's lint rules.
--suppress-warnings rtl/macros/*
