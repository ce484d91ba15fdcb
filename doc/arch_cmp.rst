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
     - Two comparator copies, their alarm registers and the self-test with
       its schedule table, with three trees and a verdict stage per copy for
       three cores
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
     - 591
     - 10
     - after level 5 (19 nodes)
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
the fault unit and is held at (1, 0) while ``o_test_busy`` is high, and
for ``CMP_LAT`` (3) cycles after an abort. All
registers are reset, the vector registers to equal values and the alarm
registers to (1, 0).

3.3 Comparator self-test
------------------------

A pulse on ``i_test_start`` runs the self-test, provided the sequencer has
already quiesced the ports. A pulse while the test runs is ignored, and so
is a pulse in the same cycle as ``i_test_abort``.
``o_test_busy`` is high for 24 cycles from the cycle after the pulse, which
are counted as steps 0 to 23. Each copy selects its own input vectors, so
that one alarm word can be non-code while the other is a code word. The
values that the input registers load in each step are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 15 30 30

   * - Step
     - Copy 0 loads
     - Copy 1 loads
   * - 0 to 3
     - code pattern of phase 0 to 3
     - code pattern of phase 0 to 3
   * - 4
     - a = all zeros, b = all ones (every leaf 00)
     - code pattern of phase 0
   * - 7
     - code pattern of phase 3
     - a = all zeros, b = all ones
   * - 10
     - a = all ones, b = all zeros (every leaf 11)
     - code pattern of phase 2
   * - 12
     - code pattern of phase 0
     - a = all ones, b = all zeros
   * - other steps up to 19
     - code pattern of phase (step mod 4)
     - code pattern of phase (step mod 4)
   * - 20 to 23
     - live ``i_a`` and ``i_b``
     - live ``i_a`` and ``i_b``

In a code pattern bit i is bit p of leaf i's column, so every leaf is a
code word. The alarm of a load in step n is checked in step n + 3, from
step 3 to step 22. Each copy's alarm must be non-code where it loaded a
complement and code otherwise. The checks read the nets ``o_alarm[0]`` and
``o_alarm[1]``, which are the nets that the fence reads, so a stuck alarm
output is seen by the test as the fence sees it.

The fence test runs in the same window and adds no cycle. The test drives
the fence terms listed in the following table, which the block joins to
the sequencer's reopen, the fault unit's fail-stop and its recover close.
``o_gate_test`` is high from step 4 to step 22, and both ``i_gate_probe``
must then be high in the open steps and low in all others.

.. list-table::
   :header-rows: 1
   :widths: 12 28 20 40

   * - Step
     - Fence terms driven
     - Alarm words
     - Expected gate
   * - 3
     - reopen on both lines
     - code
     - not checked
   * - 4 to 6
     - none
     - code
     - open
   * - 7
     - none
     - word 0 is 00
     - closed by the admission decode of word 0
   * - 8
     - reopen line 0 only
     - code
     - closed, held closed
   * - 9
     - reopen on both lines
     - code
     - closed
   * - 10
     - none
     - word 1 is 00
     - closed by the admission decode of word 1
   * - 11
     - reopen line 1 only
     - code
     - closed, held closed
   * - 12, 14, 16
     - reopen on both lines
     - code
     - closed
   * - 13, 15
     - none
     - word 0 is 11, then word 1 is 11
     - closed by the admission decode
   * - 17, 19
     - fail-stop line 0, then line 1, for one cycle
     - code
     - closed by fail-stop
   * - 18, 20
     - reopen on both lines
     - code
     - closed
   * - 21
     - recover close
     - code
     - open
   * - 22
     - none
     - code
     - closed

Every non-code word and every fail-stop pulse therefore meets an open
fence, so both its admission term and its close term are seen. The close
of step 21 leaves the fence closed at the end, as before the change, and
the sequencer reopens it after a passing test. A fail-stop pulse of the
test is marked by ``o_fence_failstop_test`` and is not stored by the fence.

