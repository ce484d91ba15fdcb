// ============================================================================
// files.f  Sources of the voting property wrapper testbench
// ============================================================================
dv/formal/fv_vote.sv
