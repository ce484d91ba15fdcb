rtl/hwd_pkg.sv
rtl/hwd_regs_pkg.sv
rtl/hwd_tr_tree_pkg.sv
rtl/hwd_cbuf_pkg.sv
rtl/hwd_secded_enc.sv
rtl/hwd_secded_dec.sv
rtl/hwd_ram_sp.sv
rtl/hwd_ram_1r1w.sv
rtl/hwd_sync.sv
rtl/hwd_tr_cell.sv
rtl/hwd_tr_tree.sv
rtl/hwd_refsync_data.sv
rtl/hwd_refsync_event.sv
rtl/hwd_refsync_alarm.sv
rtl/hwd_alarm_filter.sv
rtl/hwd_region.sv
rtl/hwd_chan_skew.sv
rtl/hwd_chan_credit.sv
rtl/hwd_chan_present.sv
rtl/hwd_chan_tcm.sv
rtl/hwd_chan_rest.sv
rtl/hwd_chan_vote.sv
rtl/hwd_chan_outstanding.sv
rtl/hwd_chan_record.sv
rtl/hwd_chan_port.sv
rtl/hwd_chan_stage.sv
rtl/hwd_cop_buf.sv
rtl/hwd_chan_cop.sv
rtl/hwd_chan.sv
rtl/hwd_cmp.sv
rtl/hwd_fence.sv
rtl/hwd_cbuf_fifo.sv
rtl/hwd_cbuf_desc_dec.sv
rtl/hwd_cbuf_write.sv
rtl/hwd_cbuf_merge.sv
rtl/hwd_cbuf_read.sv
rtl/hwd_cbuf_release.sv
rtl/hwd_cbuf_ni.sv
rtl/hwd_cbuf.sv
rtl/hwd_tcm_check_cmp.sv
rtl/hwd_tcm_bank.sv
rtl/hwd_undo.sv
rtl/hwd_tcm.sv
rtl/hwd_ckpt.sv
rtl/hwd_rsq_seq_stats.sv
rtl/hwd_rsq_seq_step.sv
rtl/hwd_rsq_seq_trig.sv
rtl/hwd_rsq_seq_core.sv
rtl/hwd_rsq_seq.sv
rtl/hwd_rsq.sv
rtl/hwd_split_slice.sv
rtl/hwd_split.sv
rtl/hwd_fcu.sv
rtl/hwd_regs_copies.sv
rtl/hwd_regs_apb.sv
rtl/hwd_regs.sv
rtl/hwd_wdt.sv
rtl/hwd_clkmon.sv
rtl/hwd_ports.sv
rtl/hwd_cop_ports.sv
rtl/hwd_dcls.sv
