1. Stuck-at Coverage
====================

The comparator, the fence gate and the fault unit check the two cores and
the rest of the block, and their own checking logic is tested while the
block runs. The comparator self-test runs at every epoch close and
otherwise every 4,096 cycles, and takes 24 cycles. It applies four equal
pattern pairs, which give every two-rail checker cell all four code-word
inputs, then the two complementary patterns to each copy in turn. In the
same window it drives every close, reopen and fail-stop term of both fence
copies and checks, with a test valid at both gating stages, that each copy
admits where the fence must be open and blocks everywhere else. Every
4,096 cycles (the self-test period) the fault unit also runs a 148-cycle
sweep on its own timer, in which the register block presents every
reaction code on every source, with source i offset by i mod 7 so that
the sources do not all hold the same code. It then injects the sources in
groups of five, one to each reaction tree, and finally walks its own select and
injection copies through flipped values (the walk part). In the cycle
after the sweep the injection line of source 2 alone is flipped and the
register block's repair hold-off must drop the check of that cycle, as it
does after a repair of a select or injection copy. The fault
unit inverts both rails of every source with a two-bit leaf phase, so that
every cell of its five reaction trees sees the four code-word inputs every
four cycles. Every root is compared with the state its sources give and,
when it is a code word, with the parity of its leaves, in every cycle.
Within the comparator self-test the compare of the two TCM check-bit sets
in every bank is also given two equal and eight differing pairs.

The requirement is that at least 99% of single stuck-at faults in the
comparators, fence gates and alarm trees are detected within one self-test
period, measured by kyupy on a Yosys netlist. The TCM check-bit compare is
measured with them. ``make stuckat`` runs the
measurement, and ``make stuckat CORES=3`` runs it on the 3-core build
(section 1.8). It installs kyupy 0.0.6 and numba from PyPI
(``dv/stuckat/requirements.txt``) into a virtual environment under
``build/stuckat``, because kyupy 0.0.6 needs Python 3.12 or later. The
make target fails when the measurement cannot run (a missing tool, a trace
or netlist that does not parse, a crash, or a fault-free netlist that fails
its own test) and when the figure is below 99%. It prints the figure in
both cases.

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
     - Fan-in cone of ``o_gate_probe`` in ``hwd_fence`` behind the OR
       gates that join the test's reopen, fail-stop and close terms with
       the sequencer's reopen, the fault unit's fail-stop and its recover
       pulse, as ``hwd_dcls`` joins them (``dv/stuckat/stuckat_fence.sv``):
       the joins, the alarm decode, close, reopen and fail-stop terms and
       the fail-stop register of each copy with its test gate, both state
       copies, admission and probes
     - ``o_gate_probe`` of both copies
   * - Fault unit
     - Fan-in cone of the five tree roots and the column check in
       ``hwd_fcu``: leaf phase register and column decode, leaf inversion,
       injection gate, the select decode and the check decode with their
       inputs, leaf select, five trees of 64 leaves and five parity trees
     - Two-rail roots at the input of ``root_error_r`` and
       ``column_error`` at the input of ``column_error_r``
   * - Select paths
     - Fan-in cone of ``o_select``, ``o_select_check``, ``o_gate_inject``
       and ``o_gate_check`` in ``hwd_regs``, from the copy registers of the
       select and injection fields, whose outputs (``select_r``,
       ``check_inv_r``, ``gate_r``, ``gate_inv_r``) become inputs with no
       gate between them and the registers: the 512 sweep multiplexers, the
       inverters of the check copies and the sweep code selects of both
       drive sets
     - The fault unit's observation points, through the fault-free fault
       unit netlist
   * - Repair hold-off
     - Fan-in cone of ``checker_fault`` and ``stop_root`` in ``hwd_fcu``,
       cut at the detection registers (``line_error``, the joined line
       checks, becomes an input with them) and taking the hold-off pair
       ``i_repair_hold`` as input: the select that drops the line checks
       and checks the pair, and the fail-stop root select of copy 0
     - ``checker_fault`` and ``stop_root``, either of which sets a
       fail-stop copy
   * - TCM check-bit compare
     - Fan-in cone of ``o_differ`` in ``hwd_tcm_check_cmp``, cut behind the
       self-test selects at ``compare_a`` and ``compare_b``, which become
       inputs: eight exclusive-OR gates and an OR tree
     - ``o_differ``

