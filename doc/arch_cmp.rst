3. Comparator, Fence Gate and Fault Unit
========================================

The duplicated output comparator (``hwd_cmp``) checks every output bit of
both cores, the fence gate (``hwd_fence``) decides what may leave the block,
and the fault collection and control unit (``hwd_fcu``) turns the fault
sources of the whole block into reactions. All three rest on one two-rail
checker tree, so that a fault in the checking logic itself shows up as a
non-code word. The units follow the fail-silent duplex of A Fault-Tolerant
Duplex Microcontroller Architecture, sections 4.1 to 4.3, and the
hierarchical two-rail checker of the fault-injection thesis, section 4-1.1.

The units contain the modules listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``hwd_tr_cell``
     - Two-rail checker cell
   * - ``hwd_tr_tree``
     - Checker tree of any width with an optional pipeline register
   * - ``hwd_tr_tree_pkg``
     - Tree shape and the test columns of the leaves (constant functions)
   * - ``hwd_cmp``
     - Two comparator copies, their alarm registers and the self-test
   * - ``hwd_fence``
     - Two fence state copies, admission, gate probes and fail-safe pins
   * - ``hwd_fcu``
     - Leaf phases, one tree per reaction, status, first-fault log and
       fail-stop

3.1 Two-rail checker tree
-------------------------

A pair (t, f) is a code word when t differs from f. The cell computes
z.t = a.t b.t + a.f b.f and z.f = a.t b.f + a.f b.t, so two code inputs give
a code output whose value (the t rail) is the XNOR of the input values, and
a non-code input gives a non-code output. Node n of level l takes nodes 2n
and 2n + 1 of level l - 1. A node without a second child passes its first
child through. The trees used in the block are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 25 15 15 45

   * - Tree
     - Leaves
     - Levels
     - Pipeline register
   * - Comparator copy 0 and 1
     - 380
     - 9
     - after level 5 (12 nodes)
   * - Fault unit, one per reaction
     - 64
     - 6
     - none

Each leaf has a test column of four values, one for each of four patterns
or leaf phases. The root column is 0011 (phases 0 to 3). Where a parent
column holds 0 its two children take 01 and 10, and where it holds 1 they
take 00 and 11, so every cell sees each of the four code-word input
combinations once in four steps and every column stays balanced. A
passed-through child keeps its parent's column. The columns are computed by
``leaf_columns()`` when the design is elaborated.

3.2 Comparator
--------------

Each comparator copy registers both input vectors, forms the leaf pairs
(a\ :sub:`i`, not b\ :sub:`i`), reduces them through its own tree and
registers the root as its alarm. A code alarm means equal. The timing of
one vector is given in the following table, where T is the cycle in which
``i_a`` and ``i_b`` carry it (T = t + S for a core 0 handshake at t).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Event
   * - T
     - Vector on ``i_a`` and ``i_b``
   * - T + 1
     - Input registers of both copies hold it
   * - T + 2
     - Tree pipeline registers hold levels 1 to 5
   * - T + 3
     - ``o_alarm[0]`` and ``o_alarm[1]`` are non-code for a difference in
       any bit, and ``o_admit`` of both fence copies is low in the same
       cycle
   * - T + 4
     - Both fence copies are closed

Copy 1 stores both vectors inverted, and the registers of both copies carry
the ``keep`` attribute. Synthesis otherwise proves the copies equal and
builds one. ``o_alarm`` is never masked. ``o_src_alarm`` repeats it toward
the fault unit and is held at (1, 0) while ``o_test_busy`` is high. All
registers are reset, the vector registers to equal values and the alarm
registers to (1, 0).

3.3 Comparator self-test
------------------------

A pulse on ``i_test_start`` runs the self-test, provided the sequencer has
already quiesced the ports. A pulse while the test runs is ignored.
``o_test_busy`` is high for 11 cycles from the cycle after the pulse, which
are counted as steps 0 to 10. The values that the input registers of both
copies load in each step are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Step
     - Input registers load
   * - 0 to 3
     - a = b = code pattern of phase 0 to 3 (bit i is bit p of leaf i's
       column), so every leaf is a code word
   * - 4
     - a = all zeros, b = all ones, so every leaf is (0, 0)
   * - 5
     - a = all ones, b = all zeros, so every leaf is (1, 1)
   * - 6 to 10
     - live ``i_a`` and ``i_b``

