=========================
Hawea-DCLS Design Review
=========================

1. Findings
===========

The plan was reviewed before design work against the requirements and the
plan alone, a second time later by reading alone, a third time after
the changes listed in section 1.3, and a fourth time after release 1.0
(section 1.4). Each finding below was shown with a
concrete failing case. The table gives the case, its severity, the fix now
in the design or the specification, and the test or run that covers it.
Section 1.6 lists the restructurings that change no behaviour, section
1.7 the findings of the layouts, section 1.8 the review of the
coprocessor port, and section 1.9 the faults later seen at the ports.

1.1 First review
----------------

The findings of the first review are listed in the table below.

.. list-table:: First review
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A TCM load or byte store in the cycle after a store to the same word reads the array before the write lands and sees the old word. A scrub read in that cycle writes stale data back.
     - high
     - Per-bank pending-write register forwarded to reads and merges. A core write accepted from one cycle before the scrub read cancels the write-back.
     - ``top.dr.dr01_tcm_rw``, ``unit.tcm.back_to_back``, ``unit.tcm.scrub_collision``
   * - DR-02
     - The fence drops a presented AWVALID or WVALID while the system holds ready low, which breaks AXI and can hang the release engine.
     - high
     - The fence gates admission into the system output stages only. Presented valids and released writes complete.
     - ``top.dr.dr02_stalled_fence``, system-port assertions in ``hwd_split`` and ``hwd_cbuf``
   * - DR-03
     - An early B for a buffered write overtakes an older unbuffered write with the same ID.
     - high
     - B responses keep AXI per-ID order with unbuffered writes.
     - ``top.dr.dr03_same_id_order``, ``unit.cbuf.ni_b_order``
   * - DR-04
     - With every merge window busy, an overlapping read waits inside the block and a younger read with the same ID returns first.
     - high
     - One merge window per outstanding read, reserved through the read credit. R keeps per-ID order.
     - ``top.dr.dr04_reads_overlap``, ``top.dr.dr04_reads_single_id``, ``unit.cbuf.reads_8_outstanding``
   * - DR-05
     - Between undo high water and the halt, slow reads let the core store to more fresh TCM words than the log has room for.
     - medium
     - Writes that need a new entry are held at their handshake once free entries are no more than the writes in flight.
     - ``top.dr.dr05_undo_hw_capture``, ``unit.tcm.undo_hw``
   * - DR-06
     - A held beat waits a whole epoch, a bit flips, and the flipped beat is written to memory or merged into a read.
     - high
     - SECDED on beats, descriptors, merge windows and the replay slot, with check bits from core 1's copy checked at the system port. A failing beat leaves with zero strobes.
     - ``unit.cbuf.bit_flips``, ``unit.cbuf.desc_single_flips``, ``unit.cbuf.desc_double_flips``, ``unit.cbuf.ni_slot_flip``, ``unit.cbuf.ni_slot_double``, ``unit.cbuf.ring_strobe_flip``, ``unit.cbuf.ni_slot_strobe_flip``, ``unit.cbuf.ni_desc_single``, ``unit.cbuf.ni_desc_double``, ``unit.tcm.ecc``, ``unit.tcm.ckpt``; strobe errors are detected, not corrected (known issues)
   * - DR-07
     - A transient in beat 3 of a device write makes the replayed write reach the device twice, and a device read outstanding at an unrelated mismatch is sent again.
     - high
     - A non-idempotent write is sent only after its last beat has compared clean. The drain keeps the response of an outstanding non-idempotent access for the replay.
     - ``top.dr.dr07_ni_mismatch``, ``unit.cbuf.ni_replay_write``, ``unit.cbuf.ni_write_cut``, ``unit.cbuf.ni_read_drain``
   * - DR-08
     - After a recovery the logged-word filter still marks a word, so its re-executed write is not logged and a second transient leaves the new value.
     - high
     - Recovery leaves the filter empty.
     - ``top.dr.dr08_two_transients``, ``unit.tcm.undo``
   * - DR-09
     - A transient during lock entry rolls back to a pre-split checkpoint, and a lock exit lets the cores run on after the close so that epoch's writes are never released.
     - high
     - Lock exit halts before the close and does not resume. Lock entry commits the captured state before the reset.
     - ``top.dr.dr09_mode_switch``
   * - DR-10
     - A reference-domain reset loses the watchdog settings, and the lock stops software from writing them again.
     - medium
     - The core-domain registers are the master copy and the reference domain reloads them after its reset.
     - ``top.dr.dr10_ref_reset_wdt``, ``unit.regs.refrst``
   * - DR-11
     - The stall figure ranges from 2.8% to 3.7% because the workload is not fixed.
     - high
     - The workload is fixed in the specification before any measurement, and the cost of non-idempotent accesses is reported beside the target.
     - ``top.perf.stall``
   * - DR-12
     - Complementary self-test patterns make every leaf non-code, which masks a checker-cell fault that turns its output into a code word.
     - high
     - Two-phase self-test: four equal pattern pairs, then complementary patterns.
     - ``unit.cmp.cell_cover``, ``make stuckat``
   * - DR-13
     - Static external alarm pairs leave cells of the fault trees that never see all four code words, so about 5% of tree faults are undetected.
     - high
     - Every leaf is inverted by a leaf phase that cycles over four cycles.
     - ``unit.cmp.cell_cover``, ``make stuckat``
   * - DR-14
     - The self-test closes both fence copies, so the fail-safe pins stop at every test, and a gate stuck open is missed because the quiesced valid is low.
     - medium
     - The pins do not stop for a self-test, and the gate test uses a test valid.
     - ``top.dr.dr14_pins_selftest``, ``unit.cmp.fence_rules``, ``unit.cmp.selftest_gate_stuck``
   * - DR-15
     - Output flips inside the self-test window are not compared.
     - medium
     - None in logic, because the ports are quiesced and nothing can leave. The testbench reports window hits in their own row.
     - ``top.perf.fence_s0`` to ``top.perf.fence_s3`` (window hits in their own row)

1.2 Second review
-----------------

The findings of the second review are listed in the table below.