Copy 1 of the comparator has the same tree and is not measured separately,
and the compares of the eight TCM banks are one module, of which one copy
is measured.
The fault unit is further divided into three regions. The reaction trees
are every line after the gates that form the tree leaves, the column
compare included. The reaction select is the select and check decodes from
their inputs up to the select and idle nets. The leaf region is the rest, which holds the leaf
phase, the injection gate and the parity trees.

Registers are handled as follows. The comparator tree register is clocked
once with each pattern held, so the two stages act as one combinational
block. The fence is simulated cycle by cycle through the test window, with
its four state flip-flops carried from cycle to cycle from an open fence.
The leaf phase register of the fault unit is a pseudo input set to the
value it holds in each traced cycle. The select paths are
combinational, and their outputs under each fault drive the fault-free
fault unit netlist in the same cycle. The repair hold-off and the
check-bit compare are combinational.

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
self-test period. The simulator runs the comparator, the fence, the fault
unit and the register block at its reset configuration, connected as in
the block, through one self-test from an open fence
(``dv/stuckat/tb_trace.sv``), and prints the inputs of each measured
structure in every cycle together with the test's own expectation. The
measurement reads this trace and fails when the fault-free test does not
pass or the fault-free netlist does not match the expected gate states.
The patterns are given in the following table.

.. list-table:: Patterns and detection
   :header-rows: 1
   :widths: 18 50 32

   * - Structure
     - Patterns
     - Detected when
   * - Comparator tree
     - The distinct leaf vectors of copy 0 whose alarms the test checks:
       the four code patterns and the complements a = 0 (every leaf 00) and
       a = 1 (every leaf 11)
     - The root is code where the fault-free root is non-code, or the
       reverse
   * - Fence gate
     - The 24 cycles of the test window with the traced alarm words, the
       sequencer, fault unit and test terms before their joins, and the
       test fail-stop and test valid inputs
     - Either probe differs from the expected gate state in a step with the
       test valid high
   * - Fault unit
     - The 148 sweep cycles and the four cycles after them, with healthy
       sources, the traced select codes, check codes and gate injections,
       and the traced leaf phase
     - A root whose code state differs from the fault-free root, or a
       column error, in any of the 152 cycles but the one whose checks the
       hold-off drops
   * - Select paths
     - The same 152 cycles, with both traced sweep drive sets and the
       traced contents of the select and injection copies
     - A root whose code state differs from the state that the faulty
       select codes and gate check bits give with the source flags, or a
       column error, in the same 151 cycles
   * - Repair hold-off
     - The same cycles, each with the traced hold-off pair, joined line
       checks, sweep flag, second flag decode and roots at the detection
       registers
     - Either output high in any cycle
   * - TCM check-bit compare
     - The ten pairs that reach the compare in the test window
     - ``o_differ`` differs from the verdict that the test expects for the
       pair

For faults inside the fault unit, the fault-free root states stand for the
flags of the design, which are computed from the source rails and the gate
check inputs outside the measured netlist. For faults in the select
paths the expected states are computed from the faulty outputs, as
the design computes its flags from its select and gate check inputs. A
fault that moves a select code or a gate injection together with its
check is therefore not counted as detected.

Every undetected fault is also run through a random mission-mode stimulus
with a fixed seed. It is counted as unsafe when the faulty observation
point reports an error-free state where the fault-free one reports an
error, and as safe otherwise. For the trees this is a code root where the
fault-free root is non-code, over 512 random patterns of which half carry
one failing leaf or source (injections included). For the fence it is
admission by both copies where the fault-free gate blocks, over 64
sequences of 200 cycles with 5% non-code alarm words, a sequencer reopen
in 10% of the cycles, a recover pulse in 2% and a sticky fail-stop. For
the check-bit compare it is agreement where the fault-free compare reports
a difference, over 512 random pairs of which half differ in one bit. For
the repair hold-off it is both outputs low where the fault-free netlist
raises one, over 512 random patterns with the hold-off raised in a tenth of
them. The fault unit and the select paths are run in the reset
configuration for this, with the sweep off. The classification is a simulation
and not a proof.

1.4 Results
-----------

