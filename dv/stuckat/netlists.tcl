# ============================================================================
# netlists.tcl  Gate netlists of the checkers, fence gate and compare
# ============================================================================

set out $::env(STUCKAT_OUT)
set rtl {rtl/hwd_pkg.sv rtl/hwd_tr_tree_pkg.sv rtl/hwd_tr_cell.sv rtl/hwd_tr_tree.sv}
set regs_pkg rtl/hwd_regs_pkg.sv

# Simple gates and plain flip-flops only, so that the fault simulator reads
# every cell. The synchronous resets become gates in front of the flip-flops.
# Technology mapping without abc keeps the gates of each checker cell apart
# and keeps the RTL net names, which name the undetected faults.
proc gates {top file} {
  yosys synth -flatten -noabc -top $top
  yosys dffunmap
  yosys opt_clean
  yosys stat
  yosys write_verilog -noattr -noexpr $file
  yosys design -reset
}

# ----------------------------------------------------------------------------
# Comparator copy 0 tree at full width
# ----------------------------------------------------------------------------
yosys read_slang -D SYNTHESIS --keep-hierarchy {*}$rtl rtl/hwd_cmp.sv --top hwd_cmp
yosys hierarchy -top {hwd_tr_tree$hwd_cmp.u_tree0}
yosys rename {hwd_tr_tree$hwd_cmp.u_tree0} stuckat_cmp
gates stuckat_cmp $out/cmp.v

# ----------------------------------------------------------------------------
# Fence gate and the block's term joins, cone of the gate probe
# ----------------------------------------------------------------------------
yosys read_slang -D SYNTHESIS {*}$rtl rtl/hwd_fence.sv dv/stuckat/stuckat_fence.sv --top stuckat_fence
yosys proc
yosys delete w:o_gate_probe %ci* %n
gates stuckat_fence $out/fence.v

# ----------------------------------------------------------------------------
# Fault unit reaction trees, cone of the five roots and their column check
# ----------------------------------------------------------------------------
yosys read_slang -D SYNTHESIS {*}$rtl rtl/hwd_fcu.sv --top hwd_fcu
yosys rename hwd_fcu stuckat_fcu
yosys proc
yosys expose w:root w:column_error
yosys delete -output w:o_*
yosys delete w:root w:column_error %u %ci* %n
gates stuckat_fcu $out/fcu.v

# ----------------------------------------------------------------------------
# Fault unit repair hold-off, cut at the detection registers
# ----------------------------------------------------------------------------
yosys read_slang -D SYNTHESIS {*}$rtl rtl/hwd_fcu.sv --top hwd_fcu
yosys rename hwd_fcu stuckat_hold
yosys proc
yosys expose -input w:line_error w:swept_r w:stop_check_r w:root_error_r
yosys expose w:checker_fault w:stop_root
yosys delete -output w:o_*
yosys delete w:checker_fault w:stop_root %u %ci* %n
gates stuckat_hold $out/hold.v

# ----------------------------------------------------------------------------
# Register block select paths, from the copy registers
# ----------------------------------------------------------------------------
# The copy lines are the register outputs of hwd_regs_copies with no logic
# behind them, so the cut at them is the cut at the copy registers.
yosys read_slang -D SYNTHESIS {*}$rtl $regs_pkg rtl/hwd_regs_copies.sv rtl/hwd_regs_apb.sv rtl/hwd_regs.sv --top hwd_regs
yosys rename hwd_regs stuckat_select
yosys proc
yosys expose -input w:select_r w:check_inv_r w:gate_r w:gate_inv_r
yosys delete -output w:o_* w:o_select w:o_select_check w:o_gate_inject w:o_gate_check %u %u %u %d
yosys delete w:o_select w:o_select_check w:o_gate_inject w:o_gate_check %u %u %u %ci* %n
gates stuckat_select $out/select.v

# ----------------------------------------------------------------------------
# TCM check-bit compare, cut behind the self-test selects
# ----------------------------------------------------------------------------
yosys read_slang -D SYNTHESIS {*}$rtl rtl/hwd_tcm_check_cmp.sv --top hwd_tcm_check_cmp
yosys rename hwd_tcm_check_cmp stuckat_check
yosys proc
yosys expose -input w:compare_a w:compare_b
yosys delete w:o_differ %ci* %n
gates stuckat_check $out/check.v
