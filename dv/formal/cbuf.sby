# ============================================================================
# cbuf.sby  Commit buffer release proofs and covers
# ============================================================================

# Paths are taken from the repository root, where make runs sby.

[tasks]
bmc
cover

[options]
bmc:   mode bmc
bmc:   depth 30
cover: mode cover
cover: depth 30
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -f files.f --top fv_cbuf
prep -top fv_cbuf

[files]
rtl/hwd_pkg.sv
rtl/hwd_cbuf_pkg.sv
rtl/hwd_secded_enc.sv
rtl/hwd_secded_dec.sv
rtl/hwd_ram_1r1w.sv
rtl/macros/fakeregfile_32x46.sv
rtl/hwd_cbuf_fifo.sv
rtl/hwd_cbuf_write.sv
rtl/hwd_cbuf_release.sv
rtl/hwd_cbuf_read.sv
rtl/hwd_cbuf_ni.sv
rtl/hwd_cbuf.sv
dv/formal/fv_cbuf.sv

[file files.f]
hwd_pkg.sv
hwd_cbuf_pkg.sv
hwd_secded_enc.sv
hwd_secded_dec.sv
hwd_ram_1r1w.sv
fakeregfile_32x46.sv
hwd_cbuf_fifo.sv
hwd_cbuf_write.sv
hwd_cbuf_release.sv
hwd_cbuf_read.sv
hwd_cbuf_ni.sv
hwd_cbuf.sv
fv_cbuf.sv
