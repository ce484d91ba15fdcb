=============================================
Hawea-DCLS Formal Verification
=============================================

1. Proof Setup
==============

The formal proofs cover what simulation misses most easily: the fault count
that ends in fail-stop, the bound on a recovery, the agreement of the two
sequencer copies, and the latency and stickiness of the comparator and
fence. They run in SymbiYosys on Yosys with its built-in SystemVerilog
frontend. Each proof job in ``dv/formal`` is a ``.sby`` file with a small
wrapper module that instantiates the units unchanged, models their
neighbours with assumptions and holds the properties.

Every property is written twice in its wrapper. The proved form is a clocked
``assert property`` of a single expression, with the history it needs kept
in wrapper registers, because the frontend takes no sequence operators. The
same property is also written as a concurrent assertion with implications
and delays, inside a block that only the simulator reads (the ``FORMAL``
macro is not defined there), so that the wrapper runs in simulation as
well. Properties whose names start with ``h_``
are helper invariants. They are proved like the others and make the
properties inductive. Some of them name registers inside ``hwd_rsq_seq``,
its trigger instance ``u_trig`` and ``hwd_fence`` (``open0_r``, ``shut1_r``,
``failstop0_r`` and ``running1_r``), so they must follow any change to
those registers.

Every trace starts with one reset cycle, and reset stays released after it.
The skew is 1 in every job. The sequencer is built with 8-bit epoch timer,
self-test period and statistics counters to keep the state small. The
configuration inputs are free but static, and the fault limit and the number
of clean closes that clear the count are not fixed to their defaults. Mode
changes are not covered, because the split request is held low.

The proofs use the ``smtbmc`` engine with Yices, except the bounded commit
buffer tasks, which run faster on the ``abc bmc3`` engine, and the commit
buffer order and data tasks, the fence induction, the 3-core vote
inductions and the split port induction, which use Bitwuzla, and the coprocessor buffer proof, which
uses ``abc pdr`` (section 5.3).
The beat data task reached its 1,800 s timeout on ``abc bmc3`` at a load
average of 25 to 31, after about 240 s of processor time, and Bitwuzla
checked its 13 steps in 32.8 s. The address data task took 148 s of
processor time on ``abc bmc3`` and 71.8 s on Bitwuzla. Bitwuzla
closed the fence induction in 10.8 s of processor time against 48.0 s for
Yices, while Yices found the fence covers in 7.5 s against 15.7 s. A full proof is a k-induction at the
stated depth, or for ``abc pdr`` an inductive invariant that the engine
builds itself, and a bounded proof checks every trace up to the stated depth
from reset. Every sequencer, fence, vote and coprocessor buffer property has
a full proof. Of the
commit buffer properties, the two order properties have a full proof on a
smaller buffer and the others have bounded proofs (section 4). Cover tasks
show that the properties are not vacuous.

Each job reads the sources that its units need, taken from
``rtl/hwd_dcls.f`` and ``rtl/macros.f``. A unit added to a block, or a
register renamed that a wrapper binds to, must be added to the job's
``[files]`` section and its file list as well.

2. Sequencer
============

2.1 Neighbour Model
-------------------

The sequencer waits on its neighbours, so the recovery bound holds only for
neighbours that answer in time. The wrapper gives every answer only while it
is asked for, and at the latest at the bound in the following table. Before
the bound an answer may come at any cycle, and the halted, quiet and drained
levels may rise and fall freely. The capture done pulse, the close triggers,
the recovery request and the fail-stop input are free in every cycle.

.. list-table:: Neighbour bounds
   :header-rows: 1
   :widths: 25 20 55

   * - Input
     - Bound (cycles)
     - Condition
   * - ``i_halted``
     - 4
     - ``o_halt_req`` held that long
   * - ``i_quiet``
     - 4
     - ``o_quiesce`` held that long
   * - ``i_drained``
     - 8
     - ``o_drain`` held that long
   * - ``i_replay_done``
     - 8
     - after the ``o_replay`` pulse
   * - ``i_rest_done``
     - 8
     - after the ``o_rest_start`` pulse, unless ``o_abort`` ends the restore
   * - ``i_test_done``
     - 16
     - after the ``o_test_start`` pulse

2.2 Reference Model
-------------------

The wrapper keeps its own fault count. Every recovery request adds one and
clears the count of clean closes. Every commit while the count is not zero
adds a clean close, and the count clears when the clean closes reach
``i_clear_epochs``. A request that would bring the count to ``i_fault_limit``
is the limit stop, and a fail-stop input is the other stop. Nothing is
counted after a stop.

The recovery window opens with the ``o_discard`` pulse and closes with the
``o_resume`` pulse. A new recovery request reopens it. A fail-stop input or a
failed self-test inside the window voids the bound for that window.

2.3 Copy Faults
---------------

The ``cut`` task replaces every output port of ``u_seq1`` by a free value in
every cycle, which covers any fault of one copy. The combined outputs are
then checked against copy 0 and the reference model. The ``full`` task keeps
both copies and proves that they never differ. The ``bound`` and ``cover``
tasks tie copy 1 to copy 0, which that proof allows, to halve the state.

2.4 Results
-----------

The sequencer properties, their tasks and their results are listed in the
following table. All run in ``rsq.sby``.

.. list-table:: Sequencer properties
   :header-rows: 1
   :widths: 24 46 10 10 10

   * - Property
     - Statement
     - Task
     - Proof
     - Result
   * - ``p_count_model``
     - ``o_fault_count`` equals the model count
     - cut, full
     - full, 12
     - pass
   * - ``p_limit_failstop``
     - after the limit stop ``o_failstop_req`` is non-code
     - cut, full
     - full, 12
     - pass
   * - ``p_stop_no_release``
     - after either stop the core resets stay asserted and no resume is
       given
     - cut, full
     - full, 12
     - pass
   * - ``p_stop_fence_shut``
     - after either stop the two reopen outputs are never both set
     - cut, full
     - full, 12
     - pass
   * - ``p_release_both``
     - ``o_core_rst_n`` is released only while both copies release their own
       ``o_core_rst_n``
     - cut, full
     - full, 12
     - pass
   * - ``p_commit_after_capture``
     - ``o_commit`` follows ``i_cap_done`` in the previous cycle
     - cut, full
     - full, 12
     - pass
   * - ``p_differ_alarm``
     - two cycles after any copy output differs, ``o_src_rsq`` is non-code
     - cut, full
     - full, 12
     - pass
   * - ``p_no_early_failstop``
     - ``o_failstop_req`` is code until the limit stop
     - full
     - full, 12
     - pass
   * - ``p_commit_opened``
     - ``o_commit`` falls inside a capture opened by ``o_cap_start``
     - full
     - full, 12
     - pass
   * - ``p_copies_agree``
     - healthy copies never differ and ``o_src_rsq`` stays code
     - full
     - full, 12
     - pass
   * - ``p_recover_bound``
     - ``o_resume`` comes at most 67 cycles after ``o_discard``
     - bound
     - full, 75
     - pass

With the default limit of 4, the fourth recovery request before the count
clears therefore gives fail-stop, and no core reset is released after it,
even with one copy faulty. The recovery bound of 67 cycles is the sum of the
16-cycle reset hold, the 16-cycle halt settle, the restore, quiesce and
self-test bounds of section 2.1, and seven cycles of state changes and
reopen. Replay and drain are hidden behind the reset hold as long as they
answer within it. The cover ``c_recover_slow`` reaches a recovery of
exactly 67 cycles, which shows the bound tight for these neighbours. With
other bounds the parameters of ``fv_rsq`` are changed, and the induction
depth must stay above the new bound.

The job ``rsq_tmr.sby`` proves the core state of the 3-core sequencer on the
wrapper ``fv_rsq_tmr``, which builds ``hwd_rsq`` with ``CORES`` = 3 and
leaves every input free except a static ``i_fault_limit``. Both comparator
copies are given the same name, and each property is stated for each
sequencer copy. Both copies run, and the helper invariant
``h_copies_equal`` states that every register of the two copies, including
those of ``hwd_rsq_seq_core``, is equal and that the copy compare pipeline
is clear. ``h_codes`` excludes the unused state and sequence codes, for
which the two copies' case statements may decode differently. The
properties are listed in the table below.

