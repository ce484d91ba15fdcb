6. Recovery and Resynchronization Sequencer
===========================================

The sequencer (``hwd_rsq``) runs the start after block reset, the epoch
close, the periodic comparator self-test, the recovery and the changes
between lock mode and split mode. It contains two
identical copies of the sequencer (``u_seq0`` and ``u_seq1``, module
``hwd_rsq_seq``) that take the same inputs and compute every control output
and counter. Both copies are compared bit for bit in every cycle. The
difference of each 32-bit chunk is registered, and the chunk flags are
folded into a second register, so ``o_src_rsq`` turns non-code two cycles
after the copies first differ. Its default reaction is fail-stop. The
synchronized restart follows A Fault-Tolerant Duplex Microcontroller
Architecture, section 3, and the fault counter follows section 5 of the
same paper.

Each control output is combined from the two copies in the direction that
holds the cores. An output that lets the cores or the epoch go ahead is the
AND of both copies, and an output that holds or rolls back is the OR. A
copy that fails alone therefore leaves the block held until the compare
stops it. In particular the core resets are released only when both copies
release them, so a copy whose ``o_core_rst_n`` is stuck at 0 keeps both
cores in reset and ends in fail-stop through ``o_src_rsq``.

Each copy is built from the modules listed in the following table. The
step module is combinational. It reads the registers of its copy and
returns the next state, sequence and step pulses. The registers of the
state machine, the counters and the control outputs are held in
``hwd_rsq_seq``, those of the close and self-test triggers in its
``u_trig`` instance, and the formal invariants reach both by name.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``hwd_rsq_seq``
     - Registers of the copy, counters, mode and skew, recovery drain and
       replay, and the control outputs decoded from the next state
   * - ``hwd_rsq_seq_step``
     - Next state and sequence, and the one-cycle steps of each transition,
       including the recovery and fail-stop overrides
   * - ``hwd_rsq_seq_trig``
     - Epoch timer, self-test period, close triggers and their masks,
       pending software requests and the non-idempotent allow (section 6.2)
   * - ``hwd_rsq_seq_stats``
     - Epoch, close, stall, self-test and recovery counters of section 6.5
   * - ``hwd_rsq_seq_core``
     - Masks, retirement and forward-recovery counts of three cores
       (section 6.6), present only with ``CORES`` = 3

The state and sequence codes (``rsq_state_e``, ``rsq_seq_e``) are defined
in ``hwd_pkg``.

6.1 States
----------

Each copy is a single state machine. The state is reported on ``o_state``
(STATUS.SEQ_STATE) with the codes in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - State
     - Activity
   * - 0
     - RESET
     - After block reset or in a lock entry. Cores in reset with halt
       requested.
   * - 1
     - FLUSH
     - Recovery. Cores in reset, open epoch discarded, reads drained, undo
       log replayed.
   * - 2
     - HALT
     - Halt requested. Waits until both cores report halted, and in a lock
       entry until both are idle.
   * - 3
     - RESTORE
     - Active checkpoint streamed to both cores.
   * - 4
     - QUIESCE
     - Core ports quiesced. Waits until the channel reports quiet.
   * - 5
     - TEST
     - Comparator self-test running.
   * - 6
     - REOPEN
     - Fence reopened after a passing test.
   * - 7
     - CAPTURE
     - Save stream captured into the inactive checkpoint buffer, from the
       selected core in a lock entry.
   * - 8
     - COMMIT
     - The epoch commits.
   * - 9
     - RESUME
     - Both cores resumed.
   * - 10
     - RUN
     - Cores running. Close triggers and the self-test period are watched.
   * - 11
     - TEST_FAIL
     - Self-test failed. Everything stays held for the fault unit to act on.
   * - 12
     - FAILSTOP
     - Cores in reset with halt requested until block reset.
   * - 13
     - RELEASE
     - Lock exit. Cores halted while the released writes drain.
   * - 14
     - SPLIT
     - Cores running in split mode. No trigger is watched except the lock
       request.

6.2 Sequences
-------------

