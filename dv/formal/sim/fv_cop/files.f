// ============================================================================
// files.f  Sources of the coprocessor buffer property wrapper testbench
// ============================================================================
dv/formal/fv_cop.sv
