1. Stuck-at Coverage
====================

The comparator, the fence gate and the fault unit check the two cores and
the rest of the block, and their own checking logic is tested while the
block runs. The comparator self-test runs at every epoch close and
otherwise every 4,096 cycles. It applies four equal pattern pairs, which
give every two-rail checker cell all four code-word inputs, then two
complementary patterns, and it presents a test valid to both fence gating
stages while the fence is closed. The fault unit inverts both rails of
every leaf with a two-bit leaf phase, so that every cell of its five
reaction trees sees the same four code-word inputs every four cycles.

The requirement is that at least 99% of single stuck-at faults in the
comparators, fence gates and alarm trees are detected within one self-test
period, measured by kyupy on a Yosys netlist. ``make stuckat`` runs the
measurement. It installs kyupy 0.0.6 and numba from PyPI
(``dv/stuckat/requirements.txt``) into a virtual environment under
``build/stuckat``, because kyupy 0.0.6 needs Python 3.12 or later. The
make target fails only when the measurement cannot run (a missing tool, a
netlist that does not parse, a crash, or a fault-free netlist that fails its
own test), and a figure below 99% is printed as such.

1.1 Netlists
------------

Yosys reads the RTL through ``read_slang``, flattens each structure and maps
it to simple gates and plain flip-flops without ``abc``. The checker cells
keep their own gates and the RTL net names, which name the undetected
faults. Synchronous resets become gates in front of the flip-flops. The
structures are listed in the following table.

.. list-table:: Structures measured
   :header-rows: 1
   :widths: 18 32 50

   * - Structure
     - Netlist
     - Observation point
   * - Comparator tree
     - Tree ``u_tree0`` of ``hwd_cmp`` at full width (``CMP_W``, 380
       leaves), with its pipeline register after level 5
     - Two-rail root at the input of the alarm register
   * - Fence gate
     - Fan-in cone of ``o_gate_probe`` in ``hwd_fence``: alarm decode,
       close and reopen terms, both state copies, fail-stop register,
       admission and probes
     - ``o_gate_probe`` of both copies
   * - Fault unit
     - Fan-in cone of the five tree roots in ``hwd_fcu``: leaf phase
       register and column decode, injection gate, leaf inversion,
       reaction decode and leaf select, five trees of 64 leaves
     - Two-rail roots at the input of ``root_error_r``

Copy 1 of the comparator has the same tree and is not measured separately.
The fault unit is further divided into three regions. The reaction trees
are every line after the leaf select multiplexers, the reaction select is
the fan-in of their select pins, and the leaf region is the rest.

Registers are handled as follows. The comparator tree register is clocked
once with each pattern held, so the two stages act as one combinational
block. The fence is simulated cycle by cycle through the test window, with
its three state flip-flops carried from cycle to cycle. The leaf phase
register of the fault unit is a pseudo input set to each of its four
values.

1.2 Fault Model
---------------

Every line of each netlist carries a single stuck-at-0 and a single
stuck-at-1 fault. A line is the stem of a net and, where the net has more
than one reader, each of its branches. The list is not collapsed. Inputs
of the structures and constant tie-offs are faulted like any other net.
Clock pins are not faulted, because the simulator does not evaluate them.

1.3 Patterns
------------

The patterns are exactly those that the design applies within one
self-test period. They are given in the following table.

.. list-table:: Patterns and detection
   :header-rows: 1
   :widths: 18 50 32

   * - Structure
     - Patterns
     - Detected when
   * - Comparator tree
     - Four equal pattern pairs, in which leaf k carries the code word of
       its column bit (root column 1100, split as ``hwd_tr_tree_pkg``
       splits it), then the complements a = 0 (every leaf 00) and a = 1
       (every leaf 11)
     - A non-code root for an equal pattern, or a code root for a
       complement
   * - Fence gate
     - Ten cycles from an open fence, with the alarm words of the test
       steps: code for steps 0 to 6, 00 and 11 for steps 7 and 8, code for
       step 9. The test valid is high in step 9 only, and reopen and
       fail-stop are low
     - Either probe high in step 9
   * - Fault unit
     - Leaf phases 0 to 3, every source at ``TR_OK``, no injection, and
       the reactions at their register reset values
     - A non-code root in any of the four cycles

