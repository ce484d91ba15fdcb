// ============================================================================
// trace.f  Sources of the self-test pattern trace
// ============================================================================
rtl/hwd_pkg.sv
rtl/hwd_regs_pkg.sv
rtl/hwd_tr_tree_pkg.sv
rtl/hwd_tr_cell.sv
rtl/hwd_tr_tree.sv
rtl/hwd_tcm_check_cmp.sv
rtl/hwd_cmp.sv
rtl/hwd_fence.sv
rtl/hwd_fcu.sv
rtl/hwd_regs_copies.sv
rtl/hwd_regs_apb.sv
rtl/hwd_regs.sv
dv/stuckat/tb_trace.sv
