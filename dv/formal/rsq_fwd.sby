# ============================================================================
# rsq_fwd.sby  Forward recovery bound of the 3-core sequencer
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

[tasks]
bound
cover_done

[options]
bound:      mode prove
bound:      depth 4
cover_done: mode cover
cover_done: depth 125
cover_done: skip 110
timeout 900

[engines]
bound:      smtbmc yices
cover_done: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL hwd_pkg.sv hwd_rsq_seq_stats.sv hwd_rsq_seq_step.sv hwd_rsq_seq_core.sv hwd_rsq_seq.sv fv_rsq_fwd.sv --top fv_rsq_fwd
prep -top fv_rsq_fwd
cover_done: chformal -assert -remove
cover_done: chformal -cover -remove c:c_fwd_slow
opt_clean

[files]
rtl/hwd_pkg.sv
rtl/hwd_rsq_seq_stats.sv
rtl/hwd_rsq_seq_step.sv
rtl/hwd_rsq_seq_core.sv
rtl/hwd_rsq_seq.sv
dv/formal/fv_rsq_fwd.sv
