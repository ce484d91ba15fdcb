8. Register Block, Watchdog and Clock Monitor
=============================================

The register block (``hwd_regs``) is an APB4 subordinate on the core clock.
It holds every configuration field of the subsystem and presents the status
of the other units. The watchdog (``hwd_wdt``) and the clock monitor
(``hwd_clkmon``) run on the 50 MHz reference clock. Their settings are kept
in the register block, which is the master copy, and are carried into the
reference domain by handshake synchronizers. Their alarms return to the core
domain as two-rail pairs and feed the fault unit as sources 17 (WDT), 18
(CLKMON), 19 (REF_RST) and 20 (REF_STOP). The register block itself is
source 16 (REG) and source 22 (REG_CE).

The function is split over the modules listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``hwd_regs``
     - Double-stored configuration, the fault unit's select and injection
       lines with their repair hold-off, and the configuration outputs
   * - ``hwd_regs_apb``
     - APB4 decode, access checks, locks, pulses and status read-back
   * - ``hwd_regs_copies``
     - Two copies of one field with their parity, the reload of a disturbed
       copy and its reports
   * - ``hwd_regs_pkg``
     - Register addresses, field widths and reset values
   * - ``hwd_wdt``
     - Windowed watchdog with duplicated window counters
   * - ``hwd_clkmon``
     - Core clock frequency check with duplicated window counters, reference
       clock stop and reference reset detection
   * - ``hwd_refsync_data``
     - Four-phase handshake synchronizer that resends a data word
       continuously
   * - ``hwd_refsync_event``
     - Four-phase handshake synchronizer for event pulses
   * - ``hwd_refsync_alarm``
     - Alarm receiver that checks the alarm level and heartbeat of each
       counter copy and forms the two-rail pair
   * - ``hwd_sync``
     - Multi-flop synchronizer wrapper

8.1 Register access
-------------------

An access takes two cycles. Only an access phase cut off by a core-domain
reset, given at the end of this paragraph, and an access to 0x180 to 0x1BC
held just after reset (section 8.6) take longer. The register block
decodes the address and checks the access in the setup phase and registers
the result, so ``o_pready`` is high in the access phase and ``o_prdata``
and ``o_pslverr`` are valid there. Read data is the state at the setup phase. A
write takes effect at the clock edge that ends the access phase, and a
configuration output changes at that edge. The exception is a write to
FCU_STATUS_LO or FCU_STATUS_HI, which clears its bits one cycle later.
Address bits 1:0 are ignored and
``i_pprot`` does not restrict any access. While ``i_rst_n`` is low
``o_pready`` stays low, so no transfer completes. The response registers are
reset by ``i_apb_rst_n``, which is the block's reset input, while the rest
of the unit takes the registered copy on ``i_rst_n`` and leaves reset one
cycle later. A setup phase in that cycle is therefore still seen, and its
checks and read data see the reset state. An access phase that a
core-domain reset cut off, and whose setup phase the block therefore did not
see, ends with PSLVERR one cycle after it is first seen.

An access ends with PSLVERR in the cases given in the following table. A
refused write changes nothing and produces no pulse.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Result
   * - Write with ``i_pstrb`` other than ``4'hF``
     - PSLVERR
   * - Write to an RO register
     - PSLVERR
   * - Read or write of an unmapped address
     - PSLVERR
   * - Write to a register guarded by a set lock bit
     - PSLVERR
   * - Write to CTRL that changes SCRUB_EN while LOCK.CFG is set
     - PSLVERR
   * - Any access to 0x180 to 0x1BC while the core domain sees the reference
       domain in reset
     - PSLVERR
   * - Read of WDT_KICK
     - Reads 0, no error

CTRL holds a locked field beside open ones, so a write to CTRL under
LOCK.CFG is accepted when it leaves SCRUB_EN unchanged. CLOSE_REQ and
SELFTEST_REQ are write-one-to-set bits that read as 0. A one written to
either gives a one-cycle pulse on ``o_sw_close`` or ``o_selftest_req`` in
the cycle after the access phase. A write to FCU_STATUS_LO or FCU_STATUS_HI
gives the written word as a one-cycle pulse on ``o_status_clear`` in that
cycle as well. Reads of these two registers return ``i_fcu_status``.

