# ============================================================================
# tmr_units.f  Logic of the 3-core build, for the mutant draw
# ============================================================================

# Line ranges hold the bodies of the CORES == 3 branches and the single
# lines that the 3-core build added or changed, at the commit of the draw.
# The generate conditions are left out, because they are settled at
# elaboration. The sequencer files are drawn on their own.
rtl/hwd_chan.sv          118 135-171 367-425 459-487 635-663 682-691
rtl/hwd_chan_port.sv     376-504
rtl/hwd_chan_stage.sv    144-180
rtl/hwd_chan_vote.sv
rtl/hwd_cmp.sv           372-502 565 615
rtl/hwd_cbuf.sv          521
rtl/hwd_tcm.sv           132 319-336
rtl/hwd_ports.sv         461-524
rtl/hwd_regs_apb.sv      125-134
rtl/hwd_rsq.sv           362-381 452-466
rtl/hwd_dcls.sv          1305-1308