.. list-table:: Second review
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-16
     - The core halts with a gathered 16-beat store waiting at the high-water hold. The stores have executed, the burst enters the next epoch, and a rollback loses them.
     - high
     - The core integration contract makes executed but unaccepted stores part of the saved state, reissued after a restore. The program model keeps its gather buffer in its state.
     - the program model keeps its gather buffer in its saved state; ``top.epoch.cbuf_high_water`` and ``top.camp.state_flip`` run it; ``top.corner.rollback_held_burst`` holds a gathered burst at its address handshake across a rollback and compares the images with the fault-free run
   * - DR-17
     - A stuck row-address bit in a TCM bank returns another word with valid check bits, so both cores agree on wrong data.
     - high
     - Check bits cover the word address, and each core has its own decoder, core 1's fed from the delayed code word with its own address. The check bits of every TCM write, partial stores included, are merged and encoded from core 1's copy of address, data and strobes, apart from the data bits taken from core 0's request, and a write whose two paths disagree is stored uncorrectable and raises TCM_UE.
     - ``unit.tcm.ecc`` (address-folded check bits); ``unit.tcm.write_path``, ``top.camp.tcm_data_full``, ``top.camp.tcm_data_partial``, ``top.camp.tcm_check_full``, ``top.camp.tcm_check_partial`` (write data)
   * - DR-18
     - A flip of core 0's RREADY inside the self-test window makes the block count a beat as taken that neither core took.
     - high
     - Before the alarms are masked, no new R or B is presented and every presented beat must be taken and compared clean.
     - ``top.dr.dr18_rready_in_test``, ``top.perf.fence_s0`` to ``top.perf.fence_s3`` (flips inside self-test windows)
   * - DR-19
     - A recover reaction in split mode restores an old lockstep checkpoint into both cores.
     - high
     - In split mode and during a mode change until the new lock checkpoint commits, recover is taken as fail-stop.
     - ``top.dr.dr19_split_recover``, sequencer assertion ``a_split_recover_stops``
   * - DR-20
     - After a block reset a late system response from before the reset answers a new read with the same ID.
     - high
     - Integration rule: the SoC isolates and flushes, or resets, the interconnect side of both system ports before releasing the core-domain reset.
     - ``top.reset.core_domain`` (memory models flushed with the block, as the rule requires)
   * - DR-21
     - Lock entry from core 1 maps its stack, which lives in TCM half 1, onto core 0's half 0.
     - high
     - On lock entry from core 1 the TCM half select is inverted until the next exit to split mode.
     - ``top.dr.dr21_entry_core1``, ``unit.tcm.random`` (half swap in lock mode)

1.3 Third review
----------------

The changes made after the second review (the debug request lines, SECDED
on commit-buffer descriptors with a registered ring read address, the TCM
check bits from core 1's copy, and the self-test of the fence terms with the
select sweep) were reviewed once more from the specification alone. The
findings are listed in the table below.