The code patterns computed by the script were checked once against
``CODE_PATTERN`` of ``hwd_cmp`` as Yosys evaluates it, and all four match.

Every undetected fault is also run through a random mission-mode stimulus
with a fixed seed. It is counted as unsafe when the faulty observation
point reports an error-free state where the fault-free one reports an
error, and as safe otherwise. For the trees this is a code root where the
fault-free root is non-code, over 512 random patterns of which half carry
one failing leaf or source (injections included). For the fence it is
admission by both copies where the fault-free gate blocks, over 64
sequences of 200 cycles with 5% non-code alarm words, reopen in 10% of the
cycles, a recover close in 2% and a sticky fail-stop. The classification is
a simulation and not a proof.

1.4 Results
-----------

The measured figures are given in the following table.

.. list-table:: Stuck-at coverage within one self-test period
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - Structure
     - Faults
     - Detected
     - Coverage
     - Safe
     - Unsafe
   * - Comparator tree
     - 12,326
     - 12,253
     - 99.41%
     - 73
     - 0
   * - Fence gate and probe
     - 134
     - 22
     - 16.42%
     - 104
     - 8
   * - Fault unit, reaction trees
     - 10,100
     - 10,100
     - 100.00%
     - 0
     - 0
   * - Fault unit, leaf phase and injection
     - 3,886
     - 2,124
     - 54.66%
     - 1,432
     - 330
   * - Fault unit, reaction select
     - 8,576
     - 0
     - 0.00%
     - 7,341
     - 1,235
   * - All
     - 35,022
     - 24,499
     - 69.95%
     - 8,950
     - 1,573

The target of 99% is not met. The checker trees meet it on their own, and
the shortfall lies in the fence gate and in the leaf logic of the fault
unit.

1.5 Undetected Faults
---------------------

``make stuckat`` prints every undetected fault and writes the list to
``build/stuckat/undetected.txt``, one fault per line as region, net (with
the reading cell and pin for a branch), polarity and class. The undetected
faults fall into the groups below.

.. list-table:: Undetected faults by cause
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Cause
   * - Comparator reset path
     - The reset multiplexers in front of the tree register (select stuck
       at 1, reset constants) and ``i_rst_n`` stuck at 1 change nothing
       outside reset.
   * - Fence held closed
     - A fault that closes a copy, or keeps it closed, leaves the probe
       low. One copy admitting alone is also safe, because a transfer
       needs both copies.
   * - Fence shared terms
     - The alarm decode, the fail-stop term, the recover close
       (``i_close``) and the reopen term are computed once and read by both
       copies, and the gate test runs for one cycle with code alarms and no
       fail-stop. Reopen stuck at 1, either admission term stuck open, and
       fail-stop or recover close stuck at 0 open both copies and are not
       seen.
   * - Fault unit reaction select
     - A healthy leaf and an idle leaf carry the same phased code word, so
       the reaction decode and the leaf select never change a root while
       every source is healthy. A select stuck at the idle leaf hides that
       source from its tree. Its error then reaches fail-stop through the
       compare of roots with source flags, not the configured reaction.
   * - Fault unit unselected branches
     - A phased leaf feeds the select of all five trees, and four of those
       branches, with the idle leaf branch of the fifth, are not selected
       in the measured configuration.
   * - Fault unit static leaf inputs
     - The source pins, the injection gate and the injection enable lie
       before the leaf inversion and stay static. A rail stuck at its
       healthy value, or an injection that no longer forces the pair, is
       not seen.
   * - Fault unit phase decode
     - A stuck phase bit or column net still gives every leaf a valid code
       word, so the roots stay code.

1.6 Limits
----------

The alarm registers, the comparator input registers, the self-test verdict
logic, the fail-safe pins and the fault unit detection stage are outside the
measured netlists. The fault unit is measured in its reset configuration
only, and a fault whose effect depends on the configuration is classed for
that configuration.
