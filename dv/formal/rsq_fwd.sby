# ============================================================================
# rsq_fwd.sby  Forward recovery bound of the 3-core sequencer
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

[tasks]
bound

[options]
mode prove
depth 4
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL hwd_pkg.sv hwd_rsq_seq_stats.sv hwd_rsq_seq_step.sv hwd_rsq_seq_trig.sv hwd_rsq_seq_core.sv hwd_rsq_seq.sv fv_rsq_fwd.sv --top fv_rsq_fwd
prep -top fv_rsq_fwd
opt_clean

[files]
rtl/hwd_pkg.sv
rtl/hwd_rsq_seq_stats.sv
rtl/hwd_rsq_seq_step.sv
rtl/hwd_rsq_seq_trig.sv
rtl/hwd_rsq_seq_core.sv
rtl/hwd_rsq_seq.sv
dv/formal/fv_rsq_fwd.sv
