# ============================================================================
# cop.sby  Coprocessor buffer proofs and covers
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

[tasks]
prove
cover

# The ports show nothing of the buffer's state while both sides are closed,
# so a k-induction on the ports alone does not close at any depth. The pdr
# engine finds the inductive invariant itself and takes no depth.
[options]
prove: mode prove
cover: mode cover
cover: depth 8
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL hwd_cop_buf.sv fv_cop.sv --top fv_cop
prep -top fv_cop

[files]
rtl/hwd_cop_buf.sv
dv/formal/fv_cop.sv