.. list-table:: Sequencer properties with three cores
   :header-rows: 1
   :widths: 24 56 10 10

   * - Property
     - Statement
     - Proof
     - Result
   * - ``p_one_aside``
     - at most one core is masked or retired
     - full, 8
     - pass
   * - ``p_comparator_mask``
     - ``o_mask_cmp[k]`` is the mask OR the retirement of copy k
     - full, 8
     - pass
   * - ``p_retired_kept``
     - a retired core stays retired until block reset
     - full, 8
     - pass
   * - ``p_count_bounded``
     - every forward-recovery count stays at or below ``i_fault_limit``
     - full, 8
     - pass
   * - ``p_close_cause``
     - no close is counted with the cause RESYNC
     - full, 8
     - pass
   * - ``p_aside_named``
     - a core is masked or retired only in the cycle after ``i_minor``
       named it
     - full, 8
     - pass
   * - ``p_copies_mask``, ``p_copies_retired``, ``p_copies_count``
     - the masks, the retirements and the three forward-recovery counts of
       the two copies never differ
     - full, 8
     - pass
   * - ``p_copies_agree``
     - no copy output or core state differs and ``o_src_rsq`` stays code
     - full, 8
     - pass

2.5 Forward Recovery
--------------------

The job ``rsq_fwd.sby`` proves the bound of a forward recovery on the
wrapper ``fv_rsq_fwd``, which builds one ``hwd_rsq_seq`` copy with
``CORES`` = 3. ``p_copies_agree`` allows one copy to stand for both. The
minority input is free, the split request, the capture failure and the
checkpoint stop are held low, and the configuration is static. A failed
capture inside a forward recovery is therefore not covered. The neighbours answer within the bounds of the
table below, taken from interface specification section 11.4 for the
capture, the restore and the 38-step self-test. Every other input is free.

.. list-table:: Neighbour bounds of the forward recovery
   :header-rows: 1
   :widths: 25 20 55

   * - Input
     - Bound (cycles)
     - Condition
   * - ``i_halted``
     - 4
     - ``o_halt_req`` held that long
   * - ``i_quiet``
     - 4
     - ``o_quiesce`` held that long
   * - ``i_test_done``
     - 38
     - after the ``o_test_start`` pulse
   * - ``i_cap_done``
     - 261
     - after the ``o_cap_start`` pulse, a step of 262 cycles
   * - ``i_rest_done``
     - 261
     - after the ``o_rest_start`` pulse, a step of 262 cycles

The window opens in the first cycle in which ``o_resync_due`` is high,
one cycle after the sequencer takes the minority, and closes with the
``o_resume`` pulse. A rollback, a fail-stop or a failed self-test inside it
voids the bound, because the recovery of section 5.7 of the interface
specification takes over. ``p_fwd_bound`` states that the resume comes at
most 715 cycles after the window opens. The longest window starts one
cycle into the quiesce step of a periodic self-test, which runs to its
end before the forward recovery starts. From ``ST_RUN`` the bound is 669
cycles. The window opens 4 cycles after the mismatching vector reaches
the comparator, so the whole stays well within the 1,500-cycle target of
interface specification section 11.11. The cores' halt is
bounded at 4 cycles here, so the wait for transfers accepted before the
halt, which the target leaves out, is not part of the figure.

The proof is a k-induction at depth 4. The helper invariant ``h_remain``
bounds the window age plus the most cycles still to come, which the
wrapper computes from the state, the sequence kind, the second-half flag
and the cycle within the step. The steps are counted by the sequencer's
``wait_cnt_r``, and the capture, the restore and the 38-cycle self-test,
which outlast that 5-bit counter, by the waits of the neighbour model. ``h_steps`` lists the states
that each sequence passes through, ``h_pending`` keeps the minority
pending until the first half starts, and the other helpers tie each
neighbour wait to the step that started it. The last cycle of each step
and the cycles after it are computed from the parameters, so other
neighbour bounds need only new parameter values. With the bound one cycle
lower, ``h_remain`` fails in the induction step, so the computed figure is
the one that the invariant needs.

The job has no cover task. A completed forward recovery lies more than
100 steps from reset, and Yices had not decided the cover at step 140
after 58 s of processor time, more than the other 3-core tasks take
together. The simulation testbench of section 10
fails unless forward recoveries run to their resume, and the bound itself
is not shown tight by any trace.

2.6 Covers
----------

Each sequencer cover runs in its own task. The deep covers are checked at
one step only, the step where their trace was found, and the steps before
it are unrolled without a check (the ``skip`` option). This shows the cover
reached, but not that it cannot be reached sooner, which took most of the
time when every step was checked. The covers and their steps are listed in
the following table.

.. list-table:: Sequencer covers
   :header-rows: 1
   :widths: 24 18 10 22 26

   * - Cover
     - Task
     - Depth
     - Steps checked
     - Result
   * - ``c_copies_differ``
     - cut_differ
     - 3
     - every step
     - reached at step 2
   * - ``c_limit_failstop``
     - cut_limit
     - 61
     - step 60
     - reached at step 60
   * - ``c_limit_failstop``
     - cover_limit
     - 61
     - step 60
     - reached at step 60
   * - ``c_recover_done``
     - cover_done
     - 47
     - step 46
     - reached at step 46
   * - ``c_recover_slow``
     - cover_slow
     - 71
     - step 70
     - reached at step 70

Step 46 is the earliest step for ``c_recover_done``, because a trial run
that checked every step found no trace before it. The earliest steps of the
other deep covers were not searched.

3. Comparator and Fence
=======================

3.1 Two Cores
-------------

The ``fence.sby`` job drives two free 380-bit output vectors, core 0's
through the skew line (``hwd_chan_skew``, skew 1) and core 1's directly, into
``hwd_cmp`` and ``hwd_fence``. The self-test start, the self-test window,
both reopens, both fail-stop inputs and the recover close are free. A
mismatch counts at the cycle t where the comparator reads live vectors that
differ, that is, while no self-test runs.

The comparator's self-test drives fence terms of its own, and the wrapper
joins them to the free inputs as the top level does. Each reopen and
fail-stop term of the fence is the free input or the self-test term, the
close is the free close or the self-test close, and the self-test fail-stop
flag and failed-test output go straight to the fence. The properties speak
of the free inputs only, so a self-test fail-stop step is not a fail-stop.

The fence does not latch a fail-stop in a self-test fail-stop step, and it
closes and blocks admission from the raw inputs in that cycle instead. The
fault unit holds its fail-stop outputs once set, so the wrapper assumes the
same, and the fence latches such a fail-stop one cycle later. The helper
invariants ``h_failstop_kept`` and ``h_failstop_held`` state this.

The comparator and fence properties and their results are listed in the
following table.

.. list-table:: Comparator and fence properties
   :header-rows: 1
   :widths: 24 46 10 10 10

   * - Property
     - Statement
     - Task
     - Proof
     - Result
   * - ``p_input_alarm``
     - a mismatch at the comparator inputs at t makes both alarms non-code
       at t+3
     - prove
     - full, 8
     - pass
   * - ``p_input_admit``
     - the same mismatch makes ``o_admit`` low for both copies at t+3
     - prove
     - full, 8
     - pass
   * - ``p_input_closed``
     - both fence copies are closed at t+4
     - prove
     - full, 8
     - pass
   * - ``p_core_admit``
     - a core 0 output at t that differs from core 1's output at t+1 makes
       ``o_admit`` low for both copies at t+4, which is S+3
     - prove
     - full, 8
     - pass
   * - ``p_reopen_only``, ``p_reopen_only1``
     - a closed copy opens only after a cycle with both reopen terms (free
       or from the self-test), both alarms code, no fail-stop term and no
       earlier fail-stop input
     - prove
     - full, 8
     - pass
   * - ``p_failstop_shut``
     - from a fail-stop input on, ``o_admit`` is low for both copies
     - prove
     - full, 8
     - pass
   * - ``p_failstop_closed``
     - from the cycle after a fail-stop input on, both copies are closed
     - prove
     - full, 8
     - pass
   * - ``p_admit_code``
     - admission needs both alarms code and follows the copy state
     - prove
     - full, 8
     - pass

Together with ``p_reopen_only`` the closure at t+4 holds until a reopen, and
the fence never reopens while an alarm is non-code or fail-stop is set.