Every sequence is a path through the states of section 6.1. The next table
gives the path of each sequence.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Sequence
     - States
   * - Start
     - RESET, HALT, RESTORE, QUIESCE, TEST, REOPEN, RESUME, RUN
   * - Epoch close
     - RUN, HALT, QUIESCE, TEST, REOPEN, CAPTURE, COMMIT, RESUME, RUN
   * - Periodic self-test
     - RUN, QUIESCE, TEST, REOPEN, RUN
   * - Recovery
     - FLUSH, HALT, RESTORE, QUIESCE, TEST, REOPEN, RESUME, RUN
   * - Lock exit
     - RUN, HALT, QUIESCE, TEST, REOPEN, CAPTURE, COMMIT, RELEASE, SPLIT
   * - Lock entry
     - SPLIT, HALT, CAPTURE, COMMIT, RESET, HALT, RESTORE, QUIESCE, TEST,
       REOPEN, RESUME, RUN

At the start the cores are held in reset for 17 cycles after ``i_rst_n``
rises. ``o_skew`` takes ``i_skew_cfg`` 9 cycles into the hold, when core 1
is also in reset under the old skew. The resets are then released together
with halt requested, and the channel releases core 1 S cycles after core 0.
The restore of the empty checkpoint buffer ends at once, so both cores
start from their reset state.

The abort of a recovery start also drops a restore in progress in the
checkpoint store, with the words queued for the channel. The restore of
that recovery then streams the checkpoint again from its first word, which
``top.vmd.recover_in_restore_s1`` and ``_s2`` check.

In RUN a high ``i_split_req`` starts a lock exit before any other trigger.
Otherwise an epoch close starts on the first of the triggers listed below,
in this order of priority, which is also the cause that is counted:

1. a pending non-idempotent access (``i_ni_pending``),
2. commit-buffer high water (``i_cbuf_hw``), taken only once the release
   of the previous epoch is idle (``i_release_idle``),
3. undo-log high water (``i_undo_hw``),
4. a software request (``i_sw_close``), remembered until the next close
   starts,
5. the epoch timer, reloaded from ``i_epoch_timer`` at every resume and
   counted in running cycles (RUN and the periodic self-test).

The high-water flags are ignored for 4 cycles after a resume, because they
fall only a few cycles after the commit that clears them. A close that
starts with the high-water flag still set by writes that were already
released would free nothing, which is why the buffer trigger waits for
``i_release_idle``.

The close requests the halt and keeps it until the resume. Quiesce starts
only once the cores report halted, because a core completes its accepted
transactions before it halts. Quiesce is held through the capture, so
the channel must give ``save_ready`` from ``i_save_enable`` while quiesced.
``o_commit`` is asserted in the cycle after ``i_cap_done``, and ``o_resume``
in the cycle after ``o_commit``. If ``i_ni_pending`` is high in the commit
cycle, ``o_ni_allow`` is pulsed once in RUN as soon as ``i_release_idle``
is high, and the non-idempotent trigger is then ignored for 2 cycles while
the channel drops its pending flag.

The periodic self-test starts in RUN when ``i_selftest_period`` running
cycles have passed since the last self-test of any sequence, or when a
pulse on ``i_selftest_req`` has been seen since then, and no close is due.
The cores are not halted. Quiesce is released at the end of REOPEN.

The recovery starts on ``i_recover_req`` in any state but FAILSTOP. Both
cores are put in reset and halted, ``o_discard`` and ``o_replay`` are
pulsed, and ``o_drain`` is held until ``i_drained`` is seen or the drain
has lasted 1,024 cycles. A timeout sets ``o_src_drain`` non-code until the
next recovery and lets the sequence go on, so the reaction of source 13
decides. The resets are released once the drain has ended, the replay is
done and the cores have been in reset for at least 16 cycles. The
cores take no interrupt or debug request while ``o_irq_holdoff`` is high.
It rises in the cycle after the recovery starts (the cycle of
``o_discard``) and falls in the cycle after RESUME, unless
``i_slot_wait`` is then high. In that case the replay slot keeps an
access that the cores must repeat first, and the hold-off falls in the
cycle after ``i_slot_wait`` is first seen low in RUN, which comes after
the close that the held repeat starts and after its grant. The repeat is thus
answered from the replay slot before any request is taken. The commit of a
lock exit also ends the hold-off, because split mode never repeats the
access. A recovery that starts while the hold-off is high leaves it high,
and a fail-stop leaves it as it is. ``o_commit`` also restarts the
channel's record of the request lines that were low, which the channel
shows to the cores while the hold-off is high (section 2.9). A recovery that starts during a capture
or a restore pulses ``o_abort``. A recovery that starts while an earlier
replay is still running waits for that replay instead of starting another.