``i_test_abort`` is high on the fault unit's recover request and
throughout fail-stop. While the test runs it ends the test in the same
cycle. ``o_test_busy`` falls in the next cycle and ``o_test_done`` is not
raised. If no check has missed before the abort cycle, ``o_test_failed``
keeps its value, so the abort is neither a pass nor a fail. A miss in an
earlier cycle sets ``o_test_failed``, because a fault that the test found
can raise the fail-stop itself (a fence copy stuck open makes the copies
disagree, which is source 3). A miss in the abort cycle is not counted,
because the recover close and the fail-stop change the admission in that
cycle. The test drives no fence term after the abort cycle, and in that
cycle the recover close or the fail-stop outweighs any reopen term of the
test. The test vectors loaded up to the abort leave the trees over the next
``CMP_LAT`` cycles, so ``o_src_alarm`` stays at (1, 0) for those cycles.
Otherwise phase 2's non-code words would reach the fault unit as CMP0 or
CMP1. After a recover request the sequencer starts a new test later. In
fail-stop the abort stays high, so no test starts again.

The same window tests the compare of the two TCM check-bit sets in every
bank (``doc/arch_tcm.rst``, section 5.4). In steps 4 to 13 the comparator
registers one pair onto ``o_check_a`` and ``o_check_b`` with
``o_check_test`` high. The pairs are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Step
     - ``o_check_a``, ``o_check_b``
     - Expected verdict
   * - 4
     - both 0
     - agree
   * - 5
     - both all ones
     - agree
   * - 6 to 13
     - bit (step - 6) set on side a in even steps and on side b in odd
       steps, the other side 0
     - differ

Outside these steps the pair is (0, 1). The verdicts of the eight banks
return on ``i_check_diff`` three cycles after the step that sent the pair,
in steps 7 to 16, and every bank must match the expected verdict. A miss
fails the test like an alarm miss and raises source 2.

From step 23 on the alarms come from live vectors, so the pipeline is
refilled when ``o_test_done`` is high and a fence that is reopened at once
stays open. The ports must stay quiesced from the pulse until the fence is
reopened, because a transfer compared in between is not admitted.
``o_src_test`` turns non-code (0, 0) after a failed test and returns to
(1, 0) after the next passing test, and ``o_test_failed`` is high in
between.

The schedule of the test is written in ``hwd_cmp`` as one constant table
per build, ``PAIR_SCHEDULE`` with two cores and ``TRIPLE_SCHEDULE`` with
three, with one row per step. A row is a packed structure (``step_t``),
whose fields are given in the following table. A field with a value per
copy holds copy 1 in its upper half, and a core mask holds core 0 in bit 0.
The row of the current step drives the loads, the fence terms and the
check-bit pairs, and holds the values that the checks expect. The windows
of the alarm and gate checks are compared with the step number, as given
above.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Width
     - Meaning
   * - ``load``
     - 2 x 2
     - Load of each copy: ``LIVE`` (live vectors), ``CODE`` (code pattern
       of phase step mod 4), ``ZEROS`` (a and c all zeros, b all ones) or
       ``ONES`` (a and c all ones, b all zeros)
   * - ``invert``
     - 2 x 3
     - Cores whose code pattern each copy inverts
   * - ``error``
     - 2 x 1
     - Alarm word of each copy expected non-code
   * - ``name``
     - 2 x 3
     - Names expected from each copy's verdict stage (0 with two cores)
   * - ``reopen``
     - 2 x 1
     - Reopen term driven on each line
   * - ``failstop``
     - 2 x 1
     - Fail-stop term driven on each line
   * - ``close``
     - 1
     - Recover close driven
   * - ``open``
     - 1
     - Both gate probes expected high
   * - ``pair``
     - 1
     - Check-bit pair sent, with ``o_check_test`` high
   * - ``check_a``, ``check_b``
     - 8 each
     - Check-bit pair, registered onto ``o_check_a`` and ``o_check_b``
   * - ``verdict``
     - 1
     - Bank verdicts on ``i_check_diff`` checked
   * - ``differ``
     - 1
     - Every bank expected to report a difference

