# ============================================================================
# fence.sby  Comparator and fence proofs and covers
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
timeout 900

# Bitwuzla closes the induction in a fifth of the time that Yices takes,
# while Yices finds the cover traces faster.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL hwd_pkg.sv hwd_tr_tree_pkg.sv hwd_tr_cell.sv hwd_tr_tree.sv hwd_chan_skew.sv hwd_cmp.sv hwd_fence.sv fv_fence.sv --top fv_fence
prep -top fv_fence

[files]
rtl/hwd_pkg.sv
rtl/hwd_tr_tree_pkg.sv
rtl/hwd_tr_cell.sv
rtl/hwd_tr_tree.sv
rtl/hwd_chan_skew.sv
rtl/hwd_cmp.sv
rtl/hwd_fence.sv
dv/formal/fv_fence.sv
