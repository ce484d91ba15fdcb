# ============================================================================
# cop.f  Coprocessor port logic, for the mutant draw
# ============================================================================

# Lines of the coprocessor buffers and their gating at the commit of the
# draw: the buffer's handshakes, count, flags and entries, the per-core
# gating, the quiesce of each core's line, and the quiet terms of the
# self-test wait.
rtl/hwd_cop_buf.sv      46-90
rtl/hwd_chan_cop.sv     34-36
rtl/hwd_chan.sv         304 356 419 621 628-632
