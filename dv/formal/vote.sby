# ============================================================================
# vote.sby  Voting, verdict and admission proofs of the 3-core build
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

[tasks]
one_free  one
two_free  two
cover     two

[options]
one_free: mode prove
one_free: depth 4
two_free: mode prove
two_free: depth 4
cover:    mode cover
cover:    depth 7
timeout 900

# Writing the cover trace of the 380-bit vectors as VCD took longer than
# finding it, so only the witness file is kept.
cover:    vcd off

# Yices had not found the cover after 54 s of processor time, and Bitwuzla
# found it in about 11 s.
[engines]
one_free: smtbmc bitwuzla
two_free: smtbmc bitwuzla
cover:    smtbmc bitwuzla

[script]
one: read_slang -D SYNTHESIS -D FORMAL --no-implicit-memories -f files.f --top fv_vote
two: read_slang -D SYNTHESIS -D FORMAL --no-implicit-memories -G TWO_FREE=1 -f files.f --top fv_vote
prep -top fv_vote
cover: chformal -assert -remove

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