A write of 0x0000C0DE to WDT_KICK gives a one-cycle pulse on ``o_wdt_kick``,
and any other value a pulse on ``o_wdt_bad_kick``. WDT_KICK is not guarded
by a lock.

The reaction fields of FCU_REACT read back as written. Codes 5 to 7 leave on
``o_react`` as ``REACT_FAILSTOP``.

8.2 Double storage and locks
----------------------------

Every field marked S in the register map is stored twice in its own
``hwd_regs_copies``, the second copy inverted. Each copy carries one even
parity bit over the whole field, so an array field such as REGION_LIMIT or
FCU_REACT has one parity bit per copy for all its elements. A copy loads only
at reset, from an accepted write of its field and from the other copy in
the repair described below. A write of one element of an array field
loads that element in both copies and keeps the rest of each copy as it
was, and each parity is then taken again from the whole copy. The outputs
are taken from the first copy. The copies and parity bits carry a keep
attribute, because synthesis would otherwise merge the copies, the two
being equal from reset on.

The copies and both parities are checked in every cycle, and the outcome
is given in the following table. A copy whose parity fails while the other
copy's parity passes is reloaded from the other copy at the next clock, with
its parity taken from the loaded value. A copy is not loaded from the other
in any other cycle, so a disturbed copy cannot overwrite the good one. In
the cycle before the reload the configuration outputs already take the
other copy, so a disturbed first copy never reaches them. REG_CE
(``o_src_reg_ce``) is non-code for exactly one cycle, two cycles after the
upset, when the copies agree after the reload. Where a reload does not take,
because a flop is stuck, the copy is reloaded again in every cycle and REG
is raised instead of REG_CE.

.. list-table:: Outcome of the check of one field
   :header-rows: 1
   :widths: 22 22 56

   * - Data of the copies
     - Parity checks
     - Result
   * - agree
     - both pass
     - none
   * - agree or differ
     - one fails
     - the failing copy is reloaded from the other, REG_CE once
   * - differ
     - both pass
     - REG until the field is written or the block is reset
   * - agree or differ
     - both fail
     - REG until the field is written or the block is reset

REG (``o_src_reg``) is non-code from the cycle after the check that finds
the difference, and stays so while the difference lasts, because no copy
is ever reloaded in this case. A write ends it only where it loads the
differing bits, so for an array field the element that differs must be
written. A locked field cannot be written, so a difference that parity
cannot resolve lasts until the block is reset.

The stored fields and their guards are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 55 20 25

   * - Fields
     - Stored twice
     - Guarded by
   * - CTRL.SCRUB_EN, SKEW, EPOCH_TIMER, FAULT_POLICY, CBUF_HW, UNDO_HW,
       SELFTEST_PERIOD, REGION_BASE, REGION_LIMIT, REGION_EN
     - yes
     - LOCK.CFG
   * - WDT_CTRL, WDT_WINDOW_MIN, WDT_WINDOW_MAX, CLKMON_CTRL, CLKMON_WINDOW,
       CLKMON_LOW, CLKMON_HIGH
     - yes
     - LOCK.CFG
   * - FCU_REACT, FCU_INJECT_LO, FCU_INJECT_HI
     - yes
     - LOCK.FCU
   * - CTRL.SPLIT_REQ, CTRL.LOCK_SRC, LOCK
     - no
     - none

LOCK.CFG and LOCK.FCU can only be set. A zero written to a set bit is
accepted and ignored, and only a core-domain reset clears them.

8.3 Crossings into the reference domain
---------------------------------------

The watchdog and the clock monitor each take their settings through one
``hwd_refsync_data``. It captures the settings from the register block,
raises a request and holds the captured word until the request is
acknowledged. It then starts the next transfer at once, so the reference
domain follows every change, and after its own reset it reloads the
settings without any software action. The destination marks its copy
valid only after a complete transfer, and it drops the copy while the core
domain is in reset. A change of the settings takes effect, and an alarm
that it ends is gone in the core domain, at most 16 reference cycles after
the access phase of the write.