``i_failstop``, or a recovery that would make the fault count reach its
limit, moves both copies to FAILSTOP, where the cores stay in reset with
halt requested and nothing is resumed or reopened until block reset. The
second case also sets ``o_failstop_req`` non-code.

If the self-test fails, the sequence stops in TEST_FAIL with the cores
halted and quiesced (or only quiesced for a periodic test), and the fault
unit reacts to source 2.

A lock exit runs the close sequence without a counted cause. After the
commit it keeps both cores halted and the ports quiesced in RELEASE until
``i_release_idle`` is high, at least 4 cycles after the commit, so that the
last epoch's writes have left port 0. ``o_flag_clear`` is high in every
RELEASE cycle of either copy, so that the channel clears the taken flags of
the core that changes to other request lines. It then sets ``o_split``, clears
``o_half_swap`` and pulses ``o_resume`` in the same cycle, and the channel
resumes both cores together. In SPLIT there are no epochs, no undo and no
compare. The close triggers, software close requests and the self-test
period are ignored, and a self-test request waits for the lock entry.

A lock entry starts in SPLIT when ``i_split_req`` is low, and takes
``i_split_src`` as the source core (``o_save_src``) at that point. Both
cores are halted, and once they report halted and ``i_idle`` is high the
capture opens with ``o_save_req`` toward the source core only. The commit
follows ``i_cap_done`` as in a close, so the captured state becomes the
active checkpoint and the undo log and logged-word filter are cleared. Both
cores are then put in reset, and the rest of the entry is the start
sequence. In the ninth cycle of the reset hold, when ``o_skew`` is taken,
``o_split`` falls and ``o_half_swap`` takes the source core, so the skew line
to core 1 holds reset values when lock mode begins. The active checkpoint
is then restored into both cores, the self-test runs, the fence reopens
and both cores resume in lock mode.

The checkpoint store reports the end of a capture on one of two pulses.
``i_cap_done`` marks a clean capture, and ``i_cap_fail`` a capture in which
a word failed the store's check. In a close, a lock exit or the first half
of a forward recovery, ``i_cap_fail`` is taken as a recover request. It
counts in the fault count, ends in fail-stop at the limit or during a mode
change, and otherwise starts the recovery, which pulses ``o_abort`` and
rolls back to the older buffer. In a lock entry the first ``i_cap_fail``
returns the sequence to HALT, which lowers ``o_save_req`` for at least one
cycle, sets the retry flag and opens the capture again once the cores
report halted and ``i_idle`` is high. A second ``i_cap_fail`` in the same
entry moves both copies to FAILSTOP and sets ``o_failstop_req`` non-code.
The retry flag clears at the commit and at every recovery or fail-stop.

``i_ckpt_stop`` is high when a restore met an uncorrectable word, a count
difference, or when the two copies of the store's control differ. It moves
both copies to FAILSTOP in any state and sets ``o_failstop_req`` non-code,
whatever the reactions of sources 9 and 30. It takes priority over a
recover request in the same cycle, so a restore that fails is never
followed by RESUME.

From the start of a lock exit to the commit of the next lock entry no
checkpoint matches the memory, so ``i_recover_req`` in that time moves both
copies to FAILSTOP and sets ``o_failstop_req`` non-code, without counting a
recovery. A recovery after the entry's commit is an ordinary recovery to
the new checkpoint, and it completes the switch to lock mode in its own
reset hold.

6.3 Handshakes
--------------