3.2 Three Cores
---------------

The ``vote.sby`` job builds ``hwd_cmp`` with ``CORES`` = 3, ``hwd_fence``
and one ``hwd_chan_vote`` instance in the wrapper ``fv_vote``. Three free
380-bit vectors drive the comparator and the majority at skew 0, as the
channel drives them. The forward pipeline holds the vector of cycle t
until its verdict at t+3, so the wrapper keeps what it needs of cycle t in
registers and compares with the admission at t+3. A transfer is admitted
when ``o_admit`` is high for both fence copies, as ``hwd_chan_stage``
takes it.

The masks come from a model of the two sequencer copies. A copy sets
aside only the core that its own comparator copy named in ``o_minor``, and
only while it holds no other, and it may clear its mask in any cycle. This
is what ``p_aside_named`` and ``p_one_aside`` prove of ``hwd_rsq``. The
comparator's self-test is held off, because it closes the fence by design
and runs only while the cores are quiesced (interface specification
section 5.2). The 3-core self-test is covered by the unit tests of the
comparator (``unit.cmp.tmr_selftest_pass`` among them), not by a proof.

The ``one_free`` task leaves one core's vector free and holds the other
two equal. The free core is chosen by a free input that stays constant
over the trace, so the task covers each of the three. The fence gets no
recover request and no fail-stop, and the reopen inputs are free. The
``two_free`` task leaves all three vectors free, which is the same as two
free cores, and the recover request, the fail-stop inputs and the
reopens are free as well. The properties and their results are listed in
the following table.

.. list-table:: Voting and admission properties
   :header-rows: 1
   :widths: 24 46 10 10 10

   * - Property
     - Statement
     - Task
     - Proof
     - Result
   * - ``p_value_admit``
     - a transfer of cycle t admitted at t+3 carries the common value of
       the two other cores
     - one_free
     - full, 4
     - pass
   * - ``p_minor_free``
     - only the free core is named in ``o_minor`` or masked
     - one_free
     - full, 4
     - pass
   * - ``p_alarm_code``
     - both alarm words stay code
     - one_free
     - full, 4
     - pass
   * - ``p_open_kept``
     - an open fence copy stays open
     - one_free
     - full, 4
     - pass
   * - ``p_admit_open``
     - ``o_admit`` of each copy follows its open state
     - one_free
     - full, 4
     - pass
   * - ``p_pins_toggle``
     - each fail-safe pin toggles in every cycle after its copy was open
     - one_free
     - full, 4
     - pass
   * - ``p_pair_admit``
     - a transfer of cycle t admitted at t+3 has a majority equal to the
       whole vectors of at least two cores
     - two_free
     - full, 4
     - pass
   * - ``p_aside_admit``
     - with core M set aside by either copy at t+2, a transfer of cycle t
       is admitted at t+3 only if the two other cores agreed
     - two_free
     - full, 4
     - pass

The helper invariants ``h_test_idle``, ``h_vote_live``, ``h_fence_copies``,
``h_fence_stop``, ``h_mask_single`` and, in the one_free task,
``h_fence_running`` state that the self-test stays idle, that no test load
with its test mask or flip is in the verdict pipeline, that the fence
copies agree, that neither is stopped without a fail-stop input and that
each mask names one core at most. The job reads the sources with
``--no-implicit-memories``, because the frontend refuses a reference into
an unpacked array of a unit (``recover_stop_r``) that it has taken for a
memory.

The two_free environment holds every trace of the one_free one, so the
pair and set-aside properties are proved in the two_free task alone.

The job has no cover task. A trial cover of an admission with a core set
aside and two cores that differ was reached at step 6, in 44.6 s of
processor time with Bitwuzla (Yices had not found it after 54 s), which
was more than the job could add to ``make formal``. The simulation
testbench of section 10 fails unless that case and the admission of a
minority are reached.

4. Commit Buffer
================

4.1 Model
---------

The ``cbuf.sby`` job builds ``hwd_cbuf`` with 4 descriptors and a 16-beat
ring through its size parameters, and the wrapper ``fv_cbuf`` binds to its
ports. The channel side forwards write bursts of one or two 8-byte beats,
each burst whole before the next address, within the channel credits and
with correct parity and check bits. There is no limit on the number of
bursts in a trace, so the descriptor and ring pointers wrap. Reads, drain
and fail-stop are held off, the fence stays open and every write is
buffered (``ni`` is low).

The block is built with its descriptor check-bit decoder
(``hwd_cbuf_desc_dec``), its merge unit (``hwd_cbuf_merge``) and the RAM
wrapper. At this size the wrapper keeps the ring in flops, so the macro
models in the file list are read but not used. The ring read address is
registered, which adds a cycle to every release path.

The epoch commits only with every burst whole and the ingress queues empty.
Nothing is forwarded in the cycle of a discard or while the buffer flushes
its queues. The wrapper derives both conditions from its own credit counts,
because the credits of an ingress queue are out exactly while its transfers
are queued, and it follows the flush in ``flushing_r``. The system port
gives every ready within two cycles and answers writes whose address and
last beat were both taken, oldest first, with a B within two cycles.

Without reads and non-idempotent writes the read path (``u_read``) and the
non-idempotent path (``u_ni``) stay at rest. The ``idle`` task checks this
on the whole block as ``h_side_idle``. The order, data and cover tasks cut
both paths out at their output ports and assume the same rest values, which
keeps the proof small. The bound task runs on the whole block. The condition
names the nets of ``hwd_cbuf`` that connect the two paths to the write path
(``pinned``, ``free_block``, ``merge_req``, ``read_ar_pop``, ``read_credit``
and ``ni_*``), so it must follow any change to them.

The order task differs from the others in two ways. It builds the block with
2 descriptors and a 4-beat ring, and it reads ``fv_secded_pass.sv`` in place
of ``hwd_secded_dec.sv``. Section 4.5 gives the reasons that both stand for
the full block.

4.2 Reference Model
-------------------

Beats and addresses wait in arrival order, and the committed ones are
always ahead of those held in the open epoch, because a commit releases the
whole epoch and a discard drops it. The wrapper therefore keeps only four
counts: the committed and the held beats and addresses. A beat or address
that leaves the system port takes one from the committed count.

The data is abstracted to one tracked beat and one tracked address. The
inputs ``i_track_w`` and ``i_track_aw`` are free, and the first ingress beat
and address taken while they are high are recorded with the number of
transfers ahead of them. That number falls with every transfer that leaves,
and the tracked transfer must be the one that leaves when it reaches zero.
Because the choice is free, the proof covers every beat and every address.
Tracking ends when the transfer leaves or is discarded, and a later
transfer can then be chosen.

4.3 Helper Invariants
---------------------

The order properties are proved by induction, so the wrapper states how its
counts sit in the buffer. Bursts are counted between the descriptor
pointers of ``hwd_cbuf_write`` (head, send, rel, fill and tail), beats
through the lengths of those bursts and through the queues of the release
engine. The invariants name registers inside ``hwd_cbuf``,
``hwd_cbuf_write``, ``hwd_cbuf_release`` and ``hwd_cbuf_fifo``, so they must
follow any change to them. They are listed in the following table.

.. list-table:: Commit buffer helper invariants
   :header-rows: 1
   :widths: 20 80

   * - Invariant
     - Statement
   * - ``h_queues``
     - the wrapper's credit counts match the ingress queue counts, the AR
       queue is empty, each queue's write pointer is its read pointer plus
       its count, the two ring read stages and the port FIFO hold at most 4
       beats, every burst held anywhere has one or two beats, and the
       one-hot copies of the queue read pointers, the B and send pointers
       and the head mask match their pointers
   * - ``h_flush``
     - the wrapper's flush flag equals the buffer's, and during a flush the
       open epoch holds no burst, no beat and no owed beat
   * - ``h_pointers``
     - the descriptor and beat pointers are in ring order within the buffer
       size, and the beats from the head to rel and from rel to tail equal
       the lengths of the bursts in the same ranges
   * - ``h_held``
     - outside a flush, the held counts equal the queued transfers plus the
       bursts and beats of the open epoch in the buffer
   * - ``h_committed``
     - the committed address count equals the descriptors from send to rel
       plus the candidate and address registers, and the committed beat count
       equals the beats of those bursts plus the issued bursts, the burst in
       the read, the two read stages and the port FIFO
   * - ``h_filling``
     - outside a flush, the beats still due equal the queued and owed beats,
       the filling burst is not complete, and every queued beat carries the
       last flag of its place in the sequence of open and queued bursts