A core-domain reset alone disarms the watchdog and stops the clock monitor
within three reference cycles, and after that reset the defaults (both
disabled) are loaded. The source side counts the acknowledges after its
reset. The first one can belong to a transfer from before the reset, so
only the second proves that the reference domain holds a word captured
after it. Until then the core domain ignores the WDT and CLKMON pairs, so
an alarm that stood before a reset of any length is not raised again.

Kicks cross through ``hwd_refsync_event``. A kick takes effect in the
reference domain within five reference cycles of the access phase of its
write. Kicks written while one crosses take effect together after it, so a
second kick within WDT_WINDOW_MIN of the first is an early kick. A request
that is already high when the reference domain leaves reset belongs to a
kick from before that reset, and it is acknowledged but not delivered, to
avoid a repeated kick that would be taken as early.

Each counter copy returns two signals from registers of its own: its alarm
level, and a heartbeat that toggles on every reference cycle while the
copy's alarm is clear and the two copies agree. ``hwd_refsync_alarm`` gives
each copy its own synchronizer, edge detector and stall counter. A copy is
in error while its alarm level is high or its heartbeat has not changed for
80 core cycles. Copy 0 drives the true rail (t = not error) and copy 1 the
false rail (f = error of copy 1 while copy 0 is not in error), so either
copy alone gives a non-code pair and both give 00. The receiver ignores the
pair, and holds TR_OK, while the settings crossing has not had its second
acknowledge, while the reference domain is in reset, and while REF_STOP is
raised. The stall limit lies above the 64 cycles of REF_STOP, so a stopped
reference clock raises REF_STOP alone.

The latencies in the following table were measured by
``make test TESTS=unit.regs.ref_latency`` at 425 MHz and 50 MHz.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Latency
   * - Alarm register set to source non-code
     - 11 to 12 core cycles
   * - Write that disarms to the alarm gone in the core domain
     - at most 12 reference cycles
   * - Window end to CLKMON_COUNT updated
     - at most 6 reference cycles

The constraints bound each crossing by a data-path delay: one core period
on the Gray count and on every single-bit synchronizer input, one reference
period on the settings and kick words into the reference domain, and one
core period on the count back to the core domain.

8.4 Watchdog
------------

The watchdog is armed while WDT_CTRL.ENABLE is set and the reference domain
holds a valid copy of the settings. On arming, and when a kick takes
effect, its count restarts at 0. The count then advances by one every
reference cycle. The alarm is raised in the following cases:

* a kick takes effect while the count is below WDT_WINDOW_MIN (early kick),
* the count reaches or passes WDT_WINDOW_MAX (missing kick),
* a bad kick value is written.

Because the count is compared with "reaches or passes", lowering
WDT_WINDOW_MAX below the running count raises the alarm as soon as the new
value takes effect. The alarm stays raised until the watchdog is disarmed
by clearing WDT_CTRL.ENABLE, by a core-domain reset or by a
reference-domain reset. Both counter copies compute the same state. Copy 1
stores it inverted, and the registers of both carry a keep attribute so
that synthesis does not merge them. Any difference between the copies
raises the alarm, and the copies stay apart until the watchdog is disarmed.

8.5 Clock monitor
-----------------

A 24-bit counter on the core clock is kept in Gray code and sampled in the
reference domain through ``hwd_sync``. While CLKMON_CTRL.ENABLE is set, the
monitor takes the difference of the samples across each window of
CLKMON_WINDOW reference cycles (a value of 0 acts as 1). That difference is
the number of core cycles in the window, to within one cycle. When it is
below CLKMON_LOW or above CLKMON_HIGH, the alarm is raised, and it stays
raised until the end of the next window whose count is in range. At the
nominal 425 MHz and 50 MHz the default window of 500 reference cycles
counts 4,250 +/- 1 core cycles, inside the default limits of 4,000 and
4,500.

The synchronizer and the sample register restart from 0 with a reference
reset. The monitor therefore arms only on the fourth reference cycle after
that reset, once the window start has been loaded from a sample taken
after it, and every complete window after a reference reset counts its
core cycles as above.

