# ============================================================================
# tmr_seq.f  Sequencer logic of the 3-core build, for the mutant draw
# ============================================================================

# The core unit of the sequencer is built only with three cores. The step
# ranges hold the lines of the forward recovery, which only a minority
# starts, at the commit of the draw.
rtl/hwd_rsq_seq.sv          347-376
rtl/hwd_rsq_seq_core.sv
rtl/hwd_rsq_seq_step.sv     121-122 227-240 269-274 281-287 299-302
