# ============================================================================
# netlists3.tcl  Gate netlists of the 3-core comparator and fence gate
# ============================================================================

set out $::env(STUCKAT_OUT)
set rtl {rtl/hwd_pkg.sv rtl/hwd_tr_tree_pkg.sv rtl/hwd_tr_cell.sv rtl/hwd_tr_tree.sv}

# Simple gates and plain flip-flops only, as for the 2-core netlists
proc gates {top file} {
  yosys synth -flatten -noabc -top $top
  yosys dffunmap
  yosys opt_clean
  yosys stat
  yosys write_verilog -noattr -noexpr $file
  yosys design -reset
}

# ----------------------------------------------------------------------------
# Comparator copy 0, majority and the trees of the three cores
# ----------------------------------------------------------------------------
# The cut is at the input registers of copy 0, and the roots are the words
# that reach the verdict stage.
yosys read_slang -D SYNTHESIS -G CORES=3 {*}$rtl rtl/hwd_cmp.sv --top hwd_cmp
yosys rename hwd_cmp stuckat_cmp3
yosys proc
yosys flatten
yosys expose -input w:copy0_a_r w:copy0_b_r w:g_triple.copy0_c_r
yosys expose w:u_tree0.o_root w:g_triple.g_core?1?.u_core_tree0.o_root w:g_triple.g_core?2?.u_core_tree0.o_root
yosys delete -output w:o_* w:*.o_root %d
yosys delete w:u_tree0.o_root w:g_triple.g_core?1?.u_core_tree0.o_root w:g_triple.g_core?2?.u_core_tree0.o_root %u %u %ci* %n
gates stuckat_cmp3 $out/cmp3.v

# ----------------------------------------------------------------------------
# Verdict stage of copy 0, cut at the words of both copies
# ----------------------------------------------------------------------------
# The alarm register of the copy takes the no-majority flag, with both rails
# inverted in the flipped test steps, so the flag is the observation point
# in its place. The cut is also at the core mask after the test mask select.
yosys read_slang -D SYNTHESIS -G CORES=3 {*}$rtl rtl/hwd_cmp.sv --top hwd_cmp
yosys rename hwd_cmp stuckat_verdict
yosys proc
yosys flatten
yosys expose -input w:g_triple.word w:g_triple.vote_mask
yosys expose w:g_triple.g_verdict?0?.no_major w:g_triple.g_verdict?0?.name_r w:g_triple.g_verdict?0?.minor_r
yosys delete -output w:o_*
yosys delete w:g_triple.g_verdict?0?.no_major w:g_triple.g_verdict?0?.name_r w:g_triple.g_verdict?0?.minor_r %u %u %ci* %n
gates stuckat_verdict $out/verdict.v

# ----------------------------------------------------------------------------
# Fence gate and the block's term joins, cone of the gate probe
# ----------------------------------------------------------------------------
# The fence has no core count, so this is the 2-core netlist, driven here by
# the 3-core self-test.
yosys read_slang -D SYNTHESIS {*}$rtl rtl/hwd_fence.sv dv/stuckat/stuckat_fence.sv --top stuckat_fence
yosys proc
yosys delete w:o_gate_probe %ci* %n
gates stuckat_fence $out/fence.v