.. list-table:: Third review
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-22
     - ``i_c0_dbg_req_in`` stays high from cycle 5,000. Both cores take it and the epoch commits at about 20,000 with the taken flag set. A transient at 25,000 starts a recovery, the hold-off drives the lines low, and the restored cores clear the flag. After the next commit the line is still high, so the debug handler runs a second time and the final TCM and memory images differ from the fault-free run. Any interrupt line held high across a commit behaves the same way.
     - high
     - The lines carry their sources unmasked. A hold line per core (``o_cN_irq_hold``), high from the cycle after the recovery starts until the cores resume (or until a kept non-idempotent access is repeated, DR-33) and carried to core 1 through the skew line, stops the core taking a request or setting a flag. While it is high the core only clears the flags of lines it sees low.
     - ``top.dr.dr22_held_request_recovery``, ``top.dr.dr22_held_request_s0``, ``top.dr.dr22_held_irq_recovery``, ``top.dr.dr22_held_irq_s3`` (handler counts and final images against the fault-free run); channel assertions ``a_core0_requests_unmasked`` and ``a_core0_hold``
   * - DR-23
     - Address bit 20 is stuck at 1 on the descriptor encoder input, behind the tap of the AW parity test. The decoders correct the stored bit to 1 and raise only CBUF_CE, the write lands 1 MiB away, and reads of the true address miss the held burst. On an ID bit the early B carries the wrong ID and the core waits for its B forever.
     - high
     - The attribute word keeps core 1's AW parity. The check bits of a new descriptor are tested against it in the following cycle, which works because every check column has odd weight. A failing descriptor raises CBUF_UE and is poisoned, so it decodes as uncorrectable and is used as stored. It gets no early B (``doc/arch_cbuf.rst``, section 4.2), and its burst leaves at its own address with zero strobes and raises PORT_CHK. The candidate and AW output registers of the release are tested against core 1's parity.
     - ``unit.cbuf.desc_encoder_stuck``, ``unit.cbuf.desc_decoder_stuck``
   * - DR-24
     - A flipped bit in a core's TCM write data makes the write's data and check paths disagree, so TCM_UE (recover) is raised beside CMP0 and CMP1 for one transient, and a load of the stored word adds TCM_RD. If each counted, the second transient would end in fail-stop instead of the fourth.
     - medium
     - The path disagreement is held until the compare verdict of the write's issue cycle and raised only when the compare was clean, which points to a fault inside the block. The mismatch alone starts the recovery, whose replay restores the word. A recover request that arrives while a recovery holds the cores in reset joins it without a count, and every report of the stored word arrives in that span.
     - ``top.dr.dr24_tcm_store_count``, ``top.dr.dr24_tcm_store_s3`` (fault count 1, 2, 3, then fail-stop, no TCM_UE), ``unit.tcm.verdict``
   * - DR-25
     - A recover request inside the self-test window (an external pair set to recover, or source 6) closes the fence in an open test step, so the test fails and source 2 ends in fail-stop. A request in steps 8 to 22 lets the test reopen the fence during the recovery and keeps the pins toggling through it.
     - medium
     - The recover request aborts the test without a verdict, so the test drives no further fence term. The fence stops both pins on a recover request until a reopen outside the comparator test, which is the sequencer's reopen. The request is taken as one recovery.
     - ``top.selftest2.recover_in_selftest`` (steps 4 and 12), ``unit.cmp.selftest_recover`` (steps 4, 12 and 21), ``top.corner.recovery_second``
   * - DR-26
     - During the sweep both fail-stop copies followed the same configured flag decode, so a stuck fail-stop flag OR or flag register gave no reaction to a fail-stop source raised in the sweep.
     - medium
     - During the sweep, copy 0 reads a second flag decode of the raw pairs and the configured injections, selected by the fail-stop bit of the second stored configuration copy, which the sweep leaves in place. The reaction bound is 2 cycles, as outside the sweep.
     - ``unit.cmp.sweep_copy_split`` (flag register of copy 1 held at 0, source 11 in sweep step 40)
   * - DR-27
     - The sweep started only with a self-test, so none ran in split mode, and a test start during a running sweep had no defined effect.
     - medium
     - The sweep runs on its own timer at the self-test period in every mode, and a start while a sweep runs is ignored, so every sweep covers all groups.
     - ``top.selftest2.split_sweep`` (select stuck in split mode), ``unit.cmp.sweep_timer``
   * - DR-28
     - The 99.17% figure left the register block's sweep multiplexers and the fence term joins of ``hwd_dcls`` out of the measured netlists. The configuration-side input of each multiplexer, stuck at its configured value, can never be excited.
     - medium
     - The multiplexers and the term joins are measured. The register block keeps select, check and injection copies for the fault unit, and a 64-step walk part ends the sweep, in which these copies are loaded flipped (code bits and fail-stop bit apart and together, one source's injection a step) while the fault unit reads them, so every configuration line takes both values. The reactions stay on the stored copies, and a fault in the walk part reacts in the same cycles as outside the sweep. The check outputs have their own sweep drive from a second copy of the sweep state, and the expected root states read a second injection copy. ``make stuckat`` gives 99.02% on 40,846 faults.
     - ``unit.cmp.sweep_copy_select``, ``_check``, ``_gate``, ``unit.cmp.sweep_walk_reaction``, ``unit.regs.sweep_copies``, ``top.sweep.copy_stuck``, ``top.sweep.walk_failstop``, ``make stuckat``
   * - DR-29
     - At S = 2 a scrub read of bank b in cycle r and a core write to another word of bank b taken in cycle r would both use the bank in cycle r + 2, the write's issue and the scrub's write-back.
     - medium
     - None needed in logic, because the scrubber already skips a bank in which a write already taken issues in the cycle of its write-back (the write taken in the read cycle for S = 2 and the one in the first queue stage for S = 3). The rule is now stated in the TCM architecture and the collision table, and asserted by ``a_scrub_clear_of_write``.
     - ``unit.tcm.scrub_skew`` (S = 0 to 3, writes timed to scrub reads with write-backs, final image against the reference)
   * - DR-30
     - At a lock exit both cores hold the debug flag set from ``i_c0_dbg_req_in`` while ``i_c1_dbg_req_in`` has been high since lock mode. In split mode core 1 sees its line high with the flag set and never takes it. On a lock entry from core 1 the lines stay those of core 0, so the restored flags of core 1 are applied to core 0's lines.
     - medium
     - In lock mode the lines of the lock-entry source drive both cores. In the RELEASE step of a lock exit (at least 5 cycles, both cores halted) the other core sees its hold high and its lines low, so it enters split mode with every flag clear, and the source core keeps its own.
     - ``top.dr.dr30_mode_change_flags``, ``top.dr.dr30_mode_change_flags_s3`` (core 1's held request taken once after the exit, no second entry after a lock entry from core 1); channel assertion ``a_flag_clear_lines``
   * - DR-31
     - The SLVERR answer to a repeated non-idempotent read at another length has no stated beat count, and with recover on REPLAY the wrong count breaks AXI. The write-beat compare is not stated to use the corrected beat, so a single-bit slot error could give REPLAY instead of CBUF_CE.
     - medium
     - The answer has the len+1 beats of the repeated request, each SLVERR with zero data, and slot beats past the stored length are not checked. Write beats are compared after correction. Both rules are stated in the interface specification (section 5.5) and the commit buffer architecture (section 4.5).
     - ``unit.cbuf.ni_repeat_length``, ``unit.cbuf.ni_slot_flip_write``

1.4 Review of the corrections
-----------------------------

The corrections made after release 1.0 were reviewed for single faults
between the compare tap and the TCM array, the checkpoint store and the
register copies, and two rules of the core ports were corrected. The
findings are listed in the table below.

.. list-table:: Review of the corrections
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-32
     - A full store over a word with a double-bit error logs the bad word, and its entry is uncorrectable, so any recovery later in that epoch ends in fail-stop on UNDO_UE. A partial store does the same after TCM_UE.
     - medium
     - The entry keeps the raw 72-bit code word and the word address under 8 check bits of its own, and the replay writes the code word back unchanged. The word is restored as it was, still uncorrectable, and the replay raises nothing for it. Only a double-bit error in the entry's own code gives UNDO_UE.
     - ``top.undo.raw_s0``, ``top.undo.raw_s3`` (final TCM image against the raw old words), ``top.undo.entry_ce_s1``, ``_s3``, ``top.undo.entry_ue_s0``, ``_s2`` (flips in an entry's own 94 bits), ``top.faults.undo_ue``, ``top.faults.undo_ce``, ``top.faults.merge_ue_first``, ``unit.tcm.undo_ecc``
   * - DR-33
     - The compare of the two TCM check-bit sets is not self-tested. Stuck at agree, it hides the next fault on either write path, which is then corrected towards the wrong copy.
     - medium
     - The comparator self-test sends two equal and eight single-bit differing pairs to the compare of every bank, and a wrong verdict from any bank fails the test and raises SELFTEST. The compare is part of the ``make stuckat`` measurement.
     - ``top.undo.compare_stuck_s0``, ``top.undo.compare_stuck_s2``, ``unit.cmp.selftest_tcm_compare``, ``make stuckat``
   * - DR-34
     - ``o_c0_awready`` and ``o_c0_arready`` follow the address of the same cycle through the region decode, so a non-idempotent access and any other access presented in the first cycle of its valid get different readies, and the path from ``i_c0_araddr`` to ``o_c1_awready`` at skew 0 crosses the block without a register.
     - medium
     - The region hit is registered with the request's wait, and while any region is enabled AW and AR are taken only from a request that waited in the previous cycle. No address is taken while the halt is requested, because a core can halt with its address still waiting. The port assertions ``a_aw_ready_from_state`` and ``a_ar_ready_from_state`` rebuild each ready from the previous cycle.
     - ``top.chan.ready_first_cycle_s0``, ``top.chan.ready_first_cycle_s3`` (no AW or AR taken in the first cycle of its valid with a region enabled, none taken with halt requested), ``top.dr.dr03_same_id_order``
   * - DR-35
     - The hold line stays high from a recovery to the next commit. A request raised during a recovery with no non-idempotent access to repeat waits for the epoch timer, up to 20,000 cycles.
     - medium
     - The hold falls in the cycle after the resume of the recovery. Only while the replay slot keeps an access that the cores must repeat does it last until the commit buffer has taken that repeat. The latency bounds are given in section 5.7 of the interface specification.
     - ``top.chan.irq_after_recovery_s1``, ``_s3`` (latency against 1,500 + drain), ``top.chan.irq_after_repeat_s1``, ``_s2`` (hold high until the repeat is taken, latency against 2,100 + drain), ``top.debug.during_recovery``
   * - TR-01
     - Core 0's write enable, strobes and address reach the TCM bank after the compare tap with no check. A flipped address bit sends a byte store to another word of the bank, and a flipped write enable turns a store into a load, so a write is lost or lands at the wrong word while the comparators see equal cores.
     - high
     - The write enables of core 0 and core 1's copy are compared in the cycle after the issue, and each bank compares the registered address and strobes with the copy's. A difference drops the write and raises TCM_REQ (source 23, recover) after a clean compare.
     - ``unit.tcm.request_check`` (every skew, write enable both ways, strobe, address), ``unit.tcm.write_path`` (copy address), ``top.tcm.request_we0``, ``_we1``, ``_strobe``, ``_addr``
   * - TR-02
     - During a close a transient on core 1's copy of save word 40 (the stack pointer), behind the compare tap, changes the check bits formed from it. The checkpoint commits, and the next restore corrects the stored word towards the flipped copy, raises only CKPT_CE and loads the same wrong value into both cores, so nothing mismatches. The restore stream, decoded once and then fanned out to both cores, lets a transient behind the decoder do the same on every rollback.
     - high
     - Captured words get check bits from core 1's copy and their last flag at the compare stage. Check bits from core 0's copy are formed beside them, and a word whose two sets differ is stored uncorrectable. The restore stream is carried as code words through the presentation register and the skew line and decoded in each core's own decoder, which corrects a single-bit error in that core's copy (CKPT_CE) and reports an uncorrectable word (CKPT_UE, fail-stop by default).
     - ``top.ckpt.capture_data_s1``, ``top.ckpt.capture_copy_s1``, ``top.ckpt.restore_shared_s0``, ``top.ckpt.restore_shared_s3``; channel assertions ``a_save_check_from_copy``, ``a_save_differ_marked`` and ``a_rest_handshake_kept``
   * - TR-03
     - Both check-bit paths merge the one corrected old word from the bank's decoder, so a stuck decoder output bit in a byte that a store does not write is merged into both sets alike and stored as a valid code word. The scrub write-back took data and check bits from the same decoder.
     - high
     - Each path decodes the old word, from the array or from the pending-write register, in its own decoder. The pending-write register holds a code word, data bits from the data path and check bits from the check path. A scrub write-back takes data and check bits from different decoders and is dropped when they disagree, which raises TCM_UE.
     - ``unit.tcm.bank_stick`` (every skew), ``top.tcm.stick_data_decoder``, ``top.tcm.stick_copy_decoder`` (byte stores back to back), ``top.tcm.stick_pending``, ``top.tcm.stick_pending_s3``, ``top.tcm.stick_scrub_data``, ``top.tcm.stick_scrub_copy``
   * - TR-04
     - Word W is logged with old value A and holds B. A core read corrects a single-bit error in W and queues a write-back of B. A recovery replays A into W, and the write-back lands after it, so the cores restart on the wrong W.
     - medium
     - A core read that corrects a word raises TCM_CE and queues the word's address. The scrubber reads a queued word again before writing it back, so the queue holds no data, and any write to the word, the replay included, removes the entry. A write-back already read is cancelled by a core write or a replay write to its word. The undo replay starts only when the scrubber is idle and no scrub write-back is in flight (``scrub_idle``, ``doc/arch_tcm.rst`` section 5.7). A write-back that repairs a word corrected on a core read counts as a scrub write-back for ``scrub_idle``.
     - ``unit.tcm.read_repair``, ``unit.tcm.repair_cancel``, ``top.tcm.read_repair_s0``, ``top.tcm.read_repair_s2``, ``top.tcm.repair_recovery``, ``top.tcm.repair_recovery_s3``, ``top.faults.read_ce_data``, ``top.faults.read_ce_check``, ``top.undo.scrub_s1``, ``top.undo.scrub_s2`` (scrub write-backs of logged words in flight at the recovery, final image against the fault-free run); assertions ``a_drain_until_scrub_idle`` and ``a_replay_after_scrub``
   * - TR-05
     - The inverted copy of every safety field was loaded from the first copy's next state in every cycle, so an upset of the first copy was copied into the second on the next edge, REG was raised for one cycle and the wrong value stayed in use under every reaction but fail-stop. With copies that load only from writes instead, an upset of a locked field (EPOCH_TIMER in copy B) could not be rewritten, so REG stayed raised until reset and a transient counted as permanent.
     - medium
     - Each copy of each stored field, the fault unit's select, check and injection copies included, loads only at reset, from a write of its field and from the other copy, and carries a parity bit over the field. A copy whose parity alone fails is reloaded from the other at the next clock, the outputs take the other copy in that cycle, and REG_CE (source 22) is raised once. A difference that parity cannot resolve, or a reload that does not take, stays on REG (source 16) until the field is written or the block is reset. The sweep's walk masks are applied and removed by each copy on its own contents.
     - ``top.regs2.repair_*`` (12 tests, six kinds of field, locked and open, either copy), ``top.regs2.unresolved_*`` (8 tests, a bit of each copy or a copy with its parity), ``unit.regs.dstore``, ``unit.regs.repair_locked``, ``unit.regs.repair_sweep``, ``top.faults.reg_*``
   * - TR-06
     - Under a bitwise 2-of-3 vote two identical flips in two cores are the majority, so the good core is outvoted and the flipped value leaves. The test plan asked for such a case to end in a rollback.
     - note
     - Identical errors in two cores are outside the single-fault model, and the interface specification says so (section 11.9). The campaign flips different bits in two cores in one cycle, which must give a no majority, a fence and a rollback.
     - ``top3.double_c01``, ``top3.double_c12``, ``top3.double_c20``; the identical case in the model self-test ``top.model.selftest_tmr``
   * - RP-01
     - In the cycle before a repair, the fault unit's select, check and injection lines took the other copy through a multiplexer behind both parity trees. The select netlist of ``make stuckat`` started at the multiplexer outputs, so the multiplexers, the parity trees and the reload lines were not measured, and by reasoning more than 2,000 of their faults would stay undetected within one self-test period.
     - high
     - The lines come straight from the copy registers. The register block raises a two-rail hold-off pair in the cycle after the first reload of a select or injection copy, the fault unit drops its line checks while it is raised, and fail-stop copy 0 follows the second flag decode in that cycle. The sweep walks one injection line apart from its check after its last step and raises the pair, so a hold-off that cannot rise gives fail-stop. The select netlist now starts at the copy registers, and the hold-off is measured as a structure of its own.
     - ``unit.regs.repair_lines``, ``unit.cmp.sweep_hold_t``, ``_f``, ``_both``, ``top.regs2.repair_*``, ``top.regs2.unresolved_*``; ``make stuckat`` (98.99% of 40,936 faults, the hold-off 16 of 28, three faults short of the 99% target; 99.05% of 41,056 since the sweep codes were offset by source number).
   * - RP-02
     - The known issues said that a flipped bit in the first register copy was carried into the inverted copy at the next edge. The copies no longer load from each other outside a repair, so the entry was stale and no test showed either behaviour.
     - low
     - The entry now gives the measured behaviour: a bit of copy 0 held inverted for 80 cycles is reloaded from copy 1 in every cycle, REG stays raised, and the register keeps its written value during the hold and after the release.
     - ``top.regs2.hold_first_epoch_timer``, ``_region_limit``, ``_react``
   * - RP-03
     - ``hwd_regs`` held about 680 lines of logic, past the house limit of about 600.
     - note
     - The APB decode, access checks, read-back, locks and pulses moved to ``hwd_regs_apb``. ``hwd_regs`` keeps the stored fields, the repair hold-off, the select lines and the outputs.
     - ``make lint``, ``make elab``, ``unit.regs.*``
   * - ST-01
     - Every naming step of the 3-core self-test was a disagreement between the copies, and cores 0 and 2 were outvoted in one code phase each, so every majority leaf saw one value of each. A stuck minority register, set-aside term, two-name decode or majority gate input that only a minority or the other value excites stayed latent through every self-test, and the false rail of the no-majority words never left 0. ``make stuckat CORES=3`` gave 94.98% of 43,144 faults, with 276 unsafe.
     - medium
     - The 3-core self-test takes 38 cycles. Its loads give a minority of each core in both copies, a core set aside by the minority just named and by a test mask that replaces the sequencer's mask for test loads only, a no majority in one copy behind an open fence, two names for each pair of cores, and copies that disagree on one core. Cores 0 and 2 are inverted in three code phases, and four alarm words are sent with both rails inverted. No test minority reaches ``o_minor``, and the test alarms stay masked toward the fault unit as before.
     - ``make stuckat CORES=3`` (99.37% of 43,144, 1 unsafe), ``unit.cmp.tmr_selftest_vote_stuck``, ``unit.cmp.tmr_selftest_pass`` (masks 000, 001, 010, 100), ``unit.cmp.tmr_*`` (9 tests), ``top3.smoke``, ``top3.vote_cmp_copy0``, ``_copy1``, ``top3.cmp_stuck_copy0_c0`` to ``top3.cmp_stuck_copy1_c2``, ``top3.cmp_stuck_minority_c1``, ``_c2``, ``top3.forward_step1`` to ``_step11``, ``top3.permanent_c0`` to ``_c2``, the twelve ``top3.transient_*`` tests, ``top3.corner.capture_minority``, ``top3.selftest_window``, ``top3.stall`` (2.50% over 100,000 operations, 2.48% over 60,000), the proofs ``vote/one_free``, ``vote/two_free`` and ``rsq_fwd/bound``, ``unit.fv.vote_1``, ``_2``, ``unit.fv.rsq_fwd_1``, ``_2``; the 2-core build unchanged in ``make stuckat`` (99.05% of 41,056), every other test of ``unit_cmp.list``, ``top.camp.cmp_stuck_equal``, ``top.dr.dr14_pins_selftest`` and ``top.perf.stall``

1.5 Review of the checkpoint store
----------------------------------

The checkpoint store was reviewed for single permanent faults in its own
control, because it is read without any fault at every lock entry and, with
three cores, at every forward recovery. The findings are listed in the table
below.

.. list-table:: Review of the checkpoint store
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CK-01
     - Only the last flag is folded into a word's check bits. A stuck address bit of a buffer RAM, or a capture or restore count that skips, moves words between rows with valid check bits, and the next lock entry loads the same wrong words into all cores, which then run on without a mismatch.
     - high
     - The check bits cover the buffer number, the word index and the last flag. The index is counted by ``cap_index_r`` and ``rest_index_r``, separate from the counts that address the RAM, so a word read from the wrong row decodes as uncorrectable. The two word-count copies are loaded from the address count and the index count, and a restore whose two counts differ at its end, or that runs out of words before its last flag, stops the sequencer.
     - ``top.ckpt.address_entry_b0_s1``, ``_b1_s3``, ``top.ckpt.address_rollback_b0_s0``, ``_b1_s2`` (a RAM address bit stuck at a lock entry and at a rollback), ``top.ckpt.capture_stuck_s0``, ``top.ckpt.capture_skip_s2``, ``top.ckpt.restore_stuck_s1``, ``top.ckpt.restore_skip_s3``
   * - CK-02
     - ``active_r``, ``captured_r`` and ``words_r`` are single registers. With the select stuck every lock entry restores the stale buffer, and a flip of it between a commit and a rollback restores a state that matches neither the undo log nor the held writes.
     - high
     - The select, the captured flag and both word counts are held in two copies. Copy 0 selects and bounds the RAM and copy 1 gives the buffer number and last flag of the code. The copies are compared in every cycle, and a difference raises CKPT_CTL (source 30) and ends in fail-stop whatever its reaction.
     - ``top.ckpt.active_flip_s0``, ``top.ckpt.active_stuck_s1``, ``top.ckpt.captured_stuck_s2``, ``top.ckpt.words_flip_s3`` (each followed by a recovery, fail-stop before any resume)
   * - CK-03
     - A captured word whose two check-bit sets differ is stored uncorrectable and found only at the next restore, which ends in fail-stop. A buffer replaced before any restore hides the fault.
     - medium
     - The store checks every word as it takes it and raises CKPT_CAP (source 31) for a word that fails. A failed capture ends with ``o_cap_fail`` and is never committed. At an epoch close the sequencer takes it as a recover request and rolls back to the older buffer. At a lock entry it repeats the capture once, and a second failure ends in fail-stop.
     - ``top.ckpt.check_close_own_s1``, ``top.ckpt.check_close_copy_s2`` (rollback to the older buffer, final TCM and system images against the fault-free run), ``top.ckpt.check_entry_flip_own_s0``, ``top.ckpt.check_entry_flip_copy_s3`` (repeated capture), ``top.ckpt.check_entry_stuck_own_s2``, ``top.ckpt.check_entry_stuck_copy_s1`` (fail-stop), ``top.ckpt.capture_data_s1``, ``top.ckpt.capture_copy_s1``
   * - CK-04
     - An uncorrectable restore word is handed to the cores, and under a CKPT_UE reaction other than fail-stop or recover the cores resume with it.
     - high
     - An uncorrectable word found by the store's decoder or by a core's restore decoder stops the sequencer in FAILSTOP with ``o_failstop_req`` non-code, whatever the reaction of source 9, so no core is resumed.
     - ``top.ckpt.ue_log_s0``, ``top.ckpt.ue_irq_s1``, ``top.ckpt.ue_nmi_s2``, ``top.ckpt.ue_recover_s3``, ``top.ckpt.ue_failstop_s1`` (every reaction code of CKPT_UE from 0 to 4)
   * - CK-05
     - During a lock entry ``o_cmp_b`` repeats ``o_cmp_a``, so both check-bit sets of a captured word are formed from one staged word, and a fault ahead of the stage registers is stored with valid check bits.
     - medium
     - During a lock entry the check copy of the save word comes from a select of its own of the source core's save stream (``entry_save``), so the two check-bit sets are formed from two separately registered copies (``s1_save_data_r`` and ``s1_save_copy_r``). The compare vectors are unchanged, so the comparators stay quiet in split mode.
     - ``top.ckpt.staged_data_s1``, ``top.ckpt.staged_copy_s2`` (a staged word copy stuck through a lock entry, fail-stop with nothing committed)

1.6 Restructurings
------------------

Five changes rework the RTL, its lint setup and the build without changing
the behaviour of either build. They are listed in the table below with the
runs that show the behaviour unchanged.

.. list-table:: Restructurings
   :header-rows: 1
   :widths: 6 44 50

   * - Id
     - Change
     - Covered by
   * - RS-01
     - The packing of the core 0 to 2 and system port pins into the bundles of the units, the port gates and the core 2 tie-off moved from ``hwd_dcls`` into ``hwd_ports``. The top keeps the reset stage, the instances and the assertions.
     - ``make lint`` and ``make elab`` on both builds, ``top.lock.smoke_s1``, ``top.lock.random_err_s3``, ``top.split.backpressure``, ``top.regs.map``, ``top.model.selftest``, ``top3.smoke``, ``top3.random_bp``, ``top3.double_c01``, ``top3.vote_cmp_copy0``
   * - RS-02
     - The slang lint turned off unused-port for the whole design to waive core 2's interrupt and debug request inputs. Those two ports now carry the ``maybe_unused`` attribute, and the Verilator waiver of the top names them alone, so any other unused port is reported in both builds.
     - ``make lint`` (both linters, both builds)
   * - RS-03
     - The comparator self-test schedule was built from step masks by helper functions. It is now one constant table per build in ``hwd_cmp`` with a row per step (``step_t``, ``doc/arch_cmp.rst`` section 3.3). All 32 rows of both tables were compared with the values of the former functions. The coverage exclusions of the removed functions were dropped.
     - Every test of ``unit_cmp.list`` (43), the self-test and comparator top tests (``top.model.selftest``, ``top.model.selftest_tmr``, ``top.camp.cmp_transient0``, ``top.camp.cmp_transient1``, ``top.camp.cmp_stuck_equal``, ``top.dr.dr14_pins_selftest``, ``top.selftest2.recover_in_selftest``, ``top.selftest2.split_sweep``, ``top.src.stop_selftest``, ``top3.vote_cmp_copy0``, ``top3.vote_cmp_copy1``), a pattern trace of ``make stuckat`` equal to that of the former RTL, ``make stuckat`` (99.02% of 40,908, as before), the fence proofs ``fence/prove`` and ``fence/cover``
   * - RS-04
     - Two Verilator coverage databases (``7846_0.dat``, ``7878_0.dat``) had been committed at the repository root. A run of the coverage build of the harness without a database folder wrote into the caller's working folder. Such a run now writes beside the harness binary in the build folder, the two files are removed, and ``.ci/run`` fails any check that leaves a file in the working tree.
     - ``bash .ci/run`` (the working tree is checked after every target)
   * - RS-05
     - ``hwd_rsq_seq`` held about 610 lines of logic, past the house limit of about 600. The epoch timer, the self-test period, the close triggers with their masks and cause, the pending software requests and the non-idempotent allow moved with their registers to ``hwd_rsq_seq_trig`` (instance ``u_trig``), and the formal invariants name those registers there. Counted as lines that are neither blank nor comment, outside the simulation-only assertions, the copy went from 621 to 564 lines and the new module has 131. The mutant rows M05 and M14 were moved to the new lines of their unchanged text.
     - ``dv/equiv/rsq_seq_split.sh``, which proves every register and output of the former copy equal to those of the new one by induction on paired registers, for ``CORES`` = 2 and 3 (it stays out of ``make formal``, because its reference is the former revision). ``make lint``, ``make elab``, every test of ``unit_rsq.list``, ``unit.fv.rsq_*``, ``unit.fv.rsq_tmr_*``, ``unit.fv.rsq_fwd_*``, the proof tasks of ``rsq.sby``, ``rsq_fwd.sby`` and ``rsq_tmr.sby`` (``rsq/bound`` passed on a second run after the first reached its 900-s limit on a loaded machine), ``top.camp.output_transient``, ``top.dr.dr14_pins_selftest``, ``top.perf.recovery_s1``, ``top.lock.smoke_s1``, ``top.src.recover_0``, ``top3.transient_axi_c0``, ``top3.transient_state_c1``, ``top3.permanent_c0``, ``top3.double_c01``, ``top3.split_c0``, ``top3.split_c1``, ``top3.forward_step1``, and the mutants M05, M14 and M20

The full test list, ``make coverage``, ``make mutants``, synthesis and the
layout were not run for these changes.

1.7 Layout findings
-------------------

The findings of the layouts are listed in the table below.

.. list-table:: Layout findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LY-01
     - In the 3-core layout of ``9fea8ec`` the hold repair put 15 to 18 hold buffers on core inputs ahead of their input buffers, for the comparator's capture registers, some 350 ps more than hold needs after extraction. The input paths through the core majority into the region decode then missed setup at WC, to ``ar_hit_r`` by 51.8 ps and to ``aw_hit_r`` by 26.6 ps, and the path through the TCM majority to ``read_forward_r`` of TCM bank 5 by 2.3 ps.
     - medium
     - With three cores each core's AW and AR page is decoded by its own ``hwd_region``, and in lock mode the registered hits are the majority of the three decodes, so no majority lies between the inputs and the decode. Two cores with the same page give the hit of that page, and three different pages are a no-majority verdict (``doc/interface.rst`` section 11.2). The 2-core build keeps its single decoder. The TCM path was left as it is, because its compare lies behind the port decode that both builds share.
     - ``make lint``, ``make elab``, the 66 tests of ``top3.list`` with the assertions ``a_aw_hit_of_voted_page`` and ``a_ar_hit_of_voted_page``, ``top.vcb.ni_mix``, ``top.lock.smoke_s1``, ``top.corner.ni_buffer_full``, ``top.dr.dr03_same_id_order``, the mutants M11, M34, M35 and M40 (killed) and the equivalence run of M31, an equivalence run of ``hwd_chan`` with two cores against the former RTL (eqy, by hand), ``make synth CORES=3``, ``make pnr CORES=3`` and ``make pnr-check CORES=3`` (the three paths at +152.8 ps or more and every slack above zero, but both fail on the ``core_io`` latency, ``doc/known_issues.rst``), ``make eq CORES=3``, ``make gls CORES=3`` and ``make gls-top CORES=3`` on both netlists, all passed (``doc/physical.rst`` sections 1.4.5 and 1.4.6)

1.8 Review of the coprocessor port
----------------------------------

The first plan of the coprocessor port put one coprocessor behind system
port 0, fed by core 0's compared requests through a queue, with its results
replayed to core 1 through the skew line. It was reviewed against the
requirements and the plan alone before any RTL was written, and the
findings below led to the plan of interface specification section 12, in
which every core has a coprocessor of its own and both directions of each
coprocessor port are compared. The table gives each finding against the
first plan and how the present plan meets it.

.. list-table:: Review of the coprocessor port
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CP-01
     - A transient inside the one shared coprocessor flips a result bit. Both cores get the same wrong value, the compare stays clean, and a store of the value is released at the next commit.
     - high
     - A coprocessor per core, on its core's side of the compare. The result given to each core is in its given vector, so two coprocessors that differ give a mismatch (section 12.3).
     - ``top.cop.result_flip_cp0``, ``top.cop.result_flip_cp1``, ``top3.cop.minority``, ``top3.cop.no_majority``
   * - CP-02
     - A request presented to the busy coprocessor when a recovery starts is neither drained nor answered. After the recovery a new request with the same tag leaves, and the old result arrives and is presented as its answer to both cores.
     - high
     - The coprocessor is reset with its core, both buffers are emptied, and nothing is owed across a recovery (sections 12.2 and 12.5).
     - ``top.cop.owed_recovery``, ``top.cop.reset``, cover point ``c_cop_lost_at_reset``
   * - CP-03
     - With three cores the request handshake, credit and result pop follow core 0. A retired core 0 blocks every request, a flipped result ready of core 0 pops a result that the others never get, and a lone request of core 0 leaks a credit.
     - high
     - Each core has its own buffers and coprocessor, with no handshake shared between cores (section 12.2).
     - ``top3.cop.lock``, ``top3.cop.minority``, ``top3.cop.no_majority``
   * - CP-04
     - A result presented inside the comparator self-test window is taken by a flipped ready of core 0 that the masked compare does not see. Both cores then wait for the result for ever.
     - high
     - The buffers take no request and begin no result while the sequencer holds the core's ports quiet for the self-test, as seen by each core. A result already presented stays until its handshake, and the self-test waits until none is presented (section 12.2).
     - ``cop/prove`` (``p_hold``, ``p_give_closed``), the assertion ``a_no_result_shown_in_quiesce``, cover point ``c_cop_owed_in_selftest``, ``top.cop.lock_s0``, ``top.cop.lock_s3``
   * - CP-05
     - An upset in the queue's read pointer or output register after the compare sends a request twice, skips one or sends a wrong operand, with no check between the compare and the port.
     - high
     - No queue follows the compare. An upset in one core's buffer changes only what its own coprocessor gets, so the results that the two cores are given differ (section 12.3).
     - ``top.cop.req_flip_c0``, ``top.cop.req_flip_c1``, ``top.cop.silent``
   * - CP-06
     - An upset in the result presentation register gives both cores the same wrong data or tag, or loses the result.
     - high
     - Each core has its own result buffer, and the result is compared as its core is given it (section 12.3).
     - ``top.cop.result_flip_wire``
   * - CP-07
     - A parity failure at the queue exit drops a request whose credit is never returned. Results dropped in a recovery leak their credits. Owed results lengthen the recovery drain past the recovery bound.
     - high
     - No credits, parity check or drain remain for the coprocessor ports. A recovery resets the coprocessors instead of waiting for their results (section 12.2).
     - ``top.cop.owed_recovery``, ``top.cop.silent``, ``top.cop.failstop``
   * - CP-08
     - The rules for the fence, the queue, a recovery and fail-stop gave four different outcomes for admitted requests still in the queue when the fence closes.
     - medium
     - No coprocessor traffic leaves the compared outputs, so the fence does not gate it, and every such event resets the coprocessors (sections 12 and 12.5).
     - review of section 12 only
   * - CP-09
     - The self-test checks the existing gates for stuck-open, and a coprocessor admission gate stuck open would let a mismatching request out.
     - medium
     - No admission gate remains. The comparator's vector grows, and its self-test and the stuck-at measurement take the new bits with the rest (``make stuckat``).
     - ``make stuckat`` (99.10%) and ``make stuckat CORES=3`` (99.40%) at 591 compared bits, every test of ``unit_cmp.list``, ``fence.sby`` and ``vote.sby`` at the new width
   * - CP-10
     - "Taken as an AR is" leaves open whether the two-cycle rule of the region decode applies, so throughput is undefined.
     - medium
     - The buffers take one request per cycle when neither side stalls (section 12.2).
     - ``cop/prove`` (``p_ready_room``, ``p_valid_held``, ``p_pass``), ``top.cop.lock_s0``
   * - CP-11
     - "Emptied in the same cycle" makes a path from a core's result ready to the system port's ready, which section 3.4 did not list.
     - low
     - Valid and ready are registered on both sides of each buffer, so no input reaches a coprocessor output in the same cycle (section 12.2).
     - ``cop/prove`` (no readiness or valid names an input of the other side)
   * - CP-12
     - A lock entry, lock exit or reset meeting a request in the split-mode register was not specified.
     - low
     - Every event that resets the core resets its coprocessor and empties both buffers (section 12.5).
     - ``top.cop.mode_change``, ``top.cop.reset``, ``top.cop.split``

1.9 Faults seen at the ports
----------------------------

The faults in the table below were reproduced in simulation of the RTL at
the block's ports, after the layouts of section 1.7. Each test named fails
on the RTL before its fix.

.. list-table:: Faults seen at the ports
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PT-01
     - A read accepted behind a stalled system AR is never issued when 33 to 63 W beats arrive after it, because its 6-bit count of earlier beats wraps, and the core cannot halt for the next close.
     - high
     - Each queued read counts down the beats owed ahead of it and then counts the bursts stored after it, and both counts stop at their ends (section 5.4).
     - ``top.ports_cbuf.read_stall_s0``, ``_s3``, ``top.ports_cbuf.stall_ahead_s0``, ``_s3``, ``unit.cbuf.read_behind_stalled_ar``, ``unit.cbuf.read_behind_full_buffer``
   * - PT-02
     - A request served, dropped and raised again after the last checkpoint is never served after a rollback, because the restored taken flag is cleared only by a low line.
     - high
     - The block records per request line whether it was low since the last commit and shows the recorded lines low while H is high after a recovery (sections 3.1 and 4).
     - ``top.ports.rearm_irq_s1``, ``_s3``, ``top.ports.rearm_debug_s0``, ``_s2``
   * - PT-03
     - With three cores, core 0 alone giving a different handshake for one cycle stops the block on an assertion, because the lock-mode outstanding count follows core 0's own handshakes.
     - high
     - The 3-core lock-mode count follows the voted handshakes (section 11.2).
     - ``top3.ports.handshake_rready_c0``, ``_bready_c0``, ``_arvalid_c0``, ``_awvalid_c0``, ``_rready_c1``, ``_rready_c2``
   * - PT-04
     - With three cores, a lock exit after a retirement trips ``a_flag_clear_lines``, and the following lock entry waits for good on the retired core's halt.
     - high
     - The split-mode waits leave out a retired core, and a LOCK_SRC that names a retired core takes the other core of the pair (section 11.7).
     - ``top3.ports.retired_modes``
   * - PT-05
     - In lock mode an exclusive read gets the system's EXOKAY while the exclusive write gets an early OKAY and is performed at release, so the core sees a failed exclusive that updated memory.
     - high
     - Lock mode gives no exclusive support. Exclusive accesses leave system port 0 as normal ones, and split mode passes AxLOCK and the responses unchanged (sections 3.1 and 3.2).
     - ``top.ports_cbuf.exclusive_s0``, ``_s3``, ``unit.cbuf.exclusive_as_normal``
   * - PT-06
     - A reference-domain reset alone makes the first window of the clock monitor count the free-running core counter, which raises CLKMON and fail-stops by default.
     - high
     - The monitor arms only once its window start was sampled after the reset (section 2.2).
     - ``top.ports.ref_reset_clkmon_s0``, ``_s2``, ``_min``, ``unit.regs.ref_reset_window``
   * - PT-07
     - A core-domain reset of 16 to 40 cycles brings back a watchdog or clock-monitor alarm that the reset disarmed, because the core side takes in the alarm still standing in the reference domain.
     - high
     - The core side ignores the pairs until the reference domain has confirmed the settings sent after the reset (section 2.1).
     - ``top.ports.core_reset_wdt_16`` to ``_40``, ``top.ports.core_reset_clkmon_16`` to ``_40``, ``top3.ports.core_reset_wdt_16``, ``unit.regs.core_reset_alarm``
   * - PT-08
     - One cycle of equal rails on an external alarm pair raises the alarm, against the two-cycle rule of section 3.3.
     - medium
     - A persistence filter after the synchronizers passes the first non-code cycle as a code word.
     - ``top.ports.alarm_glitch_a``, ``_b``
   * - PT-09
     - A high-water mark of 0 closes an epoch for an empty buffer or log, so a held store never enters and the program stops.
     - medium
     - A mark of 0 acts as 1 (section 8).
     - ``top.ports.mark_zero_bursts``, ``_beats``, ``_undo``, ``unit.cbuf.hw_mark_zero``
   * - PT-10
     - At fail-stop the strobes of a W beat already presented on a system port fall to zero before its handshake, which breaks AXI4.
     - medium
     - Fail-stop zeroes the strobes from the next beat on (section 5.8).
     - ``top.ports_cbuf.failstop_w_s0``, ``_s3``, ``top.ports_cbuf.failstop_ni_s1``, ``_s2``, ``unit.cbuf.failstop_presented_beat``, ``unit.cbuf.ni_failstop_presented_beat``
   * - PT-11
     - Both watchdog and clock-monitor counter copies meet in one register, and the pair has a constant false rail, so a single stuck node silences every later alarm.
     - high
     - Each copy drives a rail of its own with an alarm level and a heartbeat, and the core side flags a copy whose heartbeat stops (section 7.3). The static true rail at the fault unit and the shared hold-off net are listed in ``doc/known_issues.rst``.
     - ``top.ref_pair.wdt_rail_stuck``, ``top.ref_pair.clkmon_rail_stuck``, ``top.ref_pair.ref_toggle_stuck``
   * - PT-12
     - The Gray count and the handshake data words crossing between the clocks have no delay bound, so the layout does not time them.
     - medium
     - Every crossing has a data-path bound in the constraints, and the layout check reads the crossing slack and fails on an unconstrained endpoint.
     - ``make pnr``, ``make pnr-check`` (section ``cross`` of the final checks report)
   * - PT-13
     - In split mode a W beat that a system port took from the core behind the beat it presents leaves with its own strobes after fail-stop, and an AR held behind the presented one is still sent.
     - high
     - Each split port cuts the strobes of every W beat after the one presented when fail-stop starts, and drops an AR waiting in its slice. An AW held there still leaves, because W beats of its burst can have gone ahead of it.
     - ``top.ports_split.failstop_w_*``, ``failstop_ar_*``, ``failstop_aw_*``, ``top3.ports_split.*``
   * - PT-14
     - In split mode a B or R beat waiting at a core that does not take it when fail-stop starts stays valid toward the core after the core is put into reset, until block reset.
     - medium
     - The B and R slices of a split port empty while their core is in reset, and their valids are gated by that reset.
     - ``top.ports_split.failstop_rsp_*``
   * - PT-15
     - With three cores in split mode a retired core 0 or 1 with a stuck output (AWVALID, WVALID and ARVALID high, say) sends its requests on its system port, and its TCM requests reach its TCM half.
     - high
     - The channel drops the split-port requests and the TCM requests of a core whose retirement hold is set.
     - ``top3.retire_split.*``
   * - PT-16
     - In the coverage build the fail-stop assertions ``a_failstop_strobes_cut`` of ``hwd_split`` and ``a_failstop_no_new_request`` of ``hwd_dcls`` fail for system port 1 while the port follows interface specification section 5.8, because Verilator takes the history of a name declared in a generate loop from another instance of the loop.
     - low
     - No assertion takes history (``|=>``, ``$past``, ``$rose``, ``$fell``, ``$stable``) of a name declared in a generate block. The two assertions read port signals and module-level vectors, and two properties of the 3-core sequencer proof keep their previous values in registers.
     - ``top.failstop_hold.*_p1_*`` and ``top3.failstop_hold.*`` in ``make coverage``