The figures that ``make stuckat`` measured before the select lines were
taken from the copy registers are given in the following table. At that
time the select netlist was cut behind the repair multiplexers, and the
repair hold-off did not exist.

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
   * - Fence gate, probe and term joins
     - 250
     - 209
     - 83.60%
     - 40
     - 1
   * - Fault unit, reaction trees
     - 10,190
     - 10,170
     - 99.80%
     - 20
     - 0
   * - Fault unit, leaf phase, injection and parity
     - 5,292
     - 5,120
     - 96.75%
     - 90
     - 82
   * - Fault unit, reaction select
     - 8,064
     - 8,064
     - 100.00%
     - 0
     - 0
   * - Register block select multiplexers
     - 4,724
     - 4,630
     - 98.01%
     - 94
     - 0
   * - TCM check-bit compare
     - 62
     - 62
     - 100.00%
     - 0
     - 0
   * - All
     - 40,908
     - 40,508
     - 99.02%
     - 317
     - 83

That figure met the target of 99% with 9 faults to spare. The measurement
took about 25 minutes with two worker processes (``JOBS=2``), which is up
to 50 minutes of processor time and more than the 800 s of wall time that
CI gives it on two cores. The TCM check-bit compare added 62 faults, all detected by
the ten pairs of the test.
Every unsafe fault of the fault unit holds a source rail at its healthy
value, which no test inside the fault unit can excite. The unsafe fence
fault is the recover pulse stuck at 0 ahead of its join.

The figure before the walk part was 96.53% on 40,148 faults. The walk part
lets every line from the select and injection copies take both values, and
the second sweep drive and the gate check input add 698 faults to the
select multiplexers. The change of their detection rule from the traced
root states to the states that the faulty outputs give no longer counts a
sweep injection or code that changes together with its check as detected,
because the design's flags follow such a fault.

The rebuilt design, with the select netlist starting at the copy
registers and the repair hold-off measured as a structure of its own, gives
the figures in the following table (``make stuckat``, ``JOBS=2``). The run
took 70 minutes on a machine with a load average near 30 and 1,191 s of
processor time, more than the 800 s of wall time that CI gives it on two
cores.

.. list-table:: Stuck-at coverage of the rebuilt design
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
   * - Fence gate, probe and term joins
     - 250
     - 209
     - 83.60%
     - 40
     - 1
   * - Fault unit, reaction trees
     - 10,190
     - 10,170
     - 99.80%
     - 20
     - 0
   * - Fault unit, leaf phase, injection and parity
     - 5,292
     - 5,120
     - 96.75%
     - 90
     - 82
   * - Fault unit, reaction select
     - 8,064
     - 8,064
     - 100.00%
     - 0
     - 0
   * - Register block select paths
     - 4,724
     - 4,630
     - 98.01%
     - 94
     - 0
   * - Fault unit repair hold-off
     - 28
     - 16
     - 57.14%
     - 3
     - 9
   * - TCM check-bit compare
     - 62
     - 62
     - 100.00%
     - 0
     - 0
   * - All
     - 40,936
     - 40,524
     - 98.99%
     - 320
     - 92

That first measurement of the rebuilt design missed the target by three
faults (409 undetected were allowed, 412 remained). The select paths kept
their 94 undetected faults, and the 12 of the hold-off made the difference.

In the design as it stands, the code part of the sweep gives source i the
step's code XOR (i mod 7), so a stuck code line no longer moves all 64
sources between the same two trees. The XOR gates add 120 faults to the
select paths. The figures are given in the following table (``make
stuckat``, ``JOBS=2``).

.. list-table:: Stuck-at coverage with the offset sweep codes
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
   * - Fence gate, probe and term joins
     - 250
     - 209
     - 83.60%
     - 40
     - 1
   * - Fault unit, reaction trees
     - 10,190
     - 10,170
     - 99.80%
     - 20
     - 0
   * - Fault unit, leaf phase, injection and parity
     - 5,292
     - 5,120
     - 96.75%
     - 90
     - 82
   * - Fault unit, reaction select
     - 8,064
     - 8,064
     - 100.00%
     - 0
     - 0
   * - Register block select paths
     - 4,844
     - 4,771
     - 98.49%
     - 73
     - 0
   * - Fault unit repair hold-off
     - 28
     - 16
     - 57.14%
     - 3
     - 9
   * - TCM check-bit compare
     - 62
     - 62
     - 100.00%
     - 0
     - 0
   * - All
     - 41,056
     - 40,665
     - 99.05%
     - 299
     - 92

