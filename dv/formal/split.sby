# ============================================================================
# split.sby  Split port fail-stop and write burst proofs
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
timeout 900

# Bitwuzla closes the induction in about 13 s of processor time, and Yices
# had not closed it after 200 s.
[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

# The prove task drops the covers, which name the W data, so that no payload
# field but the strobes, WLAST and AWLEN is left in its model.
[script]
read_slang -D SYNTHESIS -D FORMAL hwd_pkg.sv hwd_split_slice.sv hwd_split.sv fv_split.sv --top fv_split
prep -top fv_split
prove: chformal -cover -remove
opt_clean

[files]
rtl/hwd_pkg.sv
rtl/hwd_split_slice.sv
rtl/hwd_split.sv
dv/formal/fv_split.sv