CLKMON_COUNT shows the count of the last complete window. It is carried back
to the core domain by a second ``hwd_refsync_data``. It reads 0 after a
reset of both domains until the first window completes. After a core-domain
reset alone it shows the last count of the reference domain. Clearing
ENABLE clears the alarm and holds the last count. Both counter copies are
compared as in the watchdog, and a difference also lasts until the monitor
is disarmed.

8.6 Reference clock and reset checks
------------------------------------

The reference domain holds two copies of a flop that toggles on every
reference clock and of a flop that is high while the domain is out of
reset. Each copy is synchronized into the core domain in ``hwd_clkmon`` and
checked on its own. Copy 0 drives the true rails of ``o_src_ref_rst`` and
``o_src_ref_stop`` and copy 1 the false rails, formed as for the alarm
pairs in section 8.3.

If no toggle of a copy is seen for 64 core cycles while the reference
domain is out of reset, that copy raises REF_STOP until the next toggle is
seen. A reference reset also stops the toggle, but it is not counted as a
stopped clock.

A copy raises REF_RST while the core domain sees the reference domain in
reset, once it has seen that domain out of reset after its own reset. The
order in which the two resets are released at start-up therefore raises no
fault. ``o_ref_in_reset`` is high whenever copy 0 has not seen the
reference domain out of reset. This includes the first three core cycles
after a core-domain reset, because the synchronizer restarts from its reset
value. ``o_ref_known`` is low in those three cycles, and ``hwd_regs`` holds
an access to 0x180 to 0x1BC that starts in them, or in the cycle before
them while only the response registers are out of reset, with PREADY low
until it rises, so that the access is not refused for a reference reset
that did not happen. ``o_ref_quiet`` (copy 0 in reset or stopped) holds the
WDT and CLKMON receivers off. Its flops are the ones that raise REF_RST and
REF_STOP, so either stuck in its alarm state raises that source.

8.7 Ports
---------