Rows past the last step hold the values of a live step and are reached
only from an upset step register.

A row of ``TRIPLE_SCHEDULE`` adds the verdict columns of a 3-core step
(``vote_t``), given in the following table. Mask, flip and split act on the
load of the same row, as ``invert`` does, and ``minor`` is checked with
``name``.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Width
     - Meaning
   * - ``mask``
     - 2 x 3
     - Cores that each copy's verdict stage sets aside for this load, in
       place of ``i_mask``
   * - ``flip``
     - 2 x 1
     - Alarm word of each copy sent with both rails inverted
   * - ``split``
     - 2 x 1
     - Each inverted core changed only on the leaves whose index is the
       core number modulo 3
   * - ``minor``
     - 2 x 3
     - Minority expected from each copy's verdict stage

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
from the shared inputs, so a stuck term opens one copy only. The sticky
fail-stop copies do not load a cycle in which ``i_test_failstop`` marks the
fail-stop lines as driven by the self-test. Copy 1 works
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

The recover pulse of the fault unit (``i_close``) closes both copies in the
same way as an alarm. The fence has no close request from the sequencer.

3.5 Fail-safe pins
------------------

Pin k of ``o_failsafe`` belongs to fence copy k. Pin 0 leaves reset at 0
and pin 1 at 1, and each toggles in every cycle in which its copy is open,
so the pins run in antiphase. A pin stops while its copy is closed by an
alarm outside the self-test window, and for good once fail-stop is seen. A
copy that closes while ``i_test_active`` is high keeps its pin toggling
until the copy is reopened, fail-stop is seen, an alarm arrives outside
the window, or ``i_test_failed`` reports a failed test. The sequencer must
therefore either reopen the fence after the self-test or end in fail-stop.

A pulse on ``i_recover`` stops both pins from the next cycle until a reopen
arrives while ``i_test_busy`` is low, which is the sequencer's reopen after
the recovery's own test. The reopen steps of that test therefore leave the
pins stopped. Each copy keeps its own stop register.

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
fail-stop). Leaf i of a tree carries phased source i when the select of
source i names that reaction. Otherwise the leaf is (NOT t, t), built from
the t rail of phased source i alone. A healthy source then gives the
inverted column, and a failing source stays out of the trees it is not
selected for. Select codes 5 to 7 are taken as fail-stop.

The select and the injection gates read their own inputs from the register
block, given in the following table. Outside the sweep they carry the
configuration.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Input
     - Use
   * - ``i_react``
     - Configured reactions. They set the status outputs, the recover pulse
       and fail-stop copy 1.
   * - ``i_select``
     - Select code of each source, from the register block's select copy
   * - ``i_select_check``
     - Select code of each source, from the register block's check copy. It
       feeds the check decode.
   * - ``i_inject``
     - Configured injections, which are counted as flags
   * - ``i_stop_check``
     - Fail-stop select of each source, from the second stored copy and
       never swept. It feeds the second flag decode of fail-stop copy 0.
   * - ``i_gate_inject``
     - Injections at the gates, from the register block's injection copy
   * - ``i_gate_check``
     - Injections for the expected root states, from the register block's
       second injection copy

A code root carries the parity of the t rails of its leaves, inverted once
for each of the 63 cells. The fault unit computes this parity for every
tree from the phased t rails and from the check decode, which describes the
trees a source is not selected for, with OR gates where the select uses
AND gates. A code root that differs from its parity is a column error, so
a stuck select input or decode changes the root value and is seen within
one cycle. A source is flagged when its pair is non-code or its
configured injection is set. The expected state of each root is the OR of
the source states and the checked gate injections of the sources it selects,
taken from the inputs and not from the leaves. The flags, the non-code
state of each root, the expected states and the column errors are
registered together. A root whose state differs from its expected state,
or a column error, is a checker fault.

The register block takes the select, check and gate lines straight from its
copy registers, so an upset of one copy is on its line for the cycle before
the copy is reloaded. In the next cycle, when the checks of that cycle are
registered here, the register block raises the two-rail repair hold-off
``i_repair_hold`` (t high, f low). The registered line checks are then
dropped, and fail-stop copy 0 follows the second flag decode described
below in place of the fail-stop root. A pair that is not a code word is a
checker fault.

