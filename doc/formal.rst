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
properties inductive. Some of them name registers inside ``hwd_rsq_seq`` and
``hwd_fence``, so they must follow any change to those registers.

Every trace starts with one reset cycle, and reset stays released after it.
The skew is 1 in every job. The sequencer is built with 8-bit epoch timer,
self-test period and statistics counters to keep the state small. The
configuration inputs are free but static, and the fault limit and the number
of clean closes that clear the count are not fixed to their defaults. Mode
changes are not covered, because the split request is held low.

All proofs use the ``smtbmc`` engine with Yices. A full proof is a
k-induction at the stated depth, and a bounded proof checks every trace up
to the stated depth from reset. Every sequencer and fence property has a
full proof. Cover tasks show that the properties are not vacuous.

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
answer within it. The cover ``c_recover_slow`` reaches a recovery of exactly
67 cycles, so the bound is tight for these neighbours. With other bounds the
parameters of ``fv_rsq`` are changed, and the induction depth must stay
above the new bound.

3. Comparator and Fence
=======================

The ``fence.sby`` job drives two free 380-bit output vectors, core 0's
through the skew line (``hwd_chan_skew``, skew 1) and core 1's directly, into
``hwd_cmp`` and ``hwd_fence``. The self-test start, the self-test window,
both reopens, both fail-stop inputs and the recover close are free. A
mismatch counts at the cycle t where the comparator reads live vectors that
differ, that is, while no self-test runs.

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
     - a closed copy opens only after a cycle with both reopens, both alarms
       code and no fail-stop input or earlier fail-stop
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

4. Commit Buffer
================

The ``cbuf.sby`` job holds the commit buffer properties. The wrapper
``fv_cbuf`` forwards up to four write bursts of one or two 8-byte beats, each
burst whole before the next address, within the channel credits and with
correct parity and check bits. Reads, drain and fail-stop are held off, and
the fence stays open. The epoch commits only with every burst whole and the
ingress queues empty, and nothing is forwarded around a discard or while the
buffer flushes its queues. These two assumptions read the buffer's internal
queue flags (``aw_valid``, ``w_valid`` and ``flush_r``). The system port
answers readies and B responses within two cycles, oldest write first.

The wrapper keeps every ingress beat and address in arrival order with its
epoch state (held, committed or discarded). The properties are listed in the
following table.

.. list-table:: Commit buffer properties
   :header-rows: 1
   :widths: 24 46 10 10 10

   * - Property
     - Statement
     - Task
     - Proof
     - Result
   * - ``p_w_committed``
     - a system write beat leaves only while the next beat not discarded is
       committed
     - bmc
     - bounded, 30
     - undecided
   * - ``p_w_data``
     - that beat carries the data, strobes and last flag of the ingress beat
     - bmc
     - bounded, 30
     - undecided
   * - ``p_aw_committed``
     - a system write address leaves only while the next address not
       discarded is committed
     - bmc
     - bounded, 30
     - undecided
   * - ``p_aw_data``
     - that address equals the ingress address
     - bmc
     - bounded, 30
     - undecided
   * - ``p_release_bound``
     - no committed beat or address waits more than 24 cycles
     - bmc
     - bounded, 30
     - undecided

Together these say that every released beat was an admitted ingress beat,
that committed beats leave exactly once and in arrival order, and that
nothing leaves before its commit or after its discard.

The job builds the buffer with 4 descriptors and a 16-beat ring through
its size parameters. The bounded check reached depth 14 of 30 with no
counterexample and then hit its 600-second limit, so it is undecided and
``make formal`` fails on it. The cover task reached two released bursts at
step 14 before the same limit.

5. Running
==========

``make formal`` runs every task of every ``.sby`` file in ``dv/formal`` from
the repository root, with work folders in ``build/formal``. Any result other
than a pass fails the target, and so does a task that runs past its timeout
(900 seconds, 600 for the commit buffer). Each task prints one line with its
result.

The tasks and their run times on one 8-core machine are listed in the
following table. The whole target took 2 to 3 minutes, with the commit buffer
job stopping at once.

.. list-table:: Tasks
   :header-rows: 1
   :widths: 25 15 15 45

   * - Task
     - Mode
     - Depth
     - Run time
   * - ``rsq_cut``
     - prove
     - 12
     - under 1 minute
   * - ``rsq_cut_cover``
     - cover
     - 20
     - under 1 minute
   * - ``rsq_full``
     - prove
     - 12
     - under 1 minute
   * - ``rsq_bound``
     - prove
     - 75
     - about 2 minutes
   * - ``rsq_cover``
     - cover
     - 75
     - about 2 minutes
   * - ``fence_prove``
     - prove
     - 8
     - under 1 minute
   * - ``fence_cover``
     - cover
     - 24
     - under 1 minute
   * - ``cbuf_bmc``
     - bmc
     - 30
     - undecided at depth 14 after 600 seconds
   * - ``cbuf_cover``
     - cover
     - 30
     - undecided after 600 seconds

6. Simulation
=============

The concurrent forms run in the simulator from three testbenches, which
drive the wrappers within their assumptions and print ``PASS`` at the end.
The runs are listed in the following table, and none of them failed an
assertion. The testbenches are not yet part of ``make test``.

.. list-table:: Simulation runs
   :header-rows: 1
   :widths: 20 55 10 15

   * - Testbench
     - Stimulus
     - Seeds
     - Cycles
   * - ``tb_fv_fence``
     - random output vectors, core 1 one cycle behind core 0 with a flipped
       bit in about one cycle in 100, random self-tests, reopens and closes,
       late fail-stops
     - 1 to 5
     - 20,000
   * - ``tb_fv_rsq``
     - answers from the wrapper's wait state within the bounds of section
       2.1, random close triggers and self-test failures, recovery requests
       in bursts, rare fail-stops, a block reset every 20,000 cycles
     - 1 to 5
     - 200,000
   * - ``tb_fv_cbuf``
     - the ingress rules of section 4 at full size, epochs of one to four bursts
       that commit or are discarded, random system readies and B responses,
       a block reset every 3,000 cycles (about 8,300 beats released)
     - 1 to 5
     - 60,000

Until its proof can run, these runs are the only check of the commit buffer
properties.