The following table gives the form in which each input is expected.
Configuration inputs are static while they are in use, and each is taken
at the point given.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Input
     - Form
     - Use
   * - ``i_epoch_timer``
     - static
     - loaded at every resume
   * - ``i_selftest_period``
     - static
     - loaded at every self-test start
   * - ``i_skew_cfg``
     - static
     - taken 9 cycles into a reset hold (start or recovery)
   * - ``i_fault_limit``, ``i_clear_epochs``
     - static
     - read at every recovery and every commit
   * - ``i_sw_close``
     - pulse
     - remembered until the next close starts, dropped from a lock exit to
       the commit of the next lock entry
   * - ``i_cbuf_hw``, ``i_undo_hw``
     - level
     - read in RUN
   * - ``i_ni_pending``
     - level
     - high while the access is held; must fall within 2 cycles of
       ``o_ni_allow``
   * - ``i_halted``
     - level
     - read in HALT from the 17th cycle on, so that a stale value from
       before the request has passed the skew line and the compare stages
   * - ``i_quiet``
     - level
     - read in QUIESCE from the third cycle on
   * - ``i_rest_done``
     - pulse
     - read in RESTORE, including the cycle of ``o_rest_start``
   * - ``i_test_done``, ``i_test_pass``
     - pulse
     - read in TEST; the verdict is valid with the done pulse
   * - ``i_cap_done``
     - pulse
     - read in CAPTURE
   * - ``i_replay_done``
     - pulse
     - read in FLUSH, or on the recovery cycle when a replay is running
   * - ``i_drained``
     - level
     - read in FLUSH from the ninth reset cycle on
   * - ``i_release_idle``
     - level
     - read in RUN, and in RELEASE from the fifth cycle on
   * - ``i_slot_wait``
     - level
     - read in RESUME and RUN while the hold-off is high
   * - ``i_recover_req``
     - pulse
     - each pulse is one recovery, or fail-stop from a lock exit to the
       commit of the next lock entry
   * - ``i_selftest_req``
     - pulse
     - remembered until the next self-test of any sequence starts
   * - ``i_split_req``
     - level
     - read in RUN (1 starts a lock exit) and in SPLIT (0 starts a lock
       entry)
   * - ``i_split_src``
     - static
     - taken when a lock entry starts
   * - ``i_idle``
     - level
     - read in HALT of a lock entry
   * - ``i_failstop``
     - level
     - the first cycle high moves to FAILSTOP for good

The next table gives the form of each output and how the two copies are
combined into it.

.. list-table::
   :header-rows: 1
   :widths: 35 15 15 35

   * - Output
     - Form
     - Copies
     - Asserted
   * - ``o_core_rst_n``
     - level
     - AND
     - outside RESET, FLUSH and FAILSTOP
   * - ``o_halt_req``
     - level
     - OR
     - from the start of a close, start, recovery or mode change to the
       resume
   * - ``o_quiesce``
     - level
     - OR
     - from QUIESCE to the resume, or to the end of REOPEN for a periodic
       test, and in CAPTURE and COMMIT of a lock entry
   * - ``o_resume``, ``o_commit``, ``o_cap_start``, ``o_rest_start``,
       ``o_test_start``, ``o_ni_allow``
     - pulse
     - AND
     - one cycle
   * - ``o_save_req``
     - level
     - AND
     - in CAPTURE, from ``o_cap_start`` to the cycle of ``i_cap_done``
   * - ``o_test_active``
     - level
     - AND
     - in TEST and REOPEN, one cycle past the reopen so that the registered
       fence is open before it falls
   * - ``o_reopen[k]``
     - pulse
     - copy k
     - first cycle of REOPEN
   * - ``o_abort``, ``o_discard``, ``o_replay``
     - pulse
     - OR
     - first cycle of a recovery (``o_abort`` also of a fail-stop)
   * - ``o_drain``, ``o_irq_holdoff``
     - level
     - OR
     - as in section 6.2
   * - ``o_flag_clear``
     - level
     - OR
     - state RELEASE, decoded from each copy's state
   * - ``o_src_drain``, ``o_failstop_req``
     - two-rail
     - OR
     - non-code as in section 6.2
   * - ``o_split``, ``o_half_swap``, ``o_save_src``
     - level
     - AND
     - as in section 6.2
   * - ``o_skew`` and the counters
     - level
     - copy 0
     - compared with copy 1