The ports of ``hwd_regs`` are given in the following table. All are on
``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - Core clock, synchronous active-low reset
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - ``APB_ADDR_W``
     - Byte address
   * - ``i_pwdata``
     - in
     - ``APB_DATA_W``
     - Write data
   * - ``i_pstrb``
     - in
     - 4
     - Write strobes, only ``4'hF`` is accepted
   * - ``i_pprot``
     - in
     - 3
     - Protection type, ignored
   * - ``o_prdata``
     - out
     - ``APB_DATA_W``
     - Read data
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - Ready in the access phase, error response
   * - ``o_skew``
     - out
     - ``SKEW_W``
     - SKEW
   * - ``o_epoch_timer``
     - out
     - 32
     - EPOCH_TIMER
   * - ``o_fault_limit``, ``o_clear_epochs``
     - out
     - 3, 8
     - FAULT_POLICY.FAIL_COUNT and CLEAR_EPOCHS
   * - ``o_hw_bursts``, ``o_hw_beats``
     - out
     - 7, 10
     - CBUF_HW.BURSTS and BEATS
   * - ``o_undo_hw``
     - out
     - 10
     - UNDO_HW.ENTRIES
   * - ``o_selftest_period``
     - out
     - 16
     - SELFTEST_PERIOD
   * - ``o_scrub_en``, ``o_split_req``, ``o_lock_src``
     - out
     - 1
     - CTRL.SCRUB_EN, SPLIT_REQ and LOCK_SRC
   * - ``o_sw_close``, ``o_selftest_req``
     - out
     - 1
     - Pulses from CTRL.CLOSE_REQ and SELFTEST_REQ
   * - ``o_region_base[NUM_REGIONS]``, ``o_region_limit[NUM_REGIONS]``
     - out
     - 28 each
     - Address bits 39:12 of each region
   * - ``o_region_en``
     - out
     - ``NUM_REGIONS``
     - REGION_EN
   * - ``o_react[NUM_SRC]``
     - out
     - ``react_e``
     - Reaction per source, codes 5 to 7 as fail-stop
   * - ``o_inject``
     - out
     - ``NUM_SRC``
     - FCU_INJECT_HI and LO
   * - ``o_status_clear``
     - out
     - ``NUM_SRC``
     - Write-one-to-clear pulses of FCU_STATUS
   * - ``o_wdt_enable``, ``o_wdt_min``, ``o_wdt_max``
     - out
     - 1, 24, 24
     - Watchdog settings
   * - ``o_wdt_kick``, ``o_wdt_bad_kick``
     - out
     - 1
     - Kick pulses
   * - ``o_clkmon_enable``, ``o_clkmon_window``, ``o_clkmon_low``,
       ``o_clkmon_high``
     - out
     - 1, 16, 24, 24
     - Clock monitor settings
   * - ``i_mode``, ``i_failstop``, ``i_fence_open``, ``i_active_ckpt``
     - in
     - 1
     - STATUS bits 0 to 3
   * - ``i_seq_state``, ``i_fault_count``, ``i_ckpt_words``
     - in
     - 4, 3, ``STATE_CNT_W``
     - STATUS fields
   * - ``i_fcu_status``
     - in
     - ``NUM_SRC``
     - FCU_STATUS_HI and LO
   * - ``i_first_valid``, ``i_first_src``
     - in
     - 1, ``SRC_W``
     - FCU_FIRST
   * - ``i_epoch_count``, ``i_stall_cycles``, ``i_selftest_count``,
       ``i_recovery_count``
     - in
     - 32
     - Counters
   * - ``i_close_count[NUM_CLOSE_CAUSE]``
     - in
     - 32 each
     - CLOSE_COUNT per cause
   * - ``i_clkmon_count``
     - in
     - 24
     - CLKMON_COUNT, from ``hwd_clkmon``
   * - ``i_ref_in_reset``
     - in
     - 1
     - Reference domain seen in reset, from ``hwd_clkmon``
   * - ``i_ref_known``
     - in
     - 1
     - Reference state known since the core-domain reset, from ``hwd_clkmon``
   * - ``i_core_mask``, ``i_core_retired``
     - in
     - 3 each
     - Masked and retired cores, from ``hwd_rsq`` (read with three cores)
   * - ``i_fwd_count[3]``
     - in
     - 3 each
     - Forward-recovery count per core, from ``hwd_rsq`` (read with three
       cores)
   * - ``i_resync_count``
     - in
     - 32
     - Forward recoveries started, from ``hwd_rsq`` (read with three cores)
   * - ``o_src_reg``
     - out
     - ``tr_t``
     - Fault source 16, a difference that parity cannot resolve or a
       reload that did not take
   * - ``o_src_reg_ce``
     - out
     - ``tr_t``
     - Fault source 22, one cycle for each repaired copy

The ports of ``hwd_wdt`` are given in the following table. The settings and
kicks come straight from the register block, and ``o_src_wdt`` is on
``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - Core clock and reset
   * - ``i_ref_clk``, ``i_ref_rst_n``
     - in
     - 1
     - Reference clock and reset
   * - ``i_enable``
     - in
     - 1
     - WDT_CTRL.ENABLE
   * - ``i_window_min``, ``i_window_max``
     - in
     - 24
     - Window limits in reference cycles
   * - ``i_kick``, ``i_bad_kick``
     - in
     - 1
     - Kick pulses
   * - ``o_src_wdt``
     - out
     - ``tr_t``
     - Fault source 17

The ports of ``hwd_clkmon`` are given in the following table. All outputs
are on ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - Core clock and reset, the clock being measured
   * - ``i_ref_clk``, ``i_ref_rst_n``
     - in
     - 1
     - Reference clock and reset
   * - ``i_enable``
     - in
     - 1
     - CLKMON_CTRL.ENABLE
   * - ``i_window``
     - in
     - 16
     - Window in reference cycles
   * - ``i_low``, ``i_high``
     - in
     - 24
     - Limits in core cycles per window
   * - ``o_count``
     - out
     - 24
     - Count of the last window, to ``i_clkmon_count``
   * - ``o_ref_in_reset``
     - out
     - 1
     - To ``i_ref_in_reset``
   * - ``o_ref_known``
     - out
     - 1
     - To ``i_ref_known``
   * - ``o_src_clkmon``
     - out
     - ``tr_t``
     - Fault source 18
   * - ``o_src_ref_rst``
     - out
     - ``tr_t``
     - Fault source 19
   * - ``o_src_ref_stop``
     - out
     - ``tr_t``
     - Fault source 20