4.4 Results
-----------

The commit buffer properties, their tasks and their results are listed in
the following table. All run in ``cbuf.sby``.

.. list-table:: Commit buffer properties
   :header-rows: 1
   :widths: 24 46 10 10 10

   * - Property
     - Statement
     - Task
     - Proof
     - Result
   * - ``p_w_committed``
     - a system write beat leaves only while a committed beat waits
     - order
     - full, 2
     - pass
   * - ``p_aw_committed``
     - a system write address leaves only while a committed address waits
     - order
     - full, 2
     - pass
   * - ``h_queues``, ``h_flush``, ``h_pointers``, ``h_held``,
       ``h_committed``, ``h_filling``
     - section 4.3
     - order
     - full, 2
     - pass
   * - ``p_w_data``
     - the tracked beat leaves in its place with its data, strobes and last
       flag, and only once committed
     - data_w
     - bounded, 13
     - pass
   * - ``p_aw_data``
     - the tracked address leaves in its place, unchanged, and only once
       committed
     - data_aw
     - bounded, 15
     - pass
   * - ``p_release_bound``
     - the oldest committed beat and address each leave within 16 cycles
     - bound
     - bounded, 30
     - pass
   * - ``h_side_idle``
     - the read and non-idempotent paths stay at rest
     - idle
     - bounded, 18
     - pass

Together the first four say that every released beat and address was
committed, so it was compared, and that each leaves once and in arrival
order with its own contents. The release bound adds that the oldest
committed transfer is never held longer than 16 cycles, so none is lost,
and with at most 8 beats and 4 addresses in the buffer a committed beat
then leaves within 8 times 16 cycles of its commit. A bounded check can
fail the release bound only once the oldest committed transfer has waited
17 cycles, so at depth 30 it checks the waits that start by step 12.

The order task is a full proof of the buffer with 2 descriptors and a
4-beat ring, and it holds only while the read and non-idempotent paths stay
at rest, which the idle task checks to depth 18. A copy of
``hwd_cbuf_write`` whose release candidate may run past ``rel_r`` into the
open epoch ends the task without a pass, because ``h_pointers`` fails the
induction step.

4.5 Reduced Size and Decoder Model
----------------------------------

The order task builds ``hwd_cbuf`` with 2 descriptors and a 4-beat ring.
The ingress queues (8 addresses, 16 beats), the issue queue and slot table
of the release engine (8 each) and its port FIFO (4 beats) are sized from
the package and keep their full size. The pointers are modular at every
size, and the invariants are written for any size, so a smaller buffer
reaches pointer wrap, a full descriptor table and a full ring in fewer steps
through the same logic. With 2 descriptors the buffer never holds more than
2 bursts, so states in which 3 or more bursts are issued and unanswered, or
wait on each other for overlap, are not reached. Those states change when a
burst leaves, not which transfer leaves or whether it was committed, and the
simulation testbench checks the invariants with 4 descriptors (section 10).
The same induction at 4 descriptors and a 16-beat ring had not finished its
induction step after 15 minutes on a loaded machine and was stopped.

The order task replaces ``hwd_secded_dec`` with ``fv_secded_pass``, which
passes its data through and raises no error flag. The proofs inject no
faults. Every descriptor word is written from the encoder in
``hwd_cbuf_write``, and every beat carries the check bits of its data, so
every word that reaches a decoder is a code word with the address input
that encoded it. The ``secded.sby`` job proves ``p_code_word``, which states
that the decoder returns such a word unchanged with both error flags low
for every data and address value, at the three widths of the folded
address input that the commit buffer instances use (``ADDR_W`` of 1 for the
descriptor words, 2 for the read path's response and 8 for the strobes of a
beat). The data, bound, idle and cover tasks keep the real decoder,
so they also check that the decoders are wired to matching encoders.

4.6 Depth
---------

A bounded proof covers a path only if the path fits in its depth. A single
two-beat burst whose address is taken at step 1, right after the reset
step, is committed at step 5 at the earliest, has its address on the
system port at step 8 and its beats at steps 12 and 13. With the two-cycle
stalls that the system port may add to the address and to the beats, the
last beat leaves at step 17, so that path needs a depth of 18. The cover
task confirms the earliest steps (step 8 for an address and step 12 for a
one-beat burst).

The depth that each task reaches and the paths that it covers are listed
in the following table.

.. list-table:: Commit buffer depths
   :header-rows: 1
   :widths: 14 10 76

   * - Task
     - Depth
     - Paths covered
   * - idle
     - 18
     - justifies the cut of the order, data and cover tasks to depth 18
   * - order
     - full
     - every path, on the smaller buffer of section 4.5
   * - data_w
     - 13
     - the first beat of a single burst without stalls (released at step
       12). Not the later beats, and not the single burst with any stall
       (depth 18). Depth 16 took 552 s before the overlap-check mask was
       registered, and afterwards step 12 alone took 510 s on an idle
       machine, so the task was cut to 13 to stay within its limit.
   * - data_aw
     - 15
     - the address of a single burst, with every system port stall
   * - bound
     - 30
     - waits of the oldest committed beat or address that start by step 12
   * - cover
     - 13
     - the earliest tracked address, beat and beat after a discard

A burst that waits behind older bursts is covered only by the order task,
and there behind one older burst at most, because the smaller buffer holds
two. Behind three older overlapping bursts under other IDs it also waits
for their B responses, about 12 cycles each, which puts its release near
step 50, and no bounded task reaches it. The data properties need invariants
that place the tracked transfer in the queues, the descriptor table, the
ring and the release pipeline, and the release bound needs invariants on
the wait of every queued burst. Neither set has been written.

The ``abc pdr`` engine did not converge on the order task with 2 or 4
descriptors, with or without the decoder model, in runs of 6 to 11 minutes.
Bounded checks with 4 descriptors, an 8-beat ring and the decoder model got
no deeper than those of the table. The order task reached step 18 in 120
seconds, and the beat data task, also with a zero in every untracked beat,
stayed at step 12 for several minutes.

The data tasks stop short of depth 18 because each further step about
doubles their run time. The single data task at depth 17 timed out at 600
seconds after step 14, and at depth 18 the beat task had not passed step
15 and the address task step 14 after about four minutes.

5. Coprocessor Buffer
=====================

5.1 Model
---------

The ``cop.sby`` job builds one ``hwd_cop_buf`` with a 2-bit payload in the
wrapper ``fv_cop``. Each direction of each core's coprocessor port passes
through such a buffer (interface specification section 12.2). The wrapper
binds to the ports alone and names no register of the buffer, so it needs no
change when the inside of the block changes. The ports are listed in the
following table.

.. list-table:: Ports of the coprocessor buffer
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Dir
     - Function
   * - ``i_rst_n``, ``i_flush``
     - in
     - synchronous reset and flush, each of which empties the buffer
   * - ``i_take_allow``
     - in
     - the input side is open
   * - ``i_valid``, ``i_data``, ``o_ready``
     - in, in, out
     - input handshake and payload
   * - ``i_give_allow``
     - in
     - the output side is open
   * - ``o_valid``, ``o_data``, ``i_ready``
     - out, out, in
     - output handshake and payload

Every input is free in every cycle, reset included after the first cycle.
The wrapper assumes no handshake protocol at either side, so a valid may
fall without a handshake and the payload may change under it. An entry is
taken in a cycle with ``i_valid`` and ``o_ready`` high and given in a cycle
with ``o_valid`` and ``i_ready`` high. The wrapper counts the entries held
from these handshakes, and a reset or flush clears the count in the next
cycle. An entry taken in the cycle of a flush is dropped with the others.

Order and data are followed through one symbol. ``i_symbol`` is a free
payload value that stays constant over the trace, and the wrapper assumes
that it is taken at most once after each reset. When it is taken, the
wrapper records the number of entries ahead of it, which falls with every
entry given. The buffer never reads its payload, so with the symbol and the
cycle in which it is taken both free, the properties on the symbol hold for
every entry of every trace.