6.4 Timing
----------

Every output of a copy comes from a register, and the combined outputs
add one gate. The longest path is the 32-bit epoch timer decrement, whose
enable is registered and whose expiry is latched so that no saturation
sits on the carry chain. The copy compare takes two register stages. The
fixed delays that verification needs are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Delay
     - Cycles
   * - Core reset hold, start and recovery
     - at least 16
   * - ``i_halted`` ignored after entering HALT
     - 16
   * - ``i_quiet`` ignored after entering QUIESCE
     - 2
   * - ``i_drained`` ignored after entering FLUSH
     - 8
   * - Drain timeout
     - 1,024
   * - REOPEN
     - 2
   * - ``i_cap_done`` to ``o_commit``, ``o_commit`` to ``o_resume``
     - 1
   * - High-water triggers ignored after a resume
     - 4
   * - ``i_release_idle`` ignored after entering RELEASE
     - 4
   * - Lock entry, ``o_split`` falling after the cores enter reset
     - 9
   * - First copy difference to non-code ``o_src_rsq``
     - 2

6.5 Counters
------------

The counters in the next table are kept in both copies and wrap at
2^32. They are reset only by block reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Output
     - Counts
   * - ``o_epoch_count``
     - commits
   * - ``o_close_count[c]``
     - closes started, by the cause of section 6.2
   * - ``o_stall_cycles``
     - cycles in which core 0 is held by the epoch machinery: every close
       and periodic self-test state outside RUN, and RUN cycles with a
       high-water flag set or an allowed non-idempotent access waiting for
       the release
   * - ``o_selftest_count``
     - self-tests started, in every sequence
   * - ``o_recovery_count``
     - recoveries started (RECOVERY_COUNT)
   * - ``o_fault_count``
     - recoveries since the count last cleared

The commits of a lock exit and a lock entry count as epochs and as clean
closes for the fault count. Neither mode change adds stall cycles or a
close cause.

The fault count adds one at every recovery and clears once
``i_clear_epochs`` commits have followed the last recovery. A recovery
that would make it reach ``i_fault_limit`` goes to FAILSTOP, and the count
then shows the limit. Such a recovery pulses no ``o_discard`` and is not
counted in ``o_recovery_count``, which steps with ``o_discard``.

6.6 Three cores
---------------

With ``CORES`` = 3 each copy holds a ``hwd_rsq_seq_core`` in a generate
block. With 2 the block is left out, its outputs are tied to 0 and every
output of the sequencer is as in sections 6.1 to 6.5. The core state of
each copy is given in the table below. All of it is compared between the
copies in the same way as the rest of the copy state, through its own
chunk flags into ``o_src_rsq``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Content
   * - ``mask_r``
     - core masked by a minority, until the end of REOPEN in the second half
       of its forward recovery or the first cycle of a recovery
   * - ``retired_r``
     - core retired, until block reset
   * - ``count_r[3]``
     - forward-recovery count per core
   * - ``clean_r[3]``, ``skip_r[3]``
     - commits since the last forward recovery of the core, and the flag
       that leaves out the commit of that forward recovery
   * - ``pending_r``, ``second_r``
     - forward recovery waiting to start, and second half under way
   * - ``resync_count_r``
     - forward recoveries started (RESYNC_COUNT)

The new ports of ``hwd_rsq`` are listed in the next table. With two cores
``i_minor`` is not read and every output is 0 (``TR_OK`` for the sources).

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_minor[2]``
     - in
     - 3 each
     - core named as a minority by comparator copy k, one-hot, into
       sequencer copy k
   * - ``o_mask_cmp[2]``
     - out
     - 3 each
     - masked or retired cores of sequencer copy k, to comparator copy k
   * - ``o_mask``
     - out
     - 3
     - masked or retired cores, OR of both copies, to the channel
   * - ``o_core_hold``
     - out
     - 3
     - retired cores held in reset, OR of both copies
   * - ``o_src_minor[3]``, ``o_src_retire[3]``
     - out
     - ``tr_t``
     - sources 24 to 26 (one cycle per minority taken) and 27 to 29 (level)
   * - ``o_fwd_count[3]``, ``o_resync_count``
     - out
     - 3 each, 32
     - CORE_STATUS counts and RESYNC_COUNT, from copy 0