8.8 Core configuration
----------------------

The parameter ``CORES`` (2 or 3) selects the register map of the build.
CONFIG, CORE_STATUS and RESYNC_COUNT are decoded in both builds and are
read only, so a write to any of them ends with PSLVERR. The differences
between the builds are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Register or field
     - ``CORES`` = 2
     - ``CORES`` = 3
   * - CONFIG.CORES
     - 2
     - 3
   * - CORE_STATUS
     - 0, inputs not read
     - mask, retirement and the three counts from ``hwd_rsq``
   * - RESYNC_COUNT
     - 0, inputs not read
     - ``i_resync_count``
   * - SKEW
     - read and written as in section 8.1
     - reads 0. A write that the lock allows ends without PSLVERR and
       leaves both copies unchanged
   * - FCU_REACT 3 reset value
     - 0x00000000
     - 0x00111000 (interrupt on sources 27 to 29)

The 3-core reset value comes from the package function ``cfg_reset``,
which both stored copies take at elaboration. A SKEW write with three cores
passes the access checks and only its write mask is cleared, so the lock
still refuses it with PSLVERR.

8.9 Select copies
-----------------

The fault unit's reaction select and injection gates read two more pairs
of copies of the FCU_REACT and FCU_INJECT fields, kept apart from the
stored configuration. They follow the rules of section 8.2: each pair is
written with its field, carries a parity bit per copy, repairs a copy whose
parity alone fails and reports on REG_CE or REG as the stored fields do.
The copies and the outputs that read them are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Register
     - Stored
     - Read by
   * - ``select_r``
     - as written
     - ``o_select``
   * - ``check_inv_r``
     - inverted
     - ``o_select_check``
   * - ``gate_r``
     - as written
     - ``o_gate_inject``
   * - ``gate_inv_r``
     - inverted
     - ``o_gate_check``

The reactions (``o_react``), the configured injections (``o_inject``) and
the fail-stop select of the second flag decode (``o_stop_check``) are taken
from the two stored copies, which the sweep never changes.

The lines come straight from the copy registers, with no repair
multiplexer behind them, and ``o_stop_check`` straight from the second
stored copy of FCU_REACT. An upset of one copy is therefore on its line
for the one cycle before the reload. The fault unit's check of that cycle
reaches its fail-stop copies one cycle later, and in that cycle, the cycle
after the first reload of a select or injection copy, the register block
raises the two-rail hold-off pair ``o_repair_hold`` (t high, f low). The
fault unit drops its line checks while the pair is raised, and its
fail-stop copy 0 takes the second flag decode in place of the fail-stop
root, as during the sweep, so an upset of one copy gives REG_CE alone. The
rails are two kept flip-flops, the second stored inverted, and a pair that
is not a code word is a checker fault. Each rail refuses to rise in two
cycles running on its own state, so a stuck repair term cannot hold the
check off for good. A reload that repeats, because a copy flop is stuck,
is not held off, so the stuck line reaches the check and gives fail-stop.
The parity trees of the copies feed only the reloads and the hold-off
flip-flops.

A difference that parity cannot resolve is left on the lines. Where it sets
a line apart from its check, the fault unit's column or root check gives
fail-stop as well as REG. An upset of the same bit in both copies keeps
each line equal to its check, so REG alone is raised.

The fault unit drives the select sweep on two input sets, ``i_sweep_*`` and
``i_check_*``, decoded from separate copies of its sweep state. The first
set feeds ``o_select``, ``o_gate_inject``, ``select_r`` and ``gate_r``, and
the second feeds the check outputs and the inverted copies, so no sweep
line is shared by an output and its check. The inputs act as given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Effect
   * - ``i_sweep``, ``i_check_sweep``
     - The select and gate outputs carry the sweep code and injection in
       place of the copies.
   * - ``i_sweep_spread``, ``i_check_spread``
     - The sweep code of source i is i mod 5, otherwise
       ``i_sweep_select`` or ``i_check_select`` XOR (i mod 7).
   * - ``i_sweep_flip``, ``i_check_flip``
     - The select copies hold their code XOR this mask from the next clock.
   * - ``i_sweep_walk``, ``i_check_walk``
     - The injection copies hold their injection XOR this word from the
       next clock.
   * - ``i_sweep_hold``, ``i_check_hold``
     - The first or the second rail of ``o_repair_hold`` is raised at the
       next clock.

