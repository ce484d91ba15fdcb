// ============================================================================
// files.f  Extra sources of the TCM unit testbench
// ============================================================================
