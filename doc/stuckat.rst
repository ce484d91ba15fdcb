1. Stuck-at Coverage
====================

The comparator, the fence gate and the fault unit check the two cores and
the rest of the block, and their own checking logic is tested while the
block runs. The comparator self-test runs at every epoch close and
otherwise every 4,096 cycles. It applies four equal pattern pairs, which
give every two-rail checker cell all four code-word inputs, then two
complementary patterns. It presents a test valid to both fence gating
stages in the two steps with non-code alarms and in the first step of the
closed fence. The fault unit inverts both rails of every source with a
two-bit leaf phase, so that every cell of its five reaction trees sees the
same four code-word inputs every four cycles. A source not configured for a
tree gives that tree the inverted column, and every code root is compared
with the parity of its leaves every cycle.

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
     - Fan-in cone of ``o_gate_probe`` in ``hwd_fence``: the alarm decode,
       close, reopen and fail-stop terms and the fail-stop register of each
       copy, both state copies, admission and probes
     - ``o_gate_probe`` of both copies
   * - Fault unit
     - Fan-in cone of the five tree roots and the column check in
       ``hwd_fcu``: leaf phase register and column decode, leaf inversion,
       injection gate, both reaction decodes, leaf select, five trees of 64
       leaves and five parity trees
     - Two-rail roots at the input of ``root_error_r`` and
       ``column_error`` at the input of ``column_error_r``

Copy 1 of the comparator has the same tree and is not measured separately.
The fault unit is further divided into three regions. The reaction trees
are every line after the gates that form the tree leaves, the column
compare included. The reaction select is both reaction decodes up to the
select and idle nets. The leaf region is the rest, which holds the leaf
phase, the injection gate and the parity trees.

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
       step 9. The test valid is high in steps 7 to 9, and reopen and
       fail-stop are low
     - Either probe high in steps 7 to 9
   * - Fault unit
     - Leaf phases 0 to 3, every source at ``TR_OK``, no injection, and
       the reactions at their register reset values
     - A non-code root or a column error in any of the four cycles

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

The figures measured by ``make stuckat`` are given in the following table.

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
     - 202
     - 28
     - 13.86%
     - 173
     - 1
   * - Fault unit, reaction trees
     - 10,190
     - 10,140
     - 99.51%
     - 50
     - 0
   * - Fault unit, leaf phase, injection and parity
     - 5,292
     - 4,160
     - 78.61%
     - 919
     - 213
   * - Fault unit, reaction select
     - 7,168
     - 2,432
     - 33.93%
     - 4,571
     - 165
   * - All
     - 35,178
     - 29,013
     - 82.47%
     - 5,786
     - 379

The target of 99% is not met. The comparator tree and the fault unit
reaction trees meet it on their own. The fence gate has few faults, and
most of its undetected ones hold a copy closed or sit on inputs that stay
idle through the test, so only the recover close stuck at 0 is unsafe. The
shortfall lies in the reaction decodes of the fault unit, whose static nets
cannot be fully excited in one configuration, and in the blocked data
inputs of the leaf multiplexers.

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
   * - Fence idle inputs
     - Fail-stop, reopen and the recover close stay low through the test,
       so a fault that holds one of these terms at its idle value is not
       excited. Reopen stuck at 1 reopens the fence only after the test
       window.
   * - Fence alarm decode
     - Both alarm words are non-code in steps 7 and 8, so either word
       closes and blocks a copy alone, and a fault on the decode of one
       word is masked by the other.
   * - Fault unit static configuration
     - The reaction codes, both reaction decodes and the select and idle
       nets keep their values, so a fault that holds such a net at its
       value is not excited. A stuck bit of ``i_react`` changes both
       decodes alike and gives another valid configuration.
   * - Fault unit blocked leaf rails
     - The f-rail multiplexer of a tree leaf passes the f rail for the tree
       a source is configured for and the t rail for the other four trees,
       so the other data input of each multiplexer is never observed.
   * - Fault unit static sources and injection
     - The source pins and the injection enables keep their healthy values.
       A rail stuck at its healthy value and an injection enable stuck at 0
       are not excited, and the injection data input of the f rail is never
       selected.
   * - Fault unit root decode
     - The non-code decode of each root reaches the measured cone only
       through the gate of the column check. It is low for a healthy root,
       and a fault on it or on its inputs leaves the roots and the column
       check unchanged.
   * - Fault unit phase decode
     - A stuck phase bit or column net inverts both rails of a leaf, which
       stays a code word. The tree and its parity see the same leaf, so the
       column check agrees.

1.6 Limits
----------

The alarm registers, the comparator input registers, the self-test verdict
logic, the fail-safe pins and the fault unit detection stage are outside the
measured netlists. The fault unit is measured in its reset configuration
only, and a fault whose effect depends on the configuration is classed for
that configuration. Every static net of the reaction decodes has one
polarity that cannot be excited in that configuration, which bounds the
figure of the fault unit well below the target while the configuration
logic lies inside the measured cone.