The last mask of each set is kept in a register (``sweep_flip_r``,
``check_flip_r``, ``sweep_walk_r`` and ``check_walk_r``). At every clock a
copy removes the kept mask from its own contents and applies the new one,
so the walk never loads a copy from the other copy or from the stored
configuration, and the parity and the comparison are taken on the contents
with the kept mask removed. In the walk part of the sweep the copies are
therefore flipped while the
outputs pass them, so every line from a copy to the fault unit takes both
values within one sweep. A line stuck at its configured value then differs
from its check, and the fault unit's column check or root check gives
fail-stop. The double-storage check and the reactions are not affected by
the walk, so a fault raised during it takes its configured reaction in the
same cycles as outside the sweep.

The sweep also tests the hold-off once in every sweep. In its last step the
first drive set alone walks the injection copy of source 2 (SELFTEST), and
both sets ask for the hold-off in the next cycle, so the gate injection
line differs from its check exactly as in a repair. A hold-off that does
not rise lets that difference reach the fault unit's check, and one that
rises on one rail only gives a non-code pair, so either gives fail-stop
within the sweep.

8.10 Verification
-----------------

The testbench ``tb_regs`` drives ``hwd_regs``, ``hwd_wdt`` and
``hwd_clkmon`` together. It reads every address, field mask and reset value
from the register header at run time, and the access class of each register
and the watchdog and monitor rules from the register map, so no expected
value comes from the RTL. The tests and their results under Verilator 5.052
(``--binary --timing --assert``) and the simulator are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Checks
     - Result
   * - ``unit.regs.reset``
     - Reset value of every register, configuration outputs at reset, an
       access in the first cycle after reset
     - pass
   * - ``unit.regs.access``
     - RW masks, outputs, reaction codes 5 to 7, W1S and W1C pulses, kick
       pulses, RO writes, partial strobes, unmapped addresses, status field
       positions
     - pass
   * - ``unit.regs.lock``
     - LOCK.CFG and LOCK.FCU refuse writes, locks stay set, CTRL open
       fields, locks cleared by reset
     - pass
   * - ``unit.regs.dstore``
     - EPOCH_TIMER upsets: a data bit and the parity bit of each copy
       repaired with one REG_CE each, a bit of each copy and a bit of one
       copy with its parity held on REG until written, a stuck bit on REG
       while it is stuck and repaired after it
     - pass
   * - ``unit.regs.repair_locked``
     - Under both locks, upsets of SKEW, REGION_LIMIT, FCU_REACT,
       FCU_INJECT and WDT_WINDOW_MAX in either copy repaired with one
       REG_CE each and the outputs unchanged, and a difference in both
       EPOCH_TIMER copies held on REG through a refused write until reset
     - pass
   * - ``unit.regs.repair_sweep``
     - Upsets of the select, check and injection copies repaired, also on
       the edge that applies a walk mask, and a select copy with its parity
       held on REG until FCU_REACT is written
     - pass
   * - ``unit.regs.repair_lines``
     - An upset of each of the four copies on its line for exactly the cycle
       before the reload, also on the edge that applies a walk mask, the
       hold-off pair raised in the next cycle only and one REG_CE each, no
       hold-off for a repair of FCU_REACT, a stuck injection copy held off
       once only, and the hold-off raised by the sweep's request
     - pass
   * - ``unit.regs.wdt``
     - Good kicks, early kick, missing kick, bad kick value, disabled,
       counter copies forced apart
     - pass
   * - ``unit.regs.clkmon``
     - Core clock at 8.50, 10.0, 8.70 and 7.14 cycles per reference cycle,
       alarm and CLKMON_COUNT, window counter copies forced apart, disabled
     - pass
   * - ``unit.regs.refrst``
     - Reference reset alone with a kick in flight, PSLVERR during it,
       REF_RST, settings reloaded, late and early kick alarms with the
       configured window afterwards
     - pass
   * - ``unit.regs.corerst``
     - Core reset in the access phase of a write, core reset alone for
       longer than the window, watchdog disarmed, first access after reset,
       arming again
     - pass
   * - ``unit.regs.refstop``
     - Reference clock stopped, REF_STOP after at least 64 core cycles,
       cleared on restart, not raised by a reference reset
     - pass
   * - ``unit.regs.ref_reset_window``
     - Reference reset alone for 20 reference cycles with the monitor
       enabled at the nominal clocks, no alarm and every later window
       4,251 +/- 1
     - pass
   * - ``unit.regs.core_reset_alarm``
     - Watchdog and clock-monitor alarms standing, core resets of 16, 17,
       19, 24 and 36 cycles, no alarm for 300 reference cycles after each
     - pass
   * - ``unit.regs.ref_latency``
     - Alarm latency, disarm latency and CLKMON_COUNT lag against their
       bounds, printed for section 8.3
     - pass
   * - ``unit.regs.sweep_copies``
     - Select, check and injection lines carry the configuration, each flip
       mask and a walked injection for one cycle after the request, and the
       sweep codes, spread codes and injections in the code and spread
       parts. Reactions, injections, the fail-stop select and the double
       storage stay unchanged
     - pass in the simulator, not run under Verilator
   * - ``unit.regs.cores_pair``
     - 2-core build: CONFIG gives 2, CORE_STATUS and RESYNC_COUNT read 0
       with their inputs driven, writes to all three refused, SKEW written,
       FCU_REACT 3 reset value
     - pass
   * - ``unit.regs.cores_three``
     - 3-core build: CONFIG gives 3, reset values, CORE_STATUS fields and
       RESYNC_COUNT from driven inputs, writes refused, SKEW reads 0 and
       ignores every value, a locked SKEW write refused, FCU_REACT 3 reset
       value and the reactions of sources 24 to 31
     - pass