5.2 Results
-----------

The properties and their results are listed in the following table. All run
in the ``prove`` task of ``cop.sby``.

.. list-table:: Coprocessor buffer properties
   :header-rows: 1
   :widths: 22 58 10 10

   * - Property
     - Statement
     - Proof
     - Result
   * - ``p_order``
     - an entry given carries the symbol exactly when the symbol is held and
       no entry is ahead of it
     - full
     - pass
   * - ``p_take_closed``
     - ``o_ready`` is low while ``i_take_allow`` is low
     - full
     - pass
   * - ``p_take_full``
     - ``o_ready`` is low while two entries are held
     - full
     - pass
   * - ``p_give_closed``
     - ``o_valid`` is low while ``i_give_allow`` is low, except for an
       entry that was presented without a handshake in the cycle before
     - full
     - pass
   * - ``p_give_held``
     - ``o_valid`` is low while no entry is held
     - full
     - pass
   * - ``p_hold``
     - a valid presented without a handshake, reset or flush is high again
       in the next cycle with the same payload, unless a flush or reset
       falls in that cycle, whatever ``i_give_allow`` does
     - full
     - pass
   * - ``p_zero``
     - ``o_data`` is 0 while ``o_valid`` is low
     - full
     - pass
   * - ``p_empty``
     - in the cycle after a reset or flush ``o_valid`` is low and
       ``o_ready`` equals ``i_take_allow``
     - full
     - pass
   * - ``p_ready_room``
     - ``o_ready`` is high while ``i_take_allow`` is high and fewer than two
       entries are held
     - full
     - pass
   * - ``p_valid_held``
     - ``o_valid`` is high while ``i_give_allow`` is high and an entry is
       held
     - full
     - pass
   * - ``p_pass``
     - after a cycle with a handshake at both sides and no reset or flush,
       ``o_ready`` and ``o_valid`` are both high while both sides are open
     - full
     - pass

With ``p_order``, an entry is given once, in the order taken, with its own
payload, and none is given after a flush dropped it. ``p_give_held`` adds
that nothing is given that was not taken. Together the gating and room
properties fix ``o_ready`` to ``i_take_allow`` with fewer than two entries
held, and ``o_valid`` to ``i_give_allow`` with an entry held, apart from an
entry that stays presented after the output side closed. Neither names
an input of the other side, so an entry taken in cycle t is presented in
cycle t + 1 at the earliest, and in exactly that cycle when the output side
is open. An entry held while the output side is closed is presented as
soon as the side opens.

5.3 Proof and Covers
--------------------

The ``prove`` task runs on the ``abc pdr`` engine, which builds an
inductive invariant itself and proves the properties for traces of any
length. It converged at frame 7 and proved each property by frame 5. A
k-induction on the ports alone does not close at any depth, because with
both allows low the ports show nothing of the buffer's state for as many
cycles as the depth. The ``smtbmc`` engine failed the induction step at
depth 4 and 8 with Yices and Bitwuzla and at depth 20 with Yices. Helper
invariants on the buffer's count and pointers would close it, but they
would tie the wrapper to the inside of the block.

The ``cover`` task runs ``smtbmc`` with Yices to depth 8. Yices,
Bitwuzla and Boolector each took under 1 s of processor time. The covers
are listed in the following table.

.. list-table:: Coprocessor buffer covers
   :header-rows: 1
   :widths: 22 58 20

   * - Cover
     - Trace
     - Result
   * - ``c_full``
     - two entries held with the input side open
     - reached at step 4
   * - ``c_back_to_back``
     - a handshake at both sides in two cycles in a row
     - reached at step 4
   * - ``c_full_pass``
     - a full buffer gives an entry, and in the next cycle takes one and
       gives one
     - reached at step 5
   * - ``c_symbol_behind``
     - the symbol is given after an older entry that was held with it
     - reached at step 5

A take and a give in the same cycle while two entries are held cannot
happen, because the ready of a full buffer is low (``p_take_full``), so no
cover asks for it. The nearest case is ``c_full_pass``, in which a full
buffer gives an entry and then takes and gives one in the next cycle.

6. Split Ports
==============

6.1 Model
---------

The ``split.sby`` job builds ``hwd_split`` in the wrapper ``fv_split`` at
the widths of ``hwd_pkg``, because the unit has no size parameters. Both
system ports are checked, and the mode may change between lock and split
mode. Every trace starts with one reset cycle. The inputs follow the rules
in the following table, which are those that ``hwd_dcls`` and the cores
give.

.. list-table:: Split unit inputs
   :header-rows: 1
   :widths: 22 78

   * - Input
     - Rule
   * - ``i_failstop``
     - equals ``i_failstop_next`` of the cycle before, is low in the first
       cycle after reset and is high only with ``i_failstop_next``, so it
       stays set until reset (``a_failstop_next`` and ``a_failstop_sticky``
       of ``hwd_fcu``).
   * - ``i_split``
     - low in the first cycle after reset. It changes only in a cycle with
       ``o_idle`` high and no commit buffer valid, and it falls only after
       a cycle with no split-mode valid (``a_switch_idle`` and
       ``a_entry_no_request``).
   * - ``i_split_req[N]``
     - zero in lock mode, as ``hwd_chan`` drives it. An AW admitted from a
       core has an AWLEN below 16, and a W beat admitted from a core has
       WLAST exactly on the last beat of its burst, in AW order.
   * - ``i_cbuf_req``
     - no valid in split mode. In lock mode a W beat has zero strobes in
       the cycle after a fail-stop cycle in which no beat was stalled on
       port 0, which is the commit buffer's own strobe cut.
   * - ``i_sys_rsp[N]``
     - BVALID and RVALID stay high until their handshake. The readies and
       every payload are free.

Apart from these rules the cores' valids and payloads are free. A core is
reset in fail-stop and at lock entry, and it then drops a request without
its handshake, so the wrapper does not assume the AXI4 hold rule at the
core side. No property needs it. Because of the rule on ``i_cbuf_req``, the
lock-mode half of ``p_failstop_strobes_cut`` on port 0 is assumed here and
not proved.

6.2 Reference Model
-------------------

For each port the wrapper keeps a queue of burst lengths with 16 entries.
An AW handshake at the core side (``i_split_req[N].aw_valid`` with
``o_split_rsp[N].aw_ready``) adds its AWLEN. A W handshake on the system
port in split mode counts a beat of the oldest burst, and the beat that
reaches its length ends the burst and removes it from the queue. The core
side walks the same queue with a burst pointer and a beat count of its own,
and these give the WLAST that a core must present. The port holds at most 8
owed bursts and 2 beats in its W slice, so the queue never holds more than
10 bursts.

The wrapper also counts the AWs admitted and not yet handshaken on the
system port, and the fail-stop cycles in which AWREADY, WREADY and ARREADY
of the port are all high.

6.3 Results
-----------

The split port properties and their results are listed in the following
table. All run in the prove task, for each port. The first eight restate
the assertions at the end of ``hwd_split`` that carry the same name with
``a_`` in place of ``p_``.

.. list-table:: Split port properties
   :header-rows: 1
   :widths: 26 54 10 10

   * - Property
     - Statement
     - Proof
     - Result
   * - ``p_failstop_admits_nothing``
     - while ``i_failstop`` or ``i_failstop_next`` is high, no AW, AR or
       core W beat is admitted
     - full, 2
     - pass
   * - ``p_failstop_no_new_address``
     - in fail-stop no AW or AR valid rises at the output of its slice
     - full, 2
     - pass
   * - ``p_failstop_zero_strobes``
     - every W beat admitted in fail-stop has zero strobes
     - full, 2
     - pass
   * - ``p_failstop_strobes_cut``
     - in the cycle after a fail-stop cycle with no stalled W beat, a W
       beat on the system port has zero strobes
     - full, 2
     - pass
   * - ``p_failstop_no_second_read``
     - in split mode no AR valid follows an AR handshake made in fail-stop
     - full, 2
     - pass
   * - ``p_w_after_aw``
     - a W beat is admitted only while a burst is owed beats
     - full, 2
     - pass
   * - ``p_owed_no_overflow``
     - the owed queue never overflows
     - full, 2
     - pass
   * - ``p_w_last_at_length``
     - an admitted W beat has WLAST exactly when its beat count equals the
       AWLEN of the oldest owed burst
     - full, 2
     - pass
   * - ``p_w_owed``
     - a W beat leaves on the system port only while the model holds a
       burst
     - full, 2
     - pass
   * - ``p_w_last``
     - a W beat on the system port has WLAST exactly when it is the last
       beat of the model's oldest burst
     - full, 2
     - pass
   * - ``p_aw_owed``
     - an AW leaves on the system port only while an admitted AW has not
       been sent
     - full, 2
     - pass
   * - ``p_drain``
     - after 130 fail-stop cycles with the three request readies of the
       port high, the model holds no burst and no unsent AW, and the port
       presents no AW, W or AR valid
     - full, 2
     - pass