The select sweep runs for 148 cycles beside normal operation. A wait
counter restarts at every sweep start, and the next sweep starts in the
first cycle in which no sweep runs and the counter has reached
``i_sweep_period`` (SELFTEST_PERIOD). The comparator self-test and the
sequencer's mode play no part, so the sweep runs in split mode as well and
always completes all its steps. The fault unit drives the sweep state to
the register block twice, the second time from a second copy of the sweep
state register that feeds the check inputs. The register block presents
the codes and injections in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Sweep step
     - Select code of every source
     - Gate injections
   * - 0 to 31
     - step / 4 XOR (i mod 7), so codes 0 to 7 for four phases each
     - none
   * - 32 to 83
     - source i takes i mod 5
     - group (step - 32) / 4, sources 5g to 5g + 4
   * - 84 to 147
     - the configured code XOR a flip mask of 011, 011, 100 and 111 in
       steps 0, 1, 2 and 3 mod 4
     - the configured injections, with source step - 84 flipped
   * - cycle after step 147
     - the configured code
     - the configured injections, with source 2 flipped on the gate line
       and not on its check

In the code part source i takes the step's code XOR (i mod 7), and so
every code still reaches every source. With one code on every source a
stuck code line would move all 64 sources between the same two trees, an
even number that the column parity cannot see. With the offset every such
line moves an odd number of sources out of some tree in some step.

Each group puts one injected source in every tree, so every injection gate
and every f-rail multiplexer input is seen at a root, and every select and
check input takes both values. In the walk part (steps 84 to 147) the
register block loads its select and injection copies flipped, so the lines
from those copies take both values too. The code bits count only while the
fail-stop bit is 0, which is why the masks flip them apart from the
fail-stop bit. The fault unit raises the flip and walk requests one step
ahead, because the copies are registers. In step 147 the first drive alone
requests a walk of source 2, and both drives request the repair hold-off
for the next cycle, so the gate line of source 2 differs from its check
exactly as in a repair. The check of that cycle is dropped only if both
rails of the hold-off rise, so a hold-off that cannot rise is found in
every sweep. While the sweep runs, fail-stop copy 0
follows a second flag decode in place of the fail-stop root, because the
trees then hold swept sources. That decode takes the source pairs through
multiplexers, ORs in the configured injection and selects the sources with
``i_stop_check``. It shares no gate or register with the flags that set
copy 1, so both copies react within 2 cycles during the sweep as well, and
a stuck flag of one copy leaves the other working.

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
     - Sticky until block reset. Set by the fail-stop root (the second
       flag decode during the sweep and under the repair hold-off), a
       checker fault or a non-code ``i_failstop_req``.
   * - ``o_failstop[1]``
     - c + 2
     - Sticky until block reset. Set by the configured fail-stop flags, a
       checker fault or a non-code ``i_failstop_req``.
   * - ``o_failstop_next``
     - c + 1
     - The OR of the next values of both fail-stop registers. The system
       ports stop admitting on it, one cycle ahead of ``o_failstop``.

