// ============================================================================
// files.f  Sources of the comparator unit testbench
// ============================================================================
rtl/hwd_pkg.sv
rtl/hwd_tr_tree_pkg.sv
rtl/hwd_tr_cell.sv
rtl/hwd_tr_tree.sv
rtl/hwd_tcm_check_cmp.sv
rtl/hwd_cmp.sv
rtl/hwd_fence.sv
rtl/hwd_fcu.sv
