// ============================================================================
// files.f  Sources of the forward recovery bound wrapper testbench
// ============================================================================
dv/formal/fv_rsq_fwd.sv