The alarm of a load in step n is checked in step n + 3. The checks are
given in the following table. Each reads the nets ``o_alarm[0]`` and
``o_alarm[1]``, which are the nets that the fence reads, so a stuck alarm
output is seen by the test as the fence sees it.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Step
     - Check
   * - 3 to 6
     - Both alarms code, else the test fails
   * - 7 and 8
     - Both alarms non-code, else the test fails. ``o_gate_test`` is high,
       and both ``i_gate_probe`` must be low.
   * - 9
     - ``o_gate_test`` is high, and both ``i_gate_probe`` must be low
   * - 10
     - ``o_test_done`` is high, with ``o_test_pass`` high when no check
       failed

The gate test covers steps 7 to 9 and adds no cycle to the self-test. In
step 7 the fence is still open and the alarms are non-code, so the probes
show an admission term stuck open. The non-code alarms of steps 7 and 8
close both fence copies, so the probes of steps 8 and 9 show a fence state
stuck open. From step 9 on
the alarms come from live vectors, so the pipeline is refilled when
``o_test_done`` is high and a fence that is reopened at once stays open.
The ports must stay quiesced from the pulse until the fence is reopened,
because a transfer compared in between is not admitted. ``o_src_test``
turns non-code (0, 0) after a failed test and returns to (1, 0) after the
next passing test.

3.4 Fence gate
--------------

The fence holds two state copies. Both are closed after reset and open
only on ``i_reopen``. The rules are the same for each copy, and are given in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition in cycle c
     - Both copies in cycle c + 1
   * - Either ``i_alarm`` non-code, or fail-stop
     - closed
   * - ``i_reopen[0]`` and ``i_reopen[1]`` high, otherwise
     - open
   * - otherwise
     - unchanged

Each fence copy decodes its own alarm, fail-stop, reopen and close terms
from the shared inputs, so a stuck term opens one copy only. Copy 1 works
in inverted polarity and decodes the alarm words with multiplexers, because
synthesis would otherwise join the two sets of equal gates. Fail-stop is
either copy of ``i_failstop``, and each fence copy keeps its own sticky copy
of it until block reset. Admission is
``o_admit[k] = o_open[k]`` AND both alarms code AND NOT fail-stop, taken
directly from the alarm registers, so the mismatching transfer is never
admitted. A presented valid is not withdrawn, because the fence gates only
admission into the output stages. The gate probe of copy k is
``i_gate_test`` AND ``o_admit[k]``. Admission and the probe read the net
``o_open[k]``, so a copy forced open is seen by the self-test.
``o_src_fence`` turns non-code (0, 0) when the two ``o_open`` nets have
differed in two consecutive cycles, one cycle after the second.

Note that the fence has no close request from the sequencer. A recovery
that starts from a fault source other than a comparator alarm leaves the
fence as it is.

3.5 Fail-safe pins
------------------

Pin k of ``o_failsafe`` belongs to fence copy k. Pin 0 leaves reset at 0
and pin 1 at 1, and each toggles in every cycle in which its copy is open,
so the pins run in antiphase. A pin stops while its copy is closed by an
alarm outside the self-test window, and for good once fail-stop is seen. A
copy that closes while ``i_test_active`` is high keeps its pin toggling
until the copy is reopened, fail-stop is seen, or an alarm arrives outside
the window. The sequencer must therefore either reopen the fence after the
self-test or end in fail-stop.

3.6 Fault unit
--------------

A two-bit phase counter runs from reset. In phase p both rails of source i
are inverted at the input when bit p of its column is 0, so a healthy
source carries its column value and every cell of every tree sees all four
code words in any four consecutive cycles. Inversion keeps code words and
non-code words apart. An injection bit (``i_inject``) then replaces the f
rail of the phased source by its t rail, which makes the pair non-code.
Because the inversion comes first, the injection gate carries changing
values during normal operation.

There is one tree for each reaction (log, interrupt, NMI, recover,
fail-stop). Leaf i of a tree carries phased source i when the source has
that reaction. Otherwise the leaf is (NOT t, t), built from the t rail of
phased source i alone. A healthy source then gives the inverted column, and
a failing source stays out of the trees it is not configured for. Reaction
codes 5 to 7 are taken as fail-stop. A source is flagged when its phased
leaf is non-code.

A code root carries the parity of the t rails of its leaves, inverted once
for each of the 63 cells. The fault unit computes this parity for every
tree from the phased t rails and from a second reaction decode, which
describes the trees a source is not configured for, with OR gates where the
select uses AND gates. A code root that differs from its parity is a column
error, so a stuck select changes the root value and is seen within one
cycle. The flags, the non-code state of each root, the column errors and,
for each reaction, the OR of the flags of its sources are registered
together. A root that is non-code while none of its sources is flagged, or
the reverse, or a column error is a checker fault.