The target of 99% is met with 19 faults to spare (410 undetected are
allowed, 391 remain). Only the select paths changed. Every other structure
gives the same figures as before.

The coprocessor fields widen the compared vector from 380 to 591 bits. The
comparator tree then has 19,190 faults, of which 19,075 are detected
(99.40%, 115 safe, none unsafe), and every other structure gives the
figures of the table above. Of all 47,920 faults 47,487 are detected
(99.10%), so the target of 99% is met with 46 faults to spare (479
undetected are allowed, 433 remain), as measured by ``make stuckat``
(``JOBS=2``).

1.5 Run Time
------------

Each fault is simulated only in the cone of the faulty line, starting from
the stored fault-free state of the same patterns. In a sequential step the
cone also takes in every flip-flop whose faulty value differs from the
fault-free one. For the select paths only the fault unit inputs that the
faulty outputs change are replaced, and a fault that changes no output is
not simulated in the fault unit. The simulator's compiled kernel, which
takes about 50 s of processor time to build, is cached in
``build/stuckat/numba``, and the packages are installed only when
``dv/stuckat/requirements.txt`` has changed. On the netlists of the
earlier design, a sample of about 50 faults of each structure (every fault
of the hold-off and the check-bit compare) gave the same detected and
unsafe verdicts as the full simulation, in a quarter of the time for the
comparator and a seventh for the fault unit and the select paths.

The run times of ``make stuckat JOBS=2`` are given in the following table.
The two-core runs were made under ``taskset -c 4,5`` while the machine ran
other work at a load average of 30 to 40, so their wall times are far above
those of a quiet machine.

.. list-table:: Run time of ``make stuckat JOBS=2``
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Wall time
     - Processor time
   * - Before, 8-core CI run
     - 246 s
     - 1,239 s
   * - Before, two cores
     - stopped after 40 min, the fault simulation not finished
     - 295 s in the fault simulator's three processes by then
   * - After, two cores, new build folder
     - 840 s
     - 155 s
   * - After, two cores, build folder kept
     - 503 s
     - 114 s

The processor time of the new build folder covers the virtual environment,
the package installs and the kernel compile. Measured alone on the same
machine, the virtual environment and the installs from the local package
cache took 20 s of processor time, the kernel compile 53 s, the synthesis
of the netlists 13 s and the trace simulation 1 s. The fault simulation
takes the rest, 70 to 100 s. By the same subtraction it took about 1,150 s
of the 1,239 s before. The processor time now fits the 660 s that CI gives
``make stuckat`` on two cores with room to spare, but the wall time on a
quiet two-core machine has not been measured.

1.6 Undetected Faults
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
   * - Fence sticky fail-stop
     - The sticky copies load only a fail-stop that the test did not drive,
       so a fault that keeps them from setting, or the test gate stuck at
       1, changes nothing in the window. The fault unit's own fail-stop
       outputs are sticky as well.
   * - Fence reset and test valid
     - The reset multiplexers, ``i_rst_n`` and the reset constants change
       nothing outside reset. The test valid stuck at 1 raises the probes
       only in steps that the test does not check.
   * - Fault unit static sources
     - The source rails keep their healthy values, so a rail stuck at its
       healthy value (t at 1 or f at 0) is never excited. Such a fault
       hides a later failure of that source and is classed unsafe where the
       mission run shows it (82 of 128).
   * - Fault unit leaf phase
     - A stuck phase register output moves every leaf to another phase,
       which the parity follows.
   * - Fault unit root decode
     - The non-code decode of each root reaches the measured cone only
       through the gate of the column check. It is low for a healthy root,
       and a fault that holds it low or holds the column check low leaves
       the observed nets unchanged.
   * - Repair hold-off
     - The joined line checks and both fail-stop roots are low in every
       fault-free cycle outside the hold-off, so a fault that holds one of
       them, or an output, at 0 changes nothing in the window. The same
       holds for the fail-stop root select stuck towards the second flag
       decode, and for a branch of the t rail stuck at the value it has in
       every cycle in which the f rail selects that branch. Raising one of
       these nets in a passing test would set a fail-stop copy, so a sweep
       that drives the hold-off both ways cannot show them either. Only a
       test capture of the outputs that does not stop the block could.
   * - Select path sweep codes
     - Synthesis shares one sweep code bit among all sources with the same
       spread code bit and offset bit. A fault on that shared net, on its
       constant inputs or on its spread select branch moves the whole group
       on the select side or on the check side alone. Where that moves an
       even number of sources in and out of each tree, the column parity
       does not change, and the flags follow the faulty select, so the
       roots agree with them (73 faults). A model of the sweep in which each
       such group moves together finds every group with the offset
       2i mod 7 in place of i mod 7. That offset has not been built or
       measured.
   * - Fence term joins
     - The sequencer's reopen, the fault unit's fail-stop and its recover
       pulse are low throughout the test, so each stuck at 0 ahead of its
       join is not excited.

