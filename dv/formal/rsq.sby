# ============================================================================
# rsq.sby  Sequencer proofs and covers
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

[tasks]
cut          copy_cut   induct
cut_differ   copy_cut   reach
cut_limit    copy_cut   reach
full         copy_kept  induct
bound        copy_tied  induct
cover_limit  copy_tied  reach
cover_done   copy_tied  reach
cover_slow   copy_tied  reach

[options]
induct: mode prove
reach:  mode cover
timeout 900

cut:   depth 12
full:  depth 12
bound: depth 75

# Each cover runs alone and is checked only at the step where its trace was
# found. The earlier steps are unrolled but not checked, because showing that
# a cover cannot be reached sooner took most of the time in the deep ones.
cut_differ:  depth 3
cut_limit:   depth 61
cut_limit:   skip 60
cover_limit: depth 61
cover_limit: skip 60
cover_done:  depth 47
cover_done:  skip 46
cover_slow:  depth 71
cover_slow:  skip 70

[engines]
smtbmc yices

[script]
copy_kept: read_slang -D SYNTHESIS -D FORMAL hwd_pkg.sv hwd_rsq_seq_stats.sv hwd_rsq_seq_step.sv hwd_rsq_seq_trig.sv hwd_rsq_seq_core.sv hwd_rsq_seq.sv hwd_rsq.sv fv_rsq.sv --top fv_rsq
copy_tied: read_slang -D SYNTHESIS -D FORMAL -D FV_COPY_TIED hwd_pkg.sv hwd_rsq_seq_stats.sv hwd_rsq_seq_step.sv hwd_rsq_seq_trig.sv hwd_rsq_seq_core.sv hwd_rsq_seq.sv hwd_rsq.sv fv_rsq.sv --top fv_rsq
copy_cut:  read_slang -D SYNTHESIS -D FORMAL -D FV_COPY_CUT hwd_pkg.sv hwd_rsq_seq_stats.sv hwd_rsq_seq_step.sv hwd_rsq_seq_trig.sv hwd_rsq_seq_core.sv hwd_rsq_seq.sv hwd_rsq.sv fv_rsq.sv --top fv_rsq
prep -top fv_rsq

# The recovery bound needs a deeper induction, so it runs alone
full:  chformal -remove c:p_recover_bound
bound: chformal -assert -remove c:p_* c:p_recover_bound %d

# One cover for each cover task
reach:       chformal -assert -remove
cut_differ:  chformal -cover -remove c:c_* c:c_copies_differ %d
cut_limit:   chformal -cover -remove c:c_* c:c_limit_failstop %d
cover_limit: chformal -cover -remove c:c_* c:c_limit_failstop %d
cover_done:  chformal -cover -remove c:c_* c:c_recover_done %d
cover_slow:  chformal -cover -remove c:c_* c:c_recover_slow %d

# Copy 1 runs free, as any single-copy fault would make it. For the bound and
# the covers it is tied to copy 0 instead, which the full task justifies.
copy_cut:  cutpoint w:u_dut.u_seq1.o_*
copy_tied: cutpoint w:u_dut.u_seq1.o_*
opt_clean

[files]
rtl/hwd_pkg.sv
rtl/hwd_rsq_seq_stats.sv
rtl/hwd_rsq_seq_step.sv
rtl/hwd_rsq_seq_trig.sv
rtl/hwd_rsq_seq_core.sv
rtl/hwd_rsq_seq.sv
rtl/hwd_rsq.sv
dv/formal/fv_rsq.sv
