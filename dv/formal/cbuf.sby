# ============================================================================
# cbuf.sby  Commit buffer release proofs and covers
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

# The idle and bound tasks run on the whole block. The other tasks cut the
# read and non-idempotent paths out and assume them idle, which the idle
# task justifies to its own depth.

# The order task is an induction on the helper invariants of fv_cbuf. It
# reads the clean-path decoder model, which secded.sby justifies, and a
# smaller buffer, which keeps each induction step short.

[tasks]
idle     whole
order    cut pass
data_w   cut real
data_aw  cut real
bound    whole
cover    cut real

[options]
idle:    mode bmc
idle:    depth 18
order:   mode prove
order:   depth 2
data_w:  mode bmc
data_w:  depth 13
data_aw: mode bmc
data_aw: depth 15
bound:   mode bmc
bound:   depth 30
cover:   mode cover
cover:   depth 13
# The beat data task takes about 550 s on a loaded machine and timed out at
# 900 s under a heavier load, so the commit buffer tasks get 1,800 s.
timeout 1800

# The idle and bound tasks run faster on the bit-level engine, and the data
# tasks on Bitwuzla. The beat data task passed the 1,800 s timeout on the
# bit-level engine on a loaded machine, and Bitwuzla checks its 13 steps in
# about 33 s of processor time. The address data task took 148 s there and
# 79 s on Bitwuzla. The data tasks stop short of the stalled burst path
# because each further step about doubles their run time. Yices had not
# closed the induction step of the order task after several minutes, and
# Bitwuzla closes it in under one.
[engines]
idle:    abc bmc3
order:   smtbmc bitwuzla
data_w:  smtbmc bitwuzla
data_aw: smtbmc bitwuzla
bound:   abc bmc3
cover:   smtbmc yices

[script]
whole:   read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_cbuf
real:    read_slang -D SYNTHESIS -D FORMAL -D FV_SIDE_CUT -f files.f --top fv_cbuf
pass:    read_slang -D SYNTHESIS -D FORMAL -D FV_SIDE_CUT -G BURSTS=2 -G BEATS=4 -f files_pass.f --top fv_cbuf
prep -top fv_cbuf
cut:     cutpoint w:u_dut.u_read.o_* w:u_dut.u_ni.o_*
idle:    chformal -assert -remove c:p_* c:h_queues c:h_flush c:h_pointers c:h_held c:h_committed c:h_filling
order:   chformal -assert -remove c:h_side_idle c:p_w_data c:p_aw_data c:p_release_bound
data_w:  chformal -assert -remove c:h_* c:p_w_committed c:p_aw_committed c:p_aw_data c:p_release_bound
data_aw: chformal -assert -remove c:h_* c:p_w_committed c:p_aw_committed c:p_w_data c:p_release_bound
bound:   chformal -assert -remove c:h_* c:p_w_committed c:p_aw_committed c:p_w_data c:p_aw_data
cover:   chformal -assert -remove
opt_clean

[files]
rtl/hwd_pkg.sv
rtl/hwd_cbuf_pkg.sv
rtl/hwd_secded_enc.sv
rtl/hwd_secded_dec.sv
dv/formal/fv_secded_pass.sv
rtl/hwd_ram_1r1w.sv
rtl/hwd_cbuf_fifo.sv
rtl/hwd_cbuf_desc_dec.sv
rtl/hwd_cbuf_write.sv
rtl/hwd_cbuf_merge.sv
rtl/hwd_cbuf_read.sv
rtl/hwd_cbuf_release.sv
rtl/hwd_cbuf_ni.sv
rtl/hwd_cbuf.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
dv/formal/fv_cbuf.sv

[file files.f]
hwd_pkg.sv
hwd_cbuf_pkg.sv
hwd_secded_enc.sv
hwd_secded_dec.sv
hwd_ram_1r1w.sv
hwd_cbuf_fifo.sv
hwd_cbuf_desc_dec.sv
hwd_cbuf_write.sv
hwd_cbuf_merge.sv
hwd_cbuf_read.sv
hwd_cbuf_release.sv
hwd_cbuf_ni.sv
hwd_cbuf.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
fv_cbuf.sv

[file files_pass.f]
hwd_pkg.sv
hwd_cbuf_pkg.sv
hwd_secded_enc.sv
fv_secded_pass.sv
hwd_ram_1r1w.sv
hwd_cbuf_fifo.sv
hwd_cbuf_desc_dec.sv
hwd_cbuf_write.sv
hwd_cbuf_merge.sv
hwd_cbuf_read.sv
hwd_cbuf_release.sv
hwd_cbuf_ni.sv
hwd_cbuf.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
fv_cbuf.sv