1.7 Limits
----------

The alarm registers, the comparator input registers, the self-test verdict
logic, the fail-safe pins, the fault unit detection stage with the second
fail-stop flag decode, the sweep sequencer and timer of the fault unit and
the configuration registers of the register block are outside the
measured netlists. So are the logic that loads the select and injection
copies with the flip and walk requests, their parity trees, the repair term
and the two hold-off flip-flops that it loads, and the second copy of the
sweep state. The select netlist starts at the copy registers and the
hold-off netlist at the hold-off pair. A stuck flip or walk request line makes one copy differ from its
check, which the column or root check finds, but this is reasoned and not
measured. The fence term joins are measured in a wrapper that
repeats the three join statements of ``hwd_dcls``, not in a netlist of
``hwd_dcls`` itself. The patterns come from one trace that starts with the
fence open and the register block at its reset configuration. The fault
unit and the select multiplexers are classed for unsafe faults in that
configuration only. The self-test selects in front of the check-bit
compare and the register stages that carry the pairs to the banks and the
verdicts back are outside the measured netlist. A select stuck at its
test side is found at the next write, because the pair held outside the
test differs. A line stuck on the mission side of a select acts as a stuck
check bit of that path, which the compare finds at a write whose check bit
differs from the stuck value. Both are reasoned and not measured.

The 3-core build is measured apart, as described in section 1.8.

1.8 Three Cores
---------------

With three cores each comparator copy registers the vectors of cores 0, 1
and 2, forms their bitwise majority and reduces one tree per core, in
which the core's vector is compared with the majority. The verdict stage
of each copy names the cores whose words are non-code and gives the
no-majority word and the minority. ``make stuckat CORES=3`` measures this
logic and the fence gate in ``build/stuckat3``, with the same fault model,
the same detected, safe and unsafe classes and the same target as the
2-core run. The trace is run with ``CORES`` = 3, so the comparator applies
its 3-core schedule (``TRIPLE_SCHEDULE``) with all three cores set to the
same vector and no core masked, and the trace adds the input registers,
the verdict stage of copy 0 and the core mask that the stage reads in
every cycle. The netlists are made by
``dv/stuckat/netlists3.tcl`` as in section 1.1 and are given in the
following table.

.. list-table:: Structures measured with three cores
   :header-rows: 1
   :widths: 18 32 50

   * - Structure
     - Netlist
     - Observation point and detection
   * - Comparator
     - Copy 0 of ``hwd_cmp`` with ``CORES`` = 3, cut at the input
       registers ``copy0_a_r``, ``copy0_b_r`` and ``copy0_c_r``, which
       become inputs: the majority, the leaf inverters and the trees of
       the three cores at full width with their pipeline registers
     - The three roots at the input of the verdict stage. The distinct
       register contents whose names the test checks are applied, and a
       root whose code state differs from the fault-free root is detected,
       because the verdict stage registers the name of every core and the
       test compares the names in every checked step.
   * - Verdict stage
     - Stage of copy 0, cut at the words of both copies
       (``g_triple.word``) and at the core mask behind the test mask select
       (``g_triple.vote_mask``), with the name and minority registers
     - The no-majority flag, which is the alarm of the next cycle, and the
       name and minority registers, simulated cycle by cycle through the
       test window from the traced state. A difference from the fault-free
       values in a checked step is detected.
   * - Fence gate
     - The 2-core fence netlist of section 1.1, since the fence has no core
       count
     - As in section 1.3, with the alarm words and terms of the 3-core test