Together ``p_w_owed`` and ``p_w_last`` state that the beats of the admitted
AWs leave in AW order, with WLAST on beat AWLEN + 1 of each burst and on no
other beat, in fail-stop as well. ``p_drain`` adds that in fail-stop every
owed beat and every admitted AW leaves, so with ``p_aw_owed`` each admitted
AW leaves exactly once and each of its bursts gets exactly AWLEN + 1 beats.
The bound of 130 cycles is the 2 beats that the W slice can hold plus 8
owed bursts of 16 beats. The counted cycles need not follow each other,
because a fail-stop cycle with a ready low adds no work. The bound is not
shown tight by a trace, since a full queue of 16-beat bursts lies more than
140 steps from reset.

The B and R slices toward the cores are not part of ``p_drain``. They empty
while their core is held in reset, and ``i_core_rst_n`` is a free input of
the wrapper, so ``o_idle`` after fail-stop is not proved.

6.4 Helper Invariants
---------------------

The helper invariants of the split job are listed in the following table.
They name the owed queue and beat count of ``hwd_split`` and the valid,
payload and skid registers of its slices, so they must follow any change
to them.

.. list-table:: Split port helper invariants
   :header-rows: 1
   :widths: 22 78

   * - Invariant
     - Statement
   * - ``h_failstop_held``
     - fail-stop stays set once seen
   * - ``h_slices``
     - the skid register of every slice is full only while its output
       register is full
   * - ``h_owed``
     - the owed count is at most 8, the tail is the head plus the count,
       and the beat count is zero with no owed burst and at most the head
       length otherwise
   * - ``h_model``
     - the model's beat count is zero with no burst and at most the head
       length otherwise, and the unsent AW count equals the entries of the
       AW slice
   * - ``h_stream``
     - the beats in the W slice continue the model's stream from its head
       burst with WLAST where the model expects it, and the owed queue and
       beat count continue the stream after them, entry by entry
   * - ``h_core``
     - until fail-stop the core side's burst pointer and beat count point at
       the oldest owed burst and its beat count
   * - ``h_lock``
     - in lock mode the port is idle and the model holds no burst
   * - ``h_drain``
     - in fail-stop the counted cycles plus the cycles that each of the W,
       AW and AR paths still needs stay within 130, and outside fail-stop
       the count is zero

In ``h_drain`` the W path needs one cycle for each beat in its slice, 16
cycles for each owed burst less the beats already taken from it, and one
cycle more while its output register is empty. Because every owed burst
counts at full length, the figure falls by at least one in every counted
cycle without a sum over the queue. With the exact number of owed beats, a
sum over the queue entries, the induction took 174 s of processor time.

``h_slices`` restates ``a_skid_only_when_stalled`` of ``hwd_split_slice``,
and ``h_owed`` and ``h_lock`` restate ``a_owed_queue`` and
``a_idle_in_lock`` of ``hwd_split`` for the unit's part. The other helpers
name the wrapper's model and are checked by the proof only.

6.5 Proof and Covers
--------------------

The prove task is a k-induction at depth 2 on Bitwuzla. The covers are
removed before the model is built, so the W data, the addresses, the IDs
and the response payloads leave the model, and of the payloads only the
strobes, WLAST and AWLEN remain. Yices had not closed the induction after
200 s of processor time. ``abc pdr`` had not converged after 15 minutes on
the wrapper without helper invariants and with the covers kept.

Each change in the following table, made to a copy of the unit, fails the
job, which shows that the properties are not vacuous.

.. list-table:: Changes that fail the split job
   :header-rows: 1
   :widths: 50 26 24

   * - Change
     - Failing property
     - Check
   * - strobe-cut register never set
     - ``p_failstop_strobes_cut``
     - bounded, 12
   * - AR slice keeps its skid entry in fail-stop
     - ``p_failstop_no_second_read``
     - bounded, 12
   * - generated beat also has WLAST at beat count 2
     - ``p_w_last_at_length``
     - bounded, 12
   * - slice loses its skid entry when the output frees
     - ``h_model``, and ``p_w_last`` with the helpers removed
     - bounded, 12
   * - generated beats stop at beat count 1
     - ``h_drain``
     - induction step

The cover task runs ``smtbmc`` with Yices to depth 12. Every cover is
reached on both ports at the step given in the following table.

.. list-table:: Split port covers
   :header-rows: 1
   :widths: 22 58 20

   * - Cover
     - Trace
     - Result
   * - ``c_skid_cut``
     - a W beat with strobes waits in the W skid register when fail-stop
       starts, and then leaves on the system port with zero strobes and
       its own data
     - reached at step 8
   * - ``c_ar_dropped``
     - an AR waits in the AR skid register when fail-stop starts
     - reached at step 6
   * - ``c_generated``
     - a generated beat with WLAST is admitted in fail-stop after earlier
       beats of its burst
     - reached at step 6

The wrapper has no testbench and holds no concurrent forms. Each property
restates an assertion at the end of ``hwd_split`` (``p_drain`` as
``a_failstop_drain``), which runs in every top test.
Of the top tests named in section 7, only ``top.src.split_recover_0`` and
``top.src.split_recover_1`` reach fail-stop in split mode. With the drain
bound of ``a_failstop_drain`` set to 0 in a trial copy, both still passed,
so in these tests no work is left on either port when fail-stop starts, and
the strobe cut and the generated beats are checked by the proof alone.

7. Requirements
===============

The requirements that the formal proofs answer, the properties that prove
them, their jobs and the simulation tests that run the same properties as
concurrent assertions are listed in the following table.