The 3-core tests run on a second instance with ``CORES`` = 3 that shares
the APB bus of the first, and the driver reads its response while the
test selects it.

The unit testbench makes an upset by forcing the next state of a copy
(``copy_nxt`` or ``parity_nxt`` of one ``hwd_regs_copies``) over one clock
edge, from a block clocked on the falling edge. The top-level testbench
offers the same as the DPI function ``tb_reg_flip``, and the top tests of
``dv/tests/cases/top_regs.list`` check upsets of six kinds of field and of
the select and injection copies, locked and open, against the register
model of ``dv/model``. On the RTL of release 1.0, with ``tb_reg_flip`` made
as a force of the stored copy held over one clock edge, the first 20 of
them failed. An upset of the first copy there raised REG instead of REG_CE
and stayed in use, and a difference that parity cannot resolve was
overwritten from the first copy.

The eight top tests of single upsets in the select and injection copies
(``top.regs2.repair_select_*`` and ``top.regs2.repair_gate_*``) and
``unit.regs.repair_lines`` failed on the RTL that passed the copies to the
lines without the repair multiplexer. The top tests stopped on the fault
unit's assertions ``a_root_column`` and ``a_gate_copies_agree`` in the
cycle before the repair. Two of them were run again with assertions off
(``select:0:open`` and ``gate:1:open``), and both saw REG_CE followed by a
closed fence. The five tests of unresolved differences in these copies
(``top.regs2.unresolved_select_*`` and ``top.regs2.unresolved_gate_*``)
pass on both, because the repair multiplexer acts only on a copy whose
parity alone fails.

Eighteen one-line faults were placed by hand in the RTL (limits, lock guard,
error rules, copy compare, stop limit, settle logic of the event
synchronizer, validity of the reloaded settings, a status field position and
the response during and after a core reset), and each was caught by the test
aimed at it. Removing a keep attribute is not visible in simulation, and it
was checked by synthesis instead, which merges the two register copies
without it.