For the unsafe class the comparator takes 512 random patterns in which the
three cores agree, and in half of them one bit of one core is flipped. A
root that is code where the fault-free root is non-code is unsafe. The
verdict stage runs 64 sequences of 200 cycles with random words, a name in
8% of the words, a 2% chance that copy 1 disagrees on a core, and a core
masked for the whole sequence in a quarter of them. The flag or a minority
bit low where the fault-free stage raises it is unsafe.

The figures measured by ``make stuckat CORES=3`` (``JOBS=1``) are given in
the following table.

.. list-table:: Stuck-at coverage of the 3-core build
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - Structure
     - Faults
     - Detected
     - Coverage
     - Safe
     - Unsafe
   * - Comparator, trees of the three cores
     - 32,034
     - 31,817
     - 99.32%
     - 217
     - 0
   * - Comparator, majority and input registers
     - 10,640
     - 10,640
     - 100.00%
     - 0
     - 0
   * - Verdict stage
     - 220
     - 205
     - 93.18%
     - 15
     - 0
   * - Fence gate, probe and term joins
     - 250
     - 209
     - 83.60%
     - 40
     - 1
   * - All
     - 43,144
     - 42,871
     - 99.37%
     - 272
     - 1

The target of 99% is met. At most 431 undetected faults are allowed, and
273 remain. A run with ``JOBS=1`` took 155 s of processor time on a shared
core, with the compiled kernel already in ``build/stuckat/numba``, which
both builds share. That is more than the 60 s that would let CI run it, so
CI runs only the 2-core measurement. The 2-core ``make stuckat`` gives the
same 99.05% of 41,056 as before, in 107 s of processor time (``JOBS=1``)
with the same kernel. The undetected faults are written to
``build/stuckat3/undetected.txt`` and fall into the groups in the
following table.

.. list-table:: Undetected faults of the 3-core build by cause
   :header-rows: 1
   :widths: 30 10 60

   * - Group
     - Faults
     - Cause
   * - Tree reset path
     - 217
     - As in the 2-core comparator, the reset multiplexers of the three
       tree registers, their constants and ``i_rst_n`` stuck at 1 change
       nothing outside reset.
   * - Verdict stage reset path
     - 15
     - The reset multiplexers of the name and minority registers, their
       constants, the reset inverter and ``i_rst_n`` stuck at 1, for the
       same reason.
   * - Fence gate
     - 41
     - The same 41 faults as in the fence gate of the 2-core run (section
       1.6). The alarm inputs and word decodes are all detected, because the
       test gives each word both code values and both non-code values, the
       non-code ones with the other word at a code value behind an open
       fence.

With the coprocessor fields (591 leaves) ``make stuckat CORES=3``
(``JOBS=2``) detects 66,505 of 66,904 faults (99.40%, 398 safe, 1
unsafe), so the target is met with 270 faults to spare (669 undetected are
allowed, 399 remain). The trees give 49,543 of 49,886 (99.31%), the
majority and input registers 16,548 of 16,548, the verdict stage 205 of
220 and the fence gate 209 of 250. The groups in the table above were not
recounted at this width.

The test reaches every row of the verdict table. Cores 0 and 2 are
inverted in three code phases of each copy, so every majority leaf sees
each core outvoted at both values, and the test gives a minority of each
core in both copies, a core set aside by the previous minority and by the
test mask, two names in one step for each pair of cores, and copies that
disagree on a single core. It flips both rails of a code word and of a
non-code word of each copy, and it gives a non-code word in one copy
behind an open fence while the other is a code word. The 3-core test
before these steps gave 94.98% (1,773 undetected in the majority, 114 in
the verdict stage and 63 in the fence gate).

Copy 1 of the comparator and its verdict stage are the mirror of copy 0
with inverted registers and are not measured separately. The fault unit,
the register block select paths, the repair hold-off and the TCM check-bit
compare do not depend on the core count and are measured only by the
2-core run. The comparator's input selection and sequencer, the alarm
registers and the test's verdict logic are outside the netlists, as with
two cores, and so are the registers that carry the test mask and the flip
of each test load, the test mask select and the flip gates of the alarm
words. The trace uses no core mask. The test loads are voted with the test
mask, so the sequencer's mask lines (``i_mask``) are outside the verdict
netlist and are not read by the test. The classification is a simulation
and not a proof.