The two fail-stop registers, the tree roots and the fence and comparator
copies carry the ``keep`` attribute, for the reason given in section 3.2.
Configuration is locked by the register block.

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
     - A flip of each of the 591 bits gives non-code alarms on both copies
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
       every four-cycle window outside the sweep with healthy sources
   * - ``selftest_tcm_compare``
     - One bank's check-bit compare held at agree, then at differ, fails
       the test, and the released compare passes
   * - ``selftest_admit_closed``
     - ``o_admit[1]`` held at 0 fails the open steps
   * - ``selftest_reopen_stuck``
     - The reopen term of copy 0 held at 0 fails the test
   * - ``selftest_reopen_line``
     - Reopen line 1 held at 1 reopens on line 0 alone and fails the test
   * - ``selftest_word_decode``
     - The word 1 decode of copy 0 and the word 0 decode of copy 1, each
       held at its healthy value, fail the test
   * - ``selftest_failstop_line``
     - Fail-stop line 1 held at 0 in the fence fails the test
   * - ``selftest_close_stuck``
     - The recover close held at 0 fails the test
   * - ``selftest_restart``
     - A second start pulse in a running test is ignored, and the test
       keeps its 24 cycles and passes
   * - ``sweep_pass``
     - Three sweeps with healthy sources leave status, interrupt, NMI,
       recover and fail-stop quiet
   * - ``sweep_reaction``
     - A recover source and a fail-stop source raised during the sweep take
       their configured reactions
   * - ``sweep_select_stuck``
     - A select held at its configured value gives fail-stop in the sweep
       and not before
   * - ``sweep_check_stuck``
     - A check code held at its configured value does the same
   * - ``sweep_inject_stuck``
     - An injection gate held at 0 does the same
   * - ``sweep_leaf_stuck``
     - The f-rail input of a leaf multiplexer that the configuration blocks,
       held at 1, does the same
   * - ``selftest_recover``
     - A recover request in step 4, 12 or 21 ends the test without a
       verdict and with no fail-stop, the source alarms stay masked for the
       next 3 cycles, and the pins stay stopped through the
       recovery's own passing test until the sequencer's reopen
   * - ``sweep_copy_split``
     - With the fail-stop flag register of copy 1 held at 0, source 11
       raised in sweep step 40 sets fail-stop copy 0 within 2 cycles
   * - ``sweep_timer``
     - Sweeps start one period apart (200 cycles) or back to back (period
       10), every sweep runs 148 steps, and start pulses during a sweep are
       ignored
   * - ``sweep_copy_stuck``
     - The select copy line of source 5, the check copy line of source 40 or
       the injection copy line of source 9, each held at its configured
       value, gives fail-stop with no status bit, and only after the walk
       part has begun (``+copy=select``, ``check`` or ``gate``)
   * - ``sweep_walk_reaction``
     - A recover, an interrupt and a fail-stop source raised in the walk
       part give the recover pulse after one cycle and the status,
       interrupt and both fail-stop copies after two
   * - ``sweep_hold_stuck``
     - The register block's repair hold-off held at its quiet value on the
       t rail, the f rail or both gives fail-stop with no status bit after
       the sweep's hold-off test (``+rail=t``, ``f`` or ``both``)

The ``selftest_*`` tests except ``selftest_restart`` feed the self-test
source into the fault unit at fail-stop and require fail-stop with that
source in the status and stopped pins. The ``sweep_*`` stuck tests require
fail-stop with no status bit. The testbench drives the sweep period, and a
start pulse sets it to 0 for one cycle. All 33 tests pass in the simulator,
``sweep_copy_stuck`` and ``sweep_hold_stuck`` in each of their three cases
(``make test TESTS=unit.cmp.<name>``). The first 14 also passed under
Verilator 5.052 (``--binary --timing --assert``) before the self-test was
extended, and the new ones were not run there. The units were also synthesized on their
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

The ``hwd_fcu`` figures were taken before the walk part, the second sweep
drive and the repair hold-off were added, and have not been repeated since.

The stuck-at coverage of the comparator tree, the fence gate with its term
joins, the fault unit trees, the register block's select multiplexers and
the TCM check-bit compare within one self-test period is measured by
``make stuckat`` and described in the stuck-at coverage document. It was
99.02% overall before the select lines were taken from the register copies,
98.99% of 40,936 faults after it, three faults short of the target of 99%,
and is 99.05% of 41,056 faults with the offset sweep codes. The cell counts and areas above were taken before the
fence terms and the fault unit column check were duplicated and before the
self-test was extended, and were not measured again.

3.8 Comparator with three cores
-------------------------------

