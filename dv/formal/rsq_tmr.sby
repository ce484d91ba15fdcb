# ============================================================================
# rsq_tmr.sby  Sequencer proofs of the 3-core build
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

[tasks]
prove

[options]
mode prove
depth 8
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL hwd_pkg.sv hwd_rsq_seq_stats.sv hwd_rsq_seq_step.sv hwd_rsq_seq_trig.sv hwd_rsq_seq_core.sv hwd_rsq_seq.sv hwd_rsq.sv fv_rsq_tmr.sv --top fv_rsq_tmr
prep -top fv_rsq_tmr

[files]
rtl/hwd_pkg.sv
rtl/hwd_rsq_seq_stats.sv
rtl/hwd_rsq_seq_step.sv
rtl/hwd_rsq_seq_trig.sv
rtl/hwd_rsq_seq_core.sv
rtl/hwd_rsq_seq.sv
rtl/hwd_rsq.sv
dv/formal/fv_rsq_tmr.sv
