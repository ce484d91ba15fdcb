rtl/hwd_regs_pkg.sv
rtl/hwd_sync.sv
rtl/hwd_refsync_data.sv
rtl/hwd_refsync_event.sv
rtl/hwd_refsync_alarm.sv
rtl/hwd_wdt.sv
rtl/hwd_clkmon.sv
rtl/hwd_regs_copies.sv
rtl/hwd_regs_apb.sv
rtl/hwd_regs.sv