With ``CORES`` = 3 each comparator copy registers the vectors of cores 0, 1
and 2, forms its own bitwise majority of them and reduces three trees, one
per core. The tree of core N takes the pairs (vector N, inverted majority),
so it gives a code word exactly when core N agrees with the copy's
majority. Copy 1 stores all three vectors inverted and forms the majority
of the inverted vectors, which is the inverted majority. The vector
registers and both majorities carry the ``keep`` attribute. Core 0's tree
is the tree of the 2-core build with the majority in place of core 1's
vector. With ``CORES`` = 2 (the default) the generate blocks for the third
core are left out, and the unit is the one of sections 3.2 and 3.3.

The ports added for three cores are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 10 15 55

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_c``
     - in
     - ``CMP_W``
     - Core 2's output vector, ignored with two cores
   * - ``i_mask[k]``
     - in
     - 3
     - Cores that sequencer copy k sets aside (masked or retired), ignored
       with two cores
   * - ``o_minor[k]``
     - out
     - 3
     - Minority core named by copy k, one-hot, 0 for a pass, a no majority
       and with two cores
   * - ``o_alarm[k]``
     - out
     - ``tr_t``
     - No-majority word of copy k, in place of the mismatch alarm

The verdict stage of copy k reads the three words of its own trees and the
three of the other copy. A core is named by a copy when its word is
non-code. The stage applies the verdict table of section 11.3 of the
interface specification to its own names, the other copy's names and the
cores it sets aside, and registers the result. The no-majority word is
(1, 0) for a pass or a minority and (0, 0) for a no majority, so the fence
and sources 0 and 1 read it as they read the mismatch alarm. A copy sets
aside the cores of ``i_mask[k]`` and the core of its own registered
minority. The named core is therefore set aside from the next verdict on,
one cycle before the sequencer's mask holds it.

The timing of one vector is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Event
   * - T
     - Vectors on ``i_a``, ``i_b`` and ``i_c``
   * - T + 1
     - Vector registers of both copies hold them, and both majorities are
       formed
   * - T + 2
     - Pipeline registers of the six trees hold levels 1 to 5
   * - T + 3
     - No-majority words and ``o_minor`` are registered, and admission of
       both fence copies is low for a no majority
   * - T + 4
     - Both fence copies are closed after a no majority

3.8.1 Self-test with three cores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The self-test takes 38 cycles. Steps 0 to 12 load as in section 3.3, with
core 2 loading core 0's value. From step 13 on the loads drive the verdict
stage through every row of its table, and the loads are live from step 34.
The loads are given in the following table, where "both" means the same
load in both copies.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Step
     - Load (code pattern of phase step mod 4)
     - Verdict expected three steps later
   * - 13
     - core 0 inverted in copy 0 only
     - no majority, the copies disagree on core 0
   * - 14
     - core 0 inverted in both, copy 0 masks core 2
     - no majority in copy 0, minority of core 0 in copy 1
   * - 15
     - core 2 inverted in copy 1 only
     - no majority, the copies disagree on core 2
   * - 16, 20, 22, 24, 26
     - one core inverted in both (0, 2, 1, 2, 1)
     - minority of that core, in copy 0 only at step 20, where copy 1
       still sets core 2 aside
   * - 17, 19, 21, 23
     - one core inverted in both, with a mask in one copy
     - no majority in one copy and a code word in the other
   * - 25, 27
     - the core of the minority just named inverted again
     - pass, because the core is set aside
   * - 18, 31 to 33
     - code pattern only
     - pass
   * - 28, 29, 30
     - two cores inverted in both, each on its own third of the leaves
       (0 and 1, 0 and 2, 1 and 2)
     - no majority, two cores named
   * - 34 to 37
     - live vectors
     - none checked after step 36

Cores 0 and 2 are inverted in three different code phases of each copy,
and the ``ZEROS`` and ``ONES`` loads outvote core 1 at both values, so every
majority leaf sees each core outvoted at both values. The test mask and the
flip travel with the load through two registers (``ctl_reg``, ``ctl_vote``)
and reach the verdict stage together with the words of that load. The test
mask replaces ``i_mask`` only for test loads, so a masked or retired core
does not change the verdicts of the test, and the live loads of steps 34 to
37 meet ``i_mask`` again. A flipped alarm word has both rails inverted,
which keeps its code state. Loads 1 and 2 flip the code words of copy 0 and
copy 1 that the open steps 4 and 5 admit, and loads 19 and 23 flip the
non-code word of copy 0 and copy 1.