.. list-table:: Requirements and properties
   :header-rows: 1
   :widths: 30 30 15 25

   * - Requirement
     - Properties
     - Job and task
     - Simulation test
   * - Nothing is released uncompared
     - ``p_w_committed``, ``p_aw_committed``, with the helper invariants of
       section 4.3
     - ``cbuf`` order
     - ``unit.fv.cbuf_1``, ``unit.fv.cbuf_2``
   * - A code word passes the decoder unchanged (decoder model of the order
       task)
     - ``p_code_word``
     - ``secded`` addr1, addr2, addr8
     - none
   * - Read and non-idempotent paths at rest in the commit buffer proofs
     - ``h_side_idle``
     - ``cbuf`` idle
     - ``unit.fv.cbuf_1``, ``unit.fv.cbuf_2``
   * - Nothing is lost or duplicated
     - ``p_w_data``, ``p_aw_data``, ``p_release_bound``
     - ``cbuf`` data_w, data_aw, bound
     - ``unit.fv.cbuf_1``, ``unit.fv.cbuf_2``
   * - The fourth count gives fail-stop
     - ``p_count_model``, ``p_limit_failstop``, ``p_no_early_failstop``,
       ``p_stop_no_release``
     - ``rsq`` cut, full
     - ``unit.fv.rsq_1``, ``unit.fv.rsq_2``
   * - Recovery completes within a stated depth
     - ``p_recover_bound`` (67 cycles, induction depth 75)
     - ``rsq`` bound
     - ``unit.fv.rsq_1``, ``unit.fv.rsq_2``
   * - Fence latency and stickiness
     - every property of section 3.1
     - ``fence`` prove
     - ``unit.fv.fence_1``, ``unit.fv.fence_2``
   * - With one core's outputs free, nothing admitted differs from the
       common value of the other two, and the fence never closes
     - ``p_value_admit``, ``p_minor_free``, ``p_alarm_code``,
       ``p_open_kept``, ``p_admit_open``, ``p_pins_toggle``
     - ``vote`` one_free
     - ``unit.fv.vote_1``, ``unit.fv.vote_2``
   * - With two cores' outputs free, nothing is admitted unless two cores
       agree
     - ``p_pair_admit``, ``p_aside_admit``
     - ``vote`` two_free
     - ``unit.fv.vote_1``, ``unit.fv.vote_2``
   * - The masks, counts and retirement of the two sequencer copies never
       differ
     - ``p_copies_mask``, ``p_copies_retired``, ``p_copies_count``,
       ``p_copies_agree``, with the properties of the 3-core table of
       section 2.4
     - ``rsq_tmr`` prove
     - ``unit.fv.rsq_tmr_1``, ``unit.fv.rsq_tmr_2``
   * - A forward recovery completes within a stated depth
     - ``p_fwd_bound`` (715 cycles, induction depth 4)
     - ``rsq_fwd`` bound
     - ``unit.fv.rsq_fwd_1``, ``unit.fv.rsq_fwd_2``
   * - A coprocessor buffer keeps its order, loses and repeats nothing,
       takes and gives nothing while its side is closed and passes one
       transfer per cycle when neither side stalls
     - every property of section 5.2
     - ``cop`` prove
     - ``unit.fv.cop_1``, ``unit.fv.cop_2``
   * - A split port sends nothing new in fail-stop, and only the W beat
       presented when fail-stop starts keeps its strobes
     - ``p_failstop_admits_nothing``, ``p_failstop_no_new_address``,
       ``p_failstop_zero_strobes``, ``p_failstop_strobes_cut``,
       ``p_failstop_no_second_read``
     - ``split`` prove
     - ``top.src.split_recover_0``, ``top.src.split_recover_1``, through
       the assertions of ``hwd_split``
   * - Every write burst admitted on a split port gets exactly its beats,
       with WLAST on the last, in fail-stop as well
     - ``p_w_after_aw``, ``p_owed_no_overflow``, ``p_w_last_at_length``,
       ``p_w_owed``, ``p_w_last``, ``p_aw_owed``, ``p_drain``
     - ``split`` prove
     - ``top.split.backpressure``, ``top.vcb.split_in_flight``, through the
       assertions of ``hwd_split``
   * - A split port empties within a stated bound after fail-stop
     - ``p_drain`` (130 cycles with the readies high, induction depth 2)
     - ``split`` prove
     - ``top.src.split_recover_0``, ``top.src.split_recover_1``, through
       the assertions of ``hwd_split``

The concurrent form of each property has the same name with ``a_`` in
place of ``p_`` (``a_release_bound`` is split into ``a_w_release_bound`` and
``a_aw_release_bound``, and ``p_drain`` of the split job is
``a_failstop_drain``), and the commit buffer helper invariants have
theirs with ``a_`` in place of ``h_``. The concurrent forms of the split
job are the assertions of ``hwd_split`` (section 6.5). ``p_code_word`` has no simulation
test of its own, and the helper invariants of sections 2.4, 2.5 and 3.2
are checked by the proofs only. Where a property is stated for both copies
or all cores at once, its concurrent form is split per copy or per core. The concurrent forms use no ``or``, ``within`` or
goto repetition, which the simulator does not check.

8. Mutant Equivalence
=====================

Two rows of the mutant table are waived as equivalent, because the
assignment truncates a select that the mutant widens past the top of its
source. Each waiver is proved by an equivalence run in ``make formal``.
``dv/eqy/mutate.py`` writes the mutant copy from the row of the table, and
the run compares every output of the unit with its copy. The runs are
listed in the following table.

.. list-table:: Equivalence runs
   :header-rows: 1
   :widths: 12 10 18 34 26

   * - Run
     - Mutant
     - Unit
     - Change
     - Black boxes
   * - ``dv/eqy/m23.eqy``
     - M23
     - ``hwd_tcm_bank``
     - slice that loads ``pend_row_r`` widened past the top of
       ``rmw_addr_r``
     - ``hwd_secded_enc``, ``hwd_secded_dec``, ``hwd_tcm_check_cmp``
   * - ``dv/eqy/m31.eqy``
     - M31
     - ``hwd_chan_port``
     - select of the restore data widened two bits past its top
     - ``hwd_region``, ``hwd_chan_credit``

The submodules in the last column are the same on both sides and are read
as black boxes. Their inputs are nets of the unit and are proved equal, and
their outputs are taken as equal, so every output of the unit is still
proved. All bits of a net are proved in one partition. A box takes the port
widths of one instance, so a module whose instances differ in width (the
presentation stages of the port) stays in the design, and the run fails when
the frontend cuts a box port to another width. The run also fails when a
partition has an input that one side leaves unused.

The RAM wrapper of the bank is replaced on both sides by a register of its
inputs (``dv/eqy/hwd_ram_sp_box.sv``), so the two banks are equal only if
they drive the array alike.

Partitions are proved by SymbiYosys in prove mode with the ``abc pdr``
engine, which proves each partition for every depth. The built-in SAT
strategy was tried first, and it passed a control mutant that drops an
address bit, because it ignores bits whose original value is undefined.
With Yices at depth 10, three control copies fail: the bank loading
``pend_row_r`` from ``rmw_addr_r[TCM_HALF_BIT:3]``, the bank with
``merged`` in place of ``copy_merged`` at the boxed copy encoder, and the
port taking the restore data from ``rest_data[REST_W-2:0]``. With
``abc pdr`` the port control copy was run again and fails on the
``o_rest`` partition. The two bank control copies were not run again.

Over the many small partitions, ``abc pdr`` takes less processor time than
Yices, because it runs one process for each partition, where the Yices
engine runs the base case and the induction step in two, each with a solver
of its own. On two cores at a load average of about 30,
``make formal JOBS=2`` took 57.8 s of processor time for ``m23`` and
107.1 s for ``m31`` with Yices, and
``make formal-eqy/m23 formal-eqy/m31 JOBS=2`` took 47.6 s and 75.2 s with
``abc pdr``.

The run sizes are given in the following table. The earlier settings matched
every internal net of the codecs and presentation stages bit by bit. The
processor times are those of ``make formal-eqy/m23 formal-eqy/m31 JOBS=3``
on the shared 8-core machine.

.. list-table:: Size of the equivalence runs
   :header-rows: 1
   :widths: 16 28 28 28

   * - Run
     - Partitions, earlier settings
     - Partitions
     - Processor time
   * - ``m23``
     - 543
     - 58
     - 41.4 s
   * - ``m31``
     - 1,794
     - 94
     - 63.4 s

9. Running
==========

``make formal`` runs every task of every ``.sby`` file in ``dv/formal`` and
every ``.eqy`` file in ``dv/eqy`` from the repository root, up to ``JOBS``
at once, with work folders in ``build/formal`` and ``build/eqy``. Tasks
start longest first, by the processor seconds of their last run in
``dv/formal/times.tsv``, and a task with no entry there starts before the
others. ``make formal-times`` writes the times of the last ``make formal``
back to that file. Any result other than a pass fails the target, and so
does a task that runs past its timeout (900 seconds, 1,800 for the commit
buffer) or leaves no result. Each task prints one line with its result and
its processor time.

The tasks, their engines and depths, and their run times are listed in the
following table. The times were measured by ``make formal JOBS=3`` on an
8-core machine shared with other jobs (load average 26 to 62), and the
whole target passed in 2,104 seconds. An earlier run of the previous task
set with ``JOBS=4`` at a load average of 11 to 19 passed in 700 seconds,
with 510 seconds for the data_w task. The target has not been timed with
``JOBS=8`` on an idle machine. The data_w task is the longest, and in the
measured run it came within 200 seconds of its 1,800-second limit. The
order task used 44 seconds of processor time. That run read the write
side from before the change that holds a descriptor's stored flag until its
check has run. On the changed write side every commit buffer task and
``secded_addr1`` were run again with ``sby`` outside ``make formal`` and
pass (data_w in 759 seconds at a load average of about 20). The
``fence_prove``, ``cbuf_data_w`` and ``cbuf_data_aw`` times are from later
runs with Bitwuzla, at a load average of 25 to 31. The two equivalence rows
give the processor time of the runs with Yices in section 8.

