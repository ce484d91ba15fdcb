# ============================================================================
# vote.sby  Voting, verdict and admission proofs of the 3-core build
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

[tasks]
one_free  one
two_free  two

[options]
one_free: mode prove
one_free: depth 4
two_free: mode prove
two_free: depth 4
timeout 900

[engines]
smtbmc bitwuzla

[script]
one: read_slang -D SYNTHESIS -D FORMAL --no-implicit-memories -f files.f --top fv_vote
two: read_slang -D SYNTHESIS -D FORMAL --no-implicit-memories -G TWO_FREE=1 -f files.f --top fv_vote
prep -top fv_vote

# The pair and set-aside properties are stated once, with all three cores
# free
one_free: chformal -assert -remove c:p_pair_admit c:p_aside_admit

[files]
rtl/hwd_pkg.sv
rtl/hwd_tr_tree_pkg.sv
rtl/hwd_tr_cell.sv
rtl/hwd_tr_tree.sv
rtl/hwd_chan_vote.sv
rtl/hwd_cmp.sv
rtl/hwd_fence.sv
dv/formal/fv_vote.sv

[file files.f]
hwd_pkg.sv
hwd_tr_tree_pkg.sv
hwd_tr_cell.sv
hwd_tr_tree.sv
hwd_chan_vote.sv
hwd_cmp.sv
hwd_fence.sv
fv_vote.sv