The checks run from step 3 to step 36 and compare the no-majority words,
the registered names and the minority of each copy with the row. The fence
terms are placed so that the one-copy words reach an open fence. The reopen
terms of steps 19, 21, 23, 25, 27, 29 and 34 are followed by the one-copy
non-code words of steps 20, 22, 24 and 26, by the fail-stop pulses of steps
28 (copy 0) and 30 (copy 1), and by the recover close of step 35, which is
also an open step. ``o_gate_test`` is high from step 4 to step 36. The TCM
check-bit pairs keep steps 4 to 13. ``o_minor`` is held at 0 from step 3 to
step 36 and for 3 cycles after an abort, so a test minority never reaches
the sequencer. The last test loads leave no minority behind, so the first
live verdict sets no core aside.

Note that every reopen step and fail-stop step carries code words in both
copies, because a non-code word in a reopen step would keep the fence
closed and hide the term that follows. The two-name steps fall where the
fence is closed after the fail-stop of step 30.

A tree held at equal misses its inverted core, a majority bit held at
either value names all three cores of that copy in a step where the bit
has the other value, a verdict stage that hides a no majority leaves a code
word where a non-code word is expected, and a lost set-aside, mask or
two-name decode turns an expected pass or no majority into a minority.

3.8.2 Verification with three cores
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench holds a second comparator with ``CORES`` = 3, its own
fence and its own bank compares. A model in the testbench forms the names
from the bitwise majority of the shown vectors, applies the verdict table
to the names of both copies and the set-aside cores, and checks both
no-majority words and both minorities in every cycle. A tree word forced
in one copy adds or hides a name in the model of that copy. The tests are
listed in the following table, and all of them pass in the simulator.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Checks
   * - ``tmr_verdict_table``
     - Every set of named cores under no mask and a mask on each core,
       with one to three flipped bits per core. Admission is low in the
       verdict cycle and the fence closes exactly on a no majority.
   * - ``tmr_verdict_random``
     - 4,000 cycles of random faults in up to three cores, on own or
       shared bits, with random masks that may differ between the copies
   * - ``tmr_copies_disagree``
     - Each of the six tree words forced to non-code with equal vectors,
       and to code while its core is the minority, gives a no majority in
       both copies
   * - ``tmr_set_aside``
     - A minority followed by a difference of the same core passes, and by
       a difference of another core gives a no majority
   * - ``tmr_selftest_pass``
     - The self-test takes 38 cycles and passes with no mask and with each
       core masked, keeps the alarms toward the fault unit masked and no
       minority on ``o_minor``, and the verdicts are checked again after
       it
   * - ``tmr_selftest_tree_stuck``
     - Each of the six tree words forced to (1, 0) fails the test and
       raises ``o_src_test``, and the released tree passes
   * - ``tmr_selftest_major_stuck``
     - Bits 0, 137, 250 and 379 of each majority, forced to 0 and to 1,
       fail the test, and the released bit passes
   * - ``tmr_cell_cover``
     - Every cell of the six trees sees all four code words during one
       self-test (2,274 cells)
   * - ``tmr_selftest_vote_stuck``
     - The minority register, the test mask and the two-name decode of
       each copy, each held at 0, fail the test with no mask and with core
       0 masked, and the released line passes
   * - ``tmr_selftest_word_hidden``
     - The alarm word of each copy held at code in the checked steps of
       the two-name loads (31 to 33), where the other word keeps the fence
       closed, fails the test with no admission in those steps and raises
       ``o_src_test``, and the released word passes

The watch module of section 3.7 counts the cells of the 3-core comparator
apart from those of ``cell_cover``. The stuck-at coverage of the 3-core comparator
is measured by ``make stuckat CORES=3`` (``doc/stuckat.rst``, section 1.8),
and the unit has not been synthesized with three cores.