The outputs and their latency from a source that turns non-code in cycle c
are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Output
     - Cycle
     - Rule
   * - ``o_status[i]``
     - c + 2
     - Set while source i is flagged, cleared by ``i_status_clear[i]``
       otherwise (the set wins)
   * - ``o_first_valid``, ``o_first_src``
     - c + 2
     - The lowest flagged source when no status bit was left set. Valid
       falls when every status bit is clear.
   * - ``o_irq``
     - c + 2
     - Any status bit whose reaction is interrupt
   * - ``o_nmi``
     - c + 2
     - Any status bit whose reaction is NMI, or fail-stop
   * - ``o_recover_req``
     - c + 1
     - One-cycle pulse when a recover source becomes flagged
   * - ``o_failstop[0]``
     - c + 2
     - Sticky until block reset. Set by the fail-stop root, a checker
       fault or a non-code ``i_failstop_req``.
   * - ``o_failstop[1]``
     - c + 2
     - Sticky until block reset. Set by the fail-stop flags, a checker
       fault or a non-code ``i_failstop_req``.

The two fail-stop registers, the tree roots and the fence and comparator
copies carry the ``keep`` attribute, for the reason given in section 3.2.
Configuration (``i_react``, ``i_inject``) is locked by the register block.

3.7 Verification
----------------

The unit testbench ``dv/unit/cmp/tb_cmp.sv`` drives the comparator and the
fence connected as in the top level, and a separate fault unit. Expected
alarms and fence states come from a model in the testbench. A watch module
bound into every ``hwd_tr_tree`` records the inputs of each cell. The tests
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Checks
   * - ``random_equal``
     - 2,000 random, all-zero and all-one equal vectors give no alarm, and
       the fence stays open
   * - ``single_flip``
     - A flip of each of the 380 bits gives non-code alarms on both copies
       exactly three cycles later, admission low in that cycle and the
       fence closed one cycle later
   * - ``selftest_pass``
     - Three self-tests pass, alarms toward the fault unit stay masked, the
       pins keep toggling and the fence reopens
   * - ``selftest_alarm_stuck``
     - ``o_alarm[0]`` forced to (1, 0) fails the test and raises
       ``o_src_test``, and a later test passes
   * - ``selftest_gate_stuck``
     - ``o_open[0]`` forced to 1 fails the test and raises ``o_src_fence``
   * - ``reset_mid_test``
     - A block reset in the middle of a self-test stops it and leaves the
       fence closed, and the next test passes
   * - ``fence_rules``
     - Closed from reset, no reopen on one sequencer copy or under a held
       alarm, pins stopped by an alarm and for good by fail-stop
   * - ``fcu_react``
     - Every source with every reaction (and codes 5 to 7) gives its status,
       first-fault entry, interrupt, NMI, recover pulse or fail-stop, and
       write-one-to-clear
   * - ``fcu_inject``
     - Injection on every source with a random reaction
   * - ``fcu_first``
     - First-fault log with two sources and partial clears
   * - ``fcu_failstop_req``
     - Direct fail-stop request, sticky until reset
   * - ``fcu_checker_fault``
     - A rail stuck inside a reaction tree gives fail-stop with no status
   * - ``fcu_select_stuck``
     - A reaction select forced to the idle leaf gives fail-stop through the
       column check with no status
   * - ``cell_cover``
     - Every cell of both comparator trees sees all four code words during
       phase 1, and every cell of all five fault unit trees does so in
       every four-cycle window with healthy sources

All 14 tests pass in the simulator and under Verilator 5.052
(``--binary --timing --assert``). The units were also synthesized on their
own for the ASAP7 slow corner at 2,353 ps, with 30% of the period as input
and output delay. The results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Unit
     - Cells
     - Area (um\ :sup:`2`)
     - Worst setup slack (ps)
   * - ``hwd_cmp``
     - 6,958
     - 845
     - 1,240
   * - ``hwd_fence``
     - 50
     - 6
     - 748
   * - ``hwd_fcu``
     - 3,141
     - 348
     - 610

The stuck-at coverage of the comparator tree, the fence gate and the fault
unit trees within one self-test period is measured by ``make stuckat`` and
described in the stuck-at coverage document. It is 82.47% overall,
below the target of 99%. The cell counts and areas above were taken before
the fence terms and the fault unit column check were duplicated.