A minority is taken when exactly one core is named, no core is set aside
and the sequencer is neither in split mode nor between a reset hold and the
resume of a start or a recovery. The name of the masked core is ignored. A
name given anywhere else, a second core named while one is set aside, or
any name during a mode change is taken as a no majority and joins the
recover request of the fault unit. The part of a lock exit before its
commit (HALT to CAPTURE with sequence ``SEQ_EXIT``) is the exception. A
minority taken there masks the core, and the exit's commit becomes the
close of a forward recovery. The exit flag (``exit_resync_r``) is set, the
second half runs from RESET to REOPEN as sequence ``SEQ_RESYNC``, and REOPEN
then clears the mask and goes on to RELEASE as ``SEQ_EXIT`` with the cores
still halted. A recovery or fail-stop clears the flag.

A minority that would bring the count of its core to ``i_fault_limit``
retires the core, sets the count to the limit and starts no sequence. The
retirement bit reaches ``o_core_hold`` one cycle after the name. A lock
entry whose ``i_split_src`` names a retired core takes the other core of
the pair as its source (``o_save_src``), because the retired core stays in
reset in split mode. Any other
minority adds one to the count, sets the mask and starts a forward
recovery (sequence ``SEQ_RESYNC``). The count clears once
``i_clear_epochs`` commits have followed, without the commit of the
forward recovery itself.

The forward recovery leaves RUN in the cycle after the minority and takes
the path RUN, HALT, QUIESCE, TEST, REOPEN, CAPTURE, COMMIT, RESET, HALT,
RESTORE, QUIESCE, TEST, REOPEN, RESUME, RUN. The first half is an epoch
close with no close count, and the second half is the reset hold and
restore of a start. A minority during an epoch close, before its commit,
turns the commit into the entry to the second half. A minority during a
periodic self-test waits in ``pending_r`` until the test returns to RUN.
A recover request in either half aborts the capture or the restore and
rolls back as in section 6.2, clearing the mask and keeping the count.
Every cycle of the forward recovery outside RUN counts in
``o_stall_cycles``.

The directed testbench ``tb_rsq`` drives ``hwd_rsq`` with ``CORES`` = 3 and
simple neighbour models. Its expected paths and values come from sections
11.4 to 11.6 of the interface specification and section 9.5 of the
triple-core architecture. The tests and their results in the simulator are
given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Checks
     - Result
   * - ``unit.rsq.forward``
     - minority of core 1: mask on both comparator copies, MINOR1, count 1,
       RESYNC_COUNT 1, the state path above, one commit, capture and
       restore, no discard, replay or abort, mask cleared at the resume,
       EPOCH_COUNT plus 1, close counts unchanged, a repeated name of the
       masked core ignored
     - pass
   * - ``unit.rsq.retire``
     - counts 1 and 2 with forward recoveries, retirement at a limit of 3
       with no sequence, RETIRE2, hold, a pair difference rolled back with
       the retirement kept, retirement cleared by block reset
     - pass
   * - ``unit.rsq.clear``
     - count cleared after two commits at a CLEAR_EPOCHS of 2, the forward
       recovery's own commit not counted
     - pass
   * - ``unit.rsq.no_majority``
     - recover request in the capture and in the restore of a forward
       recovery: rollback path, one discard and abort, no commit, mask
       cleared, count kept
     - pass
   * - ``unit.rsq.copies``
     - copies given different names: ``o_src_rsq`` raised within 4 cycles
     - pass
   * - ``unit.rsq.collide``
     - minority during a software close: the close keeps its count and
       becomes the first half (same state path, one commit), and a minority
       in the restore of a start taken as a no majority (one discard, no
       count)
     - pass

The proofs of ``dv/formal/rsq.sby`` and the simulation wrapper ``fv_rsq``
run on the 2-core build. The job ``dv/formal/rsq_tmr.sby`` proves the mask,
retirement and count invariants of the 3-core build.
