// ============================================================================
// files.f  Sources of the 3-core sequencer property wrapper testbench
// ============================================================================
dv/formal/fv_rsq_tmr.sv