The 3-core tasks ``rsq_tmr_prove``, ``rsq_fwd_bound``, ``vote_one_free``
and ``vote_two_free`` were timed on their own by the ``formal-task`` rule
with ``JOBS=3``, at a load average of 16 to 31, on the RTL with the
reworked comparator self-test and the checkpoint store inputs of the
sequencer. They took 6.7 s, 3.2 s, 60.6 s and 52.4 s of processor time,
122.9 s together, and about 19 s of each vote task is the frontend
reading the comparator. At depth 3 both
vote inductions fail. The other tasks were not run again with them.
With the 38-cycle self-test and the helper ``h_vote_live``, the tasks
``rsq_fwd_bound``, ``vote_one_free`` and ``vote_two_free`` were run again
by the ``formal-task`` rule with ``JOBS=1`` on two shared cores, and all
three pass, in 2.2 s, 64.8 s and 50.8 s of processor time. ``rsq_tmr_prove``
and the other jobs were not run again.

The coprocessor buffer tasks were timed on their own by
``make formal-task/cop/prove formal-task/cop/cover JOBS=2`` on the shared
6-core machine at a load average of about 8. Both pass, with 0.9 s and
0.8 s of processor time, most of it in the frontend. ``make formal`` was
not run with them.

The split port tasks were timed on their own by
``make formal-task/split/prove formal-task/split/cover JOBS=2`` on the
shared 8-core machine at a load average of 8 to 12. Both pass, with 12.5 s
and 4.5 s of processor time. ``make formal`` was not run with them.

.. list-table:: Tasks
   :header-rows: 1
   :widths: 22 16 22 12 28

   * - Task
     - Mode
     - Engine
     - Depth
     - Run time
   * - ``cbuf_idle``
     - bmc
     - abc bmc3
     - 18
     - 507 s
   * - ``cbuf_order``
     - prove
     - smtbmc Bitwuzla
     - 2
     - 483 s
   * - ``cbuf_data_w``
     - bmc
     - smtbmc Bitwuzla
     - 13
     - 138 s
   * - ``cbuf_data_aw``
     - bmc
     - smtbmc Bitwuzla
     - 15
     - 126 s
   * - ``cbuf_bound``
     - bmc
     - abc bmc3
     - 30
     - 317 s
   * - ``cbuf_cover``
     - cover
     - smtbmc Yices
     - 13
     - 178 s
   * - ``cop_prove``
     - prove
     - abc pdr
     - full
     - 0.9 s
   * - ``cop_cover``
     - cover
     - smtbmc Yices
     - 8
     - 0.8 s
   * - ``fence_prove``
     - prove
     - smtbmc Bitwuzla
     - 8
     - 67 s
   * - ``fence_cover``
     - cover
     - smtbmc Yices
     - 24
     - 37 s
   * - ``rsq_cut``
     - prove
     - smtbmc Yices
     - 12
     - 6 s
   * - ``rsq_cut_differ``
     - cover
     - smtbmc Yices
     - 3
     - 4 s
   * - ``rsq_cut_limit``
     - cover
     - smtbmc Yices
     - 61
     - 95 s
   * - ``rsq_full``
     - prove
     - smtbmc Yices
     - 12
     - 10 s
   * - ``rsq_bound``
     - prove
     - smtbmc Yices
     - 75
     - 298 s
   * - ``rsq_cover_limit``
     - cover
     - smtbmc Yices
     - 61
     - 28 s
   * - ``rsq_cover_done``
     - cover
     - smtbmc Yices
     - 47
     - 14 s
   * - ``rsq_cover_slow``
     - cover
     - smtbmc Yices
     - 71
     - 27 s
   * - ``rsq_tmr_prove``
     - prove
     - smtbmc Yices
     - 8
     - 25 s
   * - ``rsq_fwd_bound``
     - prove
     - smtbmc Yices
     - 4
     - 6 s
   * - ``vote_one_free``
     - prove
     - smtbmc Bitwuzla
     - 4
     - 222 s
   * - ``vote_two_free``
     - prove
     - smtbmc Bitwuzla
     - 4
     - 210 s
   * - ``secded_addr1``
     - prove
     - abc pdr
     - full
     - 2 s
   * - ``secded_addr2``, ``secded_addr8``
     - prove
     - abc pdr
     - full
     - 2 s each
   * - ``split_prove``
     - prove
     - smtbmc Bitwuzla
     - 2
     - 12.5 s
   * - ``split_cover``
     - cover
     - smtbmc Yices
     - 12
     - 4.5 s
   * - ``eqy m23``
     - equivalence
     - abc pdr per partition
     - full
     - 41.4 s
   * - ``eqy m31``
     - equivalence
     - abc pdr per partition
     - full
     - 63.4 s

10. Simulation
==============

The concurrent forms run in the simulator from seven testbenches, which
drive the wrappers within their assumptions and print ``PASS`` at the end.
Each testbench is a unit test of ``make test``, listed in
``dv/tests/cases/unit_fv.list`` with two seeds. The testbenches are listed
in the following table.

.. list-table:: Simulation testbenches
   :header-rows: 1
   :widths: 26 54 20

   * - Testbench
     - Stimulus
     - Cycles
   * - ``dv/formal/sim/fv_fence``
     - random output vectors, core 1 one cycle behind core 0 with a flipped
       bit in about one cycle in 100, random self-tests, reopens and closes,
       late fail-stops that stay set
     - 20,000
   * - ``dv/formal/sim/fv_rsq``
     - answers from the wrapper's wait state within the bounds of section
       2.1, random close triggers and self-test failures, recovery requests
       in bursts, rare fail-stops, a block reset every 20,000 cycles
     - 200,000
   * - ``dv/formal/sim/fv_cbuf``
     - the ingress rules of section 4.1 at full size, epochs of one to four
       bursts that commit or are discarded, random system readies and B
       responses, a tracked beat and address chosen about every other
       transfer, a block reset every 3,000 cycles (about 7,800 beats
       released, about 1,400 of them tracked)
     - 60,000
   * - ``dv/formal/sim/fv_vote``
     - both wrappers of section 3.2. One core of the one_free wrapper,
       chosen again at each block reset, takes a flipped bit or a random
       vector in one cycle in five. The two_free wrapper gets flips in one
       core, in two cores at different bits and at the same bit, and three
       random vectors, each now and then, random recovers, and sticky
       fail-stops in the last 1,000 cycles before each block reset. Random
       mask takes and clears, reopens in three cycles in four, a block
       reset every 4,000 cycles
     - 20,000
   * - ``dv/formal/sim/fv_rsq_tmr``
     - every input of ``fv_rsq_tmr`` random except ``i_idle``, held high
       because ``hwd_rsq`` asserts it during a capture, one or two cores
       named in about one cycle in 75, a new fault limit at each block
       reset every 10,000 cycles
     - 100,000
   * - ``dv/formal/sim/fv_rsq_fwd``
     - answers within the bounds of section 2.5, one core named in about
       one cycle in 150, random close triggers, self-test requests and
       failures, rare recovery requests and fail-stops, a block reset every
       20,000 cycles
     - 200,000
   * - ``dv/formal/sim/fv_cop``
     - a 4-bit payload, valid and ready each high with odds drawn again at
       every block reset, both allows switched at random with odds of up
       to one in five, a flush in about one cycle in 500, the symbol taken
       once in each period, a block reset every 500 cycles
     - 200,000

The vote testbench fails unless some admissions happen with a core set
aside and some with one core differing (1,239 and 4,017 of them in
``unit.fv.vote_1``), and the forward recovery testbench fails unless a
forward recovery runs to its resume (125 in ``unit.fv.rsq_fwd_2``). Capture and restore
answers come early in these runs, so the windows stay far below the
bound. The coprocessor buffer testbench fails unless handshakes at both
sides come in consecutive cycles, the buffer is full with its input side
open and the symbol is given. ``unit.fv.cop_1`` reached these 4,924,
48,657 and 394 times and passed 30,784 entries.

The commit buffer testbench also checks the helper invariants of section
4.3 at 4 descriptors and a 16-beat ring, where the order task proves them
at 2 descriptors and a 4-beat ring.

At full size the commit buffer testbench checks the release bound at 16
cycles, as the proof wrapper states it, over whole runs. Its random
addresses rarely
overlap, so the longest wait in a trial run with seed 1 was 7 cycles, and
the worst case of section 4.4 is not exercised.
