1. Physical Design
==================

The subsystem is built for the ASAP7 kit at two clocks: the core clock at
425 MHz (2,353 ps) and an independent 50 MHz reference clock. Timing is
signed off at the slow corner (WC) for setup and at both the slow and fast
(BC) corners for hold and setup. Synthesis runs at the slow corner with
RVT cells only. The layout is taken by the stock OpenROAD-flow-scripts flow
from the synthesized netlist, with the settings in ``syn/config.mk`` and the
constraints in ``syn/hwd_dcls.sdc``. The tools that run each step are
listed in ``tools/README.rst``.

1.1 Memories
------------

Every RAM is placed behind one of two wrappers. ``hwd_ram_sp`` tiles the
single-port ``fakeram7`` macros, which have no write mask.
``hwd_ram_1r1w`` tiles the 1R1W ``fakeregfile`` macros, and below 4,097
bits it is built from flip-flops. Both wrappers return read data on the
clock after the read and keep the row of that read in a register, which
selects among the rows of tiles.

Each wrapper picks the macro kind with the fewest tiled bits, and then the
one with the fewest tiles. ``hwd_ram_1r1w`` first rejects any kind that
needs more than ``MAX_ROWS`` rows of tiles (4 by default), because every
row adds a load on the read address and a leg to the read multiplexer.
Without this rule the 512 x 80 commit buffer ring became 32 tiles of
32 x 46 in 16 rows. The row of the last read is held one-hot, so that no
decoder sits between that register and the read multiplexer.

The following table lists the memories of the subsystem as the wrappers
tile them.

.. list-table:: Memories and macros
   :header-rows: 1
   :widths: 34 14 22 10 10

   * - Instance
     - Words x bits
     - Macro
     - Tiles
     - Rows
   * - ``u_tcm.g_bank[0..7].u_bank.u_ram``
     - 2048 x 72
     - ``fakeram7_2048x39``
     - 2 each
     - 1
   * - ``u_tcm.u_undo.u_log``
     - 512 x 94
     - ``fakeram7_256x32``
     - 6
     - 2
   * - ``u_ckpt.g_buffer[0..1].u_ram``
     - 256 x 72
     - ``fakeram7_256x32``
     - 3 each
     - 1
   * - ``u_cbuf.u_ring``
     - 512 x 80
     - ``fakeregfile_128x64``
     - 8
     - 4
   * - ``u_tcm.u_undo.g_filter[0..1].u_ram``
     - 256 x 64
     - ``fakeregfile_128x64``
     - 2 each
     - 2
   * - ``u_cbuf.u_read.u_held_ram``
     - 128 x 72
     - ``fakeregfile_32x46``
     - 8
     - 4
   * - ``u_cbuf.u_read.u_data_ram``
     - 128 x 74
     - ``fakeregfile_32x46``
     - 8
     - 4

The subsystem holds 56 macros. The slot buffers of the commit buffer's
network interface are 16 x 80 and are built from flip-flops.

1.2 Constraints
---------------

The clocks are listed in the following table.

.. list-table:: Clocks
   :header-rows: 1
   :widths: 14 14 18 54

   * - Clock
     - Period
     - Source
     - Use
   * - ``core_clk``
     - 2,353 ps
     - ``i_clk``
     - every core-domain register
   * - ``core_io``
     - 2,353 ps
     - virtual
     - reference of every core-domain port delay, 387 ps source latency
   * - ``ref_clk``
     - 20,000 ps
     - ``i_ref_clk``
     - watchdog and clock-monitor counters, ``i_ref_rst_n``

The registers beyond the ports are taken to hang on the SoC's tree of the
core clock, with the same insertion delay as the block's own tree.
``core_io`` therefore carries 387 ps of source latency. That figure is
the middle of the extracted tree of ``core_clk`` at the slow corner
(351 ps to 423 ps) in the 2-core layout of ``968e49a`` that was made with
426 ps here (section 1.4.1, ``make pnr-check``). Until the clock tree is
built, ``core_clk`` carries the same figure as ideal latency. The tree step
lengthens the tree partly towards this figure and the tree moves from run
to run, so ``pnr-check`` fails when the figure lies outside the extracted
tree at the slow corner.

One figure serves both corners. At the fast corner the extracted tree of
``core_clk`` spanned 194.0 ps to 269.3 ps in the layout of release 1.0
(``b32bb85``, ``make pnr``), so the SoC clock of the model came some
155 ps later than the middle of the block's own tree. In the 2-core layout
of ``99e4942`` it came some 140 ps later (section 1.4.1). This makes output
hold pessimistic and input hold optimistic by that amount. In the layout of
release 1.0 the worst input hold slack at the fast corner was +272.3 ps,
which covers it. The first layout of the block, made before the macro
spines with port delays against an ideal clock, left every input path
537 ps short of hold at the fast corner behind a tree of 373 ps to 685 ps.

``core_clk`` and ``core_io`` are asynchronous to ``ref_clk``.
No crossing between them is timed against a clock edge, so hold is not
checked across, and every crossing path has a data-path bound instead
(``set_max_delay -ignore_clock_latency``). Each path between the two
domains is bounded by one core period. The Gray count of the clock monitor
is bounded by one core period between its bits, the settings words of the
watchdog and clock monitor and the kick word by one reference period, and
the count word back to the core clock by one core period, because each
word is held from the request on and taken two destination cycles after
the request reaches its synchronizer. The final checks report the worst
slack and the number of unconstrained endpoints of each crossing at each
corner, and ``syn/check_layout.py`` fails a crossing with a negative
slack, no path or an unconstrained endpoint.

Every port has a minimum and a maximum delay, as given in the following
table. Each is a share of the period of its clock.

.. list-table:: Port delays
   :header-rows: 1
   :widths: 40 16 22 22

   * - Ports
     - Clock
     - Maximum
     - Minimum
   * - every input but the clocks and ``i_ref_rst_n``
     - ``core_io``
     - 30% (706 ps)
     - 5% (118 ps)
   * - ``i_ref_rst_n``
     - ``ref_clk``
     - 30% (6,000 ps)
     - 5% (1,000 ps)
   * - every output
     - ``core_io``
     - 30% (706 ps)
     - 5% (118 ps)

The constraints hold one exception. Synthesis sets ``SDC_PRE_PLACEMENT``,
under which the paths from ``i_rst_n`` and ``i_ref_rst_n`` are false paths.
Until placement each reset is one unbuffered net to thousands of registers,
and its delay says nothing about the buffered tree of the layout. The
layout flow reads the file without the variable and times both resets as
ordinary synchronous inputs.

1.3 Flow
--------

The make targets of the physical flow are listed in the following table.
Every target writes to ``build/`` (or to ``BUILD``), and none of its
outputs is committed.

.. list-table:: Make targets
   :header-rows: 1
   :widths: 14 86

   * - Target
     - Step
   * - ``synth``
     - Synthesis at the slow corner, RVT cells, with ``SDC_PRE_PLACEMENT``
       set. Writes the netlist and ``summary.txt`` (worst setup slack per
       clock and at the outputs, cells, area) to ``build/synth``.
   * - ``pnr``
     - ``synth``, then the stock flow from ``syn/config.mk`` up to the
       final report, then ``pnr-check``. ``make -o synth pnr`` lays out the
       netlist already in ``build/synth``.
   * - ``pnr-check``
     - ``syn/check_layout.py`` on the reports of the layout in
       ``build/pnr``.
   * - ``eq``
     - The lookup of every RTL register bit in the netlist, then the
       equivalence of the netlist (the routed one by default, or
       ``EQ_NETLIST``) with the RTL, macros compared at their pins.
   * - ``gls``
     - Reset of the synthesized netlist (or ``GLS_NETLIST``) from unknown
       values in the simulator, with the kit's cell models.
   * - ``gls-top``
     - The top harness built on the synthesized netlist (or
       ``GLS_NETLIST``) with ``GATE_LEVEL`` defined, then
       ``top.lock.smoke_s1`` (or ``GLS_TOP_TESTS``) on it. Not run in CI.

Every target takes ``CORES=3`` for the 3-core build, whose results are
written to ``build/synth3``, ``build/pnr3``, ``build/eq3`` and
``build/gls3``, so that no step takes them for those of the 2-core build.
The 3-core netlist holds the same 56 macros under the same instance names,
so its layout reads the same ``syn/config.mk``, constraints and macro
placement. ``eq`` writes the reference with ``CORES=3``, and its lookup by
name also allows the bits of ``syn/unread_registers3.txt`` to be absent.
These are the write queue stages and accept line that serve skews 2 and 3,
which the 3-core TCM never selects. ``gls-top`` builds the 3-core harness
on the netlist and runs ``top3.smoke``.

The stock flow takes the settings of ``syn/config.mk`` for this block, as
listed in the following table.

.. list-table:: Layout settings
   :header-rows: 1
   :widths: 30 30 40

   * - Setting
     - Value
     - Reason
   * - Corners
     - ``WC BC``, macro libraries added to each
     - sign-off corners
   * - Die
     - 459.440 um x 550.928 um, core from (1.026, 1.080) to
       (458.406, 549.720)
     - 35% utilization of the first netlists, room for both macro bands
   * - Macro placement
     - ``syn/macro_place.tcl``, every macro fixed
     - pin edges face channels of cells (1.3.1)
   * - Macro halo
     - 8 um at the sides, 2 um above and below
     -
   * - Rows kept from macros
     - 8 um at the sides, 2 um above and below
     - room for pin escapes
   * - Power grid
     - ``syn/pdn.tcl``
     - own straps over the register files
   * - Hold repair margin
     - 80 ps
     - gap between estimated and extracted wires (1.6)
   * - GDS
     - allowed empty for the ``fake*`` macros
     - the kit has no layout for them
   * - Final report
     - ``syn/final_checks.tcl``
     - read by ``pnr-check``

The final report step writes ``6_final_checks.rpt``, which holds the worst
setup and hold slack of every corner and clock, the earliest and latest
extracted arrival of each propagated clock at its registers in every
corner, the routed and unrouted signal nets, and the cell and macro counts.

``pnr-check`` fails when that report, the router's DRC report or metrics,
or the constraints that the flow wrote last are missing, when a section,
corner or clock is absent or a line cannot be read, when any slack is
negative, when the source latency of ``core_io`` lies outside the extracted
tree of ``core_clk`` at WC, when any net is unrouted, or when the router
left any DRC violation.

Synthesis keeps every register that is read, also where two registers are
equal or complementary from reset on, or constant. Without that rule it
merged the two rails of the alarm synchronizers in the watchdog and the
clock monitor, the fault unit's phase copies and the reaction registers,
and 151 register bits of the RTL that are read were missing from the
netlist. With it the netlist holds 27,348 register bits, for 0.3% more area
(``make synth``).

``eq`` first looks up every register bit of the RTL in the netlist by name
with ``syn/check_registers.py``, and fails on any that is absent, except the
unread bits listed in ``syn/unread_registers.txt``. It then proves every
output and every macro pin of the netlist equal to the RTL, with registers
free to be matched as the proof finds them, and passes only on a proof. A
free match may merge two registers that are equal from reset on, so the
lookup is what shows that every duplicated copy is still present. The
lookup checks presence only and does not prove that a copy computes what
its RTL register computes. With two clocks the check of pulses on clocks
and crossings is off, and the crossings rest on the synchronizer wrappers.

``make eq EQ_REGISTERS=paired`` pairs the registers one to one by name
instead, under the stricter claim that paired registers agree from any
start state. For that run the script writes copies of the reference and the
netlist in which every flip-flop carries the name of the RTL bit it holds.
This claim has not been proved on this block (see 1.5).

``gls`` holds both resets for 32 reference cycles from power-up with every
other input quiet, releases them and then requires every control output
(valids, readies, interrupts, core and coprocessor resets, halt, resume,
save and restore handshakes, fail-safe pins) to be known at every core cycle
for 256 cycles.
A run with the resets never asserted fails, which shows that the testbench
sees an unknown output.

``gls-top`` runs the fault-free lockstep smoke test of the top harness on
the netlist. The harness is built from the netlist, the kit's cell models,
the macro models and ``hwd_pkg``, with the same options as for the RTL, so
every register and macro starts in a random value drawn from the seed. The
cover points of ``dv/tb/hwd_cover.sv`` are bound to nets inside the design
and are left out of this build.

The top harness normally reads ports of ``u_cmp``, ``u_fence``, ``u_rsq``,
``u_fcu`` and ``u_tcm`` and forces nets there, and none of these units
exists in the flat netlist. With ``GATE_LEVEL`` defined, ``hwd_tb_top``
compiles no force point and takes its probe ports from
``dv/gls/hwd_gls_probes.svh.in``. In that file each probe is written over
RTL register names, and ``dv/gls/probes.py`` replaces every name with the
output of the one flip-flop of the netlist that holds that bit. A register
that is missing, placed twice or placed in a cell that is not a known
flip-flop stops the build. The layout flow names a tie cell that drives a constant
register input after that register, and such tie cells are left out of the
lookup. In the 3-core layout of ``9fea8ec`` five registers have one: the
first stage of the false-rail alarm synchronizer in the watchdog and in the
clock monitor, bit 2 of ``u_cmp.g_triple.ctl_reg[1]`` (the self-test mask of
copy 1 never names core 2), and the write queue's ``queue_valid_r[1]`` and
``queue_valid_r[2]``. None of them is read by the probes. In the layout of
``64c2906`` there were six, among them ``u_cmp.alarm_r[0][0]`` and
``u_cmp.alarm_r[1][0]``, which the probes read.

The probe ports, their use in the C++ harness and their source on the
netlist are given in the following table.

.. list-table:: Probe ports on the netlist
   :header-rows: 1
   :widths: 24 44 32

   * - Port
     - Read by the harness for
     - On the netlist
   * - ``o_tb_commit``
     - epoch closes of the release checker, the checkpoint check, the
       closing commit at the end of a run
     - both sequencer copies' ``commit_r``
   * - ``o_tb_discard``
     - dropped epochs of the release checker
     - either copy's ``discard_r``
   * - ``o_tb_open``
     - start-up with the fence open, fence latency of injections
     - ``u_fence.open0_r``, inverted ``u_fence.shut1_r``
   * - ``o_tb_failstop``
     - progress watchdog, release checker
     - ``u_fcu.failstop0_r``, inverted ``u_fcu.running1_r``
   * - ``o_tb_test_busy``
     - stall count, self-test windows of injections
     - ``u_cmp.busy_r``
   * - ``o_tb_quiesce``
     - stall count
     - either copy's ``quiesce_r``
   * - ``o_tb_replay``, ``o_tb_drain``, ``o_tb_resume``
     - recovery probe
     - both copies' ``replay_r``, ``drain_r``, ``resume_r``
   * - ``o_tb_undo_count``
     - recovery probe
     - ``u_tcm.u_undo.count_r``
   * - ``o_tb_alarm``, ``o_tb_seq_state``
     - not read
     - ``u_cmp.alarm_r``, ``u_rsq.u_seq0.state_r``
   * - ``o_tb_admit``
     - fence latency of injections
     - tied to ``o_tb_open``

Only ``o_tb_admit`` is tied off. Admission is a gate of the fence's open
register with the alarm and fail-stop state, so it is not held in a
register, and in a run with no fault it equals ``o_tb_open``. The harness
reads it only to time the closing of the fence after an injection. The
force inputs (``i_tb_*_force`` and their values) and the ``+tb_stuck_*``
plusargs have no effect on the netlist. The smoke test sets none of them,
but every fault campaign and self-test stuck-fault test needs them, so none
of those can run under ``GATE_LEVEL``. The testbench reports no stuck-fault
points there, so such a test fails at once instead of running fault-free.

The commit probe cannot be tied off. A build with ``o_tb_commit`` held low
failed the smoke test on the netlist, first with writes that left before
their epoch closed and then with the closing commit missing.

1.3.1 Macro placement
~~~~~~~~~~~~~~~~~~~~~

Every macro of the kit carries all its signal pins on its left M4 edge, and
a register file holds up to 212 pins at the M4 pitch along that edge.
``syn/macro_place.tcl`` sets the macros in spines, each a pair of columns
placed back to back. The left column is placed as R0 with its pins to the
west, and the right column is mirrored (MY) with its pins to the east, so
every pin edge faces a channel of standard cells and no pin edge faces
another macro or the die edge at close range. The spines are spread over
the core width with equal channels between them and at both ends. Positions
follow from the core outline, and the die is fixed, because the router
closed these exact positions and failed on others (1.6).

The TCM banks fill the lower band and the smaller macros the upper band, 12
um above it. The channels are 58.9 um wide in the lower band and 52.3 um in
the upper band. The spines are listed in the
following table, from left to right in each band.

.. list-table:: Macro spines
   :header-rows: 1
   :widths: 12 44 44

   * - Band
     - West column, bottom to top
     - East column, bottom to top
   * - lower
     - bank 0, tiles 0 and 1
     - bank 1, tiles 0 and 1
   * - lower
     - bank 2
     - bank 3
   * - lower
     - bank 4
     - bank 5
   * - lower
     - bank 6
     - bank 7
   * - upper
     - ``u_ckpt`` buffer 0, 3 tiles
     - ``u_ckpt`` buffer 1, 3 tiles
   * - upper
     - ``u_undo.u_log`` row 0, 3 tiles
     - ``u_undo.u_log`` row 1, 3 tiles
   * - upper
     - ``u_undo`` filter 0, 2 tiles
     - ``u_undo`` filter 1, 2 tiles
   * - upper
     - ``u_cbuf.u_ring`` column 0, 4 tiles
     - ``u_cbuf.u_ring`` column 1, 4 tiles
   * - upper
     - ``u_data_ram`` column 0, 4 tiles
     - ``u_data_ram`` column 1, 4 tiles
   * - upper
     - ``u_held_ram`` column 0, 4 tiles
     - ``u_held_ram`` column 1, 4 tiles

1.4 Results
-----------

Each table below names the RTL that it was measured on. Slack is in picoseconds
and is worst over the endpoints of each clock. Synthesis slack is taken with
ideal clocks and wires by fan-out alone, before any buffer repair, and only
the layout figures are signed off.

The merge of the commit buffer was brought from -414.0 ps to a positive
synthesis slack in steps, each measured with ``make synth``: the corrected
ring beat registered before the merge, the merged word registered before
the held RAM write, the burst select split into pick, fetch and decode
cycles, the ring read port held by the merge through a burst, and finally
one-hot copies of the queue, window and descriptor pointers and a prefix
search for the oldest pin.

The layouts before the macro spines were made with the macro placer's own
placement. They left 1,309, 315 and 403 router DRC violations, nearly all
on M4 at the pin edges of register files whose pin edge faced another
macro or a narrow channel, so their final extraction stopped.

1.4.1 Layout
~~~~~~~~~~~~

The layouts of the following table were made with the macros in the fixed
spines of 1.3.1, each by ``make synth`` and ``make -o synth pnr`` on the
main branch commit named in the row, and read by ``make pnr-check``. Each
row keeps the settings of the row above and changes those named. Run time
is the flow's own total on 4 threads of a shared machine, except in the
row of ``99e4942``, which had 2 threads at the lowest priority beside other
work (load average 4 to 25).

.. list-table:: Layouts
   :header-rows: 1
   :widths: 14 26 10 36 14

   * - Netlist
     - Change
     - Router DRC
     - Slack below zero (ps)
     - Run time
   * - ``968e49a``, 174,491 cells
     - spines, ``core_io`` at 510 ps, no hold margin
     - 0
     - WC ``core_io`` setup -219.2, BC ``core_io`` hold -40.4
     - 767 s
   * - ``968e49a``
     - ``core_io`` at 426 ps, hold margin 50 ps
     - 0
     - WC ``core_io`` setup -204.1, BC ``core_io`` hold -7.3
     - 1,190 s
   * - ``968e49a``
     - ``core_io`` at 387 ps, hold margin 80 ps
     - 0
     - WC ``core_io`` setup -316.4
     - 1,067 s
   * - ``474043f``, 170,052 cells
     - registered block reset
     - not run
     - not read
     - stopped
   * - ``b32bb85``, 170,614 cells
     - commit buffer retiming, spines moved clear of the core straps
     - 2,282
     - not reported, final extraction stopped
     - 1,043 s to the stop, wall clock
   * - ``b32bb85``
     - spines back at the positions of the first rows, die fixed
     - 0
     - none
     - 920 s
   * - ``99e4942``, 189,207 cells
     - RTL after release 1.0 (corrections after the compare tap, register
       copies with parity, registered region decode, shorter interrupt
       hold, 3-core parameter, sweep-code offset, sequencer split)
     - 0
     - none
     - 4,480 s

The setup failures at WC in the first three rows lie on output paths that
cross the block without a register, the worst from ``i_rst_n`` to
``o_c1_tcm_err``. The registered block reset of the newer RTL removes
them. The layout on
``474043f`` was stopped in detailed routing to lay out the newer RTL.
The row of ``b32bb85`` is the layout of release 1.0, which met every check
with a worst setup slack of +179.7 ps (WC ``core_clk``) and a worst hold
slack of +30.2 ps (BC ``core_io``). The last row is the 2-core layout of
``99e4942``, made by ``make synth``, ``make -o synth pnr`` and
``make pnr-check`` with ``JOBS=2``.

Synthesis of ``99e4942`` gave -4.7 ps on the core clock before buffer
repair, from the one-hot read pointer of the AW queue
(``u_cbuf.u_aw_fifo.rd_hot_r[3]``) to bit 141 of the descriptor registers
(``u_cbuf.u_write.desc_r``), +31.5 ps at the outputs and +18,071.6 ps on
the reference clock, with 33,501 register bits in 88,827.1 um2. At the
clock tree step the timing repair started from -333.7 ps at 81 endpoints,
the worst at the address of a TCM bank 0 macro, and ended at +48.5 ps. The
tree gave 372.2 ps to 510.1 ps for ``core_clk``. Hold repair placed 47,439
buffers at the clock tree step and 17,633 at global route, the detailed
router reported no violation, and the power grid step gave the same 20
warnings as the earlier layouts.

The figures of the layout of ``99e4942`` are given in the following table.

.. list-table:: Layout of ``99e4942``, 2-core build
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Router DRC violations
     - 0
     - 0
     - ``pnr``
   * - Routed signal nets
     - 277,669, none unrouted
     - every net
     - ``pnr``
   * - Cells and macros
     - 271,968 cells, 56 macros
     -
     - ``pnr``
   * - Tree of ``core_clk``, extracted, WC
     - 328.6 ps to 498.1 ps
     - contains the ``core_io`` latency
     - ``pnr-check``
   * - Tree of ``core_clk``, extracted, BC
     - 201.2 ps to 291.5 ps
     -
     - ``pnr``
   * - Layout check
     - passed
     - pass
     - ``pnr-check``

The following table gives the worst slack of each corner, clock and check
in the final report of that layout, with extracted wires. Paths to the
outputs are counted under ``core_io``.

.. list-table:: Slack of the 2-core layout of ``99e4942`` (ps)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Clock
     - Setup, WC
     - Hold, WC
     - Setup, BC
     - Hold, BC
   * - ``core_clk``
     - +228.1
     - +129.5
     - +804.0
     - +58.7
   * - ``core_io``
     - +229.6
     - +295.7
     - +586.0
     - +55.6
   * - ``ref_clk``
     - +13,728.8
     - +164.0
     - +13,873.6
     - +77.4

The worst setup path at WC runs from ``i_pwdata[10]`` to the parity copy
``u_regs.g_field[21].u_copies.parity_r[0]``, and the worst output path from
``u_tcm.read_bank_r[0][2]`` to ``o_c1_tcm_err``. At BC the worst hold paths
run from ``u_tcm.u_undo.entry_index_r[8]`` to an undo log macro and from
``u_split.g_port[1].u_aw.out_data_r[56]`` to ``o_s1_awaddr[31]``
(``6_finish.rpt``).

The equivalence and gate-level runs of the RTL that was laid out, before
the block reset and the region decode were registered and the commit buffer
was retimed, are given in the following table. The routed netlist is that
of the layout with the macros in fixed back-to-back columns. It was made
from the synthesized netlist of the first rows, which synthesis wrote again
here byte for byte. Wall times are on 4 threads of the checker unless a row
says otherwise. The earlier run that gave no answer within 2,400 s on 2
threads, beside a layout, was not reproduced on this netlist.

.. list-table:: Equivalence and gate-level runs, RTL of ``968e49a``
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Synthesized netlist, register bits of the RTL found by name
     - 32,708 of 32,808, the 100 absent ones listed as unread
     - every read bit
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v``
   * - Synthesized netlist, equivalence with free registers
     - proved in 237 s, 1,040 outputs and 4,812 macro pins
     - proof
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v``
   * - Synthesized netlist, equivalence with free registers, 2 threads of
       a loaded machine
     - proved in 409 s
     - proof
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v EQ_THREADS=2``
   * - Synthesized netlist, equivalence with paired registers
     - no answer within the 1,500 s budget, 29,778 registers left without a
       partner
     - proof
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v EQ_REGISTERS=paired
       EQ_BUDGET_S=1500``
   * - Synthesized netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls``
   * - Synthesized netlist, ``top.lock.smoke_s1``
     - passed, 19.7 s run, 70 s with the build
     - pass
     - ``gls-top``
   * - Routed netlist, register bits of the RTL found by name
     - 32,663 of 32,808, the 145 absent ones listed as unread
     - every read bit
     - ``eq EQ_NETLIST=build/routed/hwd_dcls.v``
   * - Routed netlist, equivalence with free registers
     - proved in 731 s on a loaded machine, 1,040 outputs and 4,812 macro
       pins
     - proof
     - ``eq EQ_NETLIST=build/routed/hwd_dcls.v``
   * - Routed netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls GLS_NETLIST=build/routed/hwd_dcls.v``
   * - Routed netlist, ``top.lock.smoke_s1``
     - passed, 28.2 s run
     - pass
     - ``gls-top GLS_NETLIST=build/routed/hwd_dcls.v``
   * - Second routed netlist, 258,450 cells, register bits found by name
     - 32,663 of 32,808, the 145 absent ones listed as unread
     - every read bit
     - the steps of ``eq``, by hand
   * - Second routed netlist, equivalence with free registers
     - proved in 502 s on a loaded machine
     - proof
     - the job of ``eq``, by hand
   * - Second routed netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls GLS_NETLIST=build/routed2/hwd_dcls.v``

A run of ``gls`` with both resets held high from power-up was seen to fail on
the synthesized netlist, with ``o_c0_wready`` the first unknown output.

The second routed netlist comes from a later layout of the same synthesized
netlist. It was checked when the harness already followed a later RTL, so
the reference, stages and job of the first routed run were used again by
hand, and ``top.lock.smoke_s1`` was not run on it.

The following table gives the same runs on the RTL of release 1.0, whose
netlist holds 170,939 cells and 32,964 register bits (``make synth``). Its
routed netlist is that of the layout of ``b32bb85`` with the spines at the
positions of the first rows (section 1.4.1). The RTL between the two, with
the registered block reset but before the retimed commit buffer, was also
proved equal to its netlist (828 s on a loaded machine) and passed ``gls``
and ``gls-top``.

.. list-table:: Equivalence and gate-level runs, release 1.0 RTL
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Synthesized netlist, register bits of the RTL found by name
     - 32,964 of 33,065, the 101 absent ones listed as unread
     - every read bit
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v``
   * - Synthesized netlist, equivalence with free registers
     - proved in 116 s, 1,040 outputs and 4,812 macro pins
     - proof
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v``
   * - Synthesized netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls``
   * - Synthesized netlist, ``top.lock.smoke_s1``
     - passed, 25.9 s run, 48 s with the build
     - pass
     - ``gls-top``
   * - Routed netlist, register bits of the RTL found by name
     - 32,919 of 33,065, the 146 absent ones listed as unread
     - every read bit
     - ``eq EQ_NETLIST=...``
   * - Routed netlist, equivalence with free registers
     - proved in 152 s, 56 macros compared at their pins
     - proof
     - ``eq EQ_NETLIST=...``
   * - Routed netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls GLS_NETLIST=...``
   * - Routed netlist, ``top.lock.smoke_s1``
     - passed, 36.9 s run
     - pass
     - ``gls-top GLS_NETLIST=...``

The equivalence and gate-level runs of the RTL of commit ``99e4942`` are
given in the following table. The routed netlist is that of the layout of
``99e4942`` above.
Since the ports of core 2 were added, the 2-core netlist compares 1,325
outputs, as the 3-core one does. Both ``eq`` runs had ``EQ_THREADS=2`` and
``EQ_BUDGET_S=4800``, and every run had two cores at the lowest priority
beside other work, so the times are no measure of the tools.

.. list-table:: Equivalence and gate-level runs, RTL of ``99e4942``
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Synthesized netlist, register bits of the RTL found by name
     - 33,501 of 33,602, the 101 absent ones listed as unread
     - every read bit
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v``
   * - Synthesized netlist, equivalence with free registers
     - proved in 2,264 s beside the layout (385 s of processor time),
       1,325 outputs and 4,812 macro pins
     - proof
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v``
   * - Synthesized netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls``
   * - Synthesized netlist, ``top.lock.smoke_s1``
     - passed, 28.7 s run, 16 min 44 s with the build beside the layout
     - pass
     - ``gls-top``
   * - Routed netlist, register bits of the RTL found by name
     - 33,456 of 33,602, the 146 absent ones listed as unread
     - every read bit
     - ``eq``
   * - Routed netlist, equivalence with free registers
     - proved in 227 s (368 s of processor time), 1,325 outputs and
       4,812 macro pins
     - proof
     - ``eq``
   * - Routed netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls GLS_NETLIST=build/pnr/results/asap7/hwd_dcls/base/6_final.v``
   * - Routed netlist, ``top.lock.smoke_s1``
     - passed, 11.9 s run, 66 s with the build
     - pass
     - ``gls-top GLS_NETLIST=build/pnr/results/asap7/hwd_dcls/base/6_final.v``

1.4.2 Three-core layout
~~~~~~~~~~~~~~~~~~~~~~~

The 3-core build was laid out from the RTL of the main branch commit
``9fea8ec`` by ``make synth CORES=3`` and ``make -o synth pnr CORES=3``,
with the settings, constraints and macro positions of the 2-core build, and
read by ``make pnr-check CORES=3``. That RTL adds the offset sweep codes of
the fault unit, the split sequencer trigger (``hwd_rsq_seq_trig``) and the
38-step 3-core self-test, with the test mask select and the alarm word flip
gates in the verdict stage. Both runs had 2 threads on two cores shared
with other work, at the lowest priority, and the layout of ``64c2906`` had 3
threads, so the run time, the flow's own total, is no measure of the flow.
The layout of ``97a5056`` (section 1.4.5) had 4 threads at nice 5 on four
shared cores. The layouts are given in the following table.

.. list-table:: Three-core layouts
   :header-rows: 1
   :widths: 18 14 10 44 14

   * - Netlist
     - Cells after layout
     - Router DRC
     - Worst slack (ps)
     - Run time
   * - ``64c2906``, 195,815 cells
     - 278,504, 56 macros
     - 0
     - setup +155.4 (WC ``core_clk``), hold +42.5 (BC ``core_io``), none
       below zero
     - 4,476 s
   * - ``9fea8ec``, 196,460 cells
     - 292,316, 56 macros
     - 0
     - setup -51.8 (WC ``core_clk``) at three endpoints, missed, hold +62.2
       (BC ``core_clk``)
     - 1,659 s
   * - ``97a5056``, 199,046 cells
     - 284,827, 56 macros
     - 0
     - setup +48.4 (WC ``core_clk``), hold +53.7 (BC ``core_clk``), none
       below zero, ``core_io`` latency 41.7 ps below the tree, check failed
     - 1,032 s

Synthesis of ``9fea8ec`` (``make synth CORES=3``) gave +66.1 ps on the
core clock before buffer repair, from ``i_c1_tcm_addr[0]`` through the
first TCM majority to ``read_forward_r`` of TCM bank 5, +75.9 ps at the
outputs and +18,075.2 ps on the reference clock, with 196,460 cells, 32,816
register bits and 89,417.8 um2, in 2 min 19 s. A timing report of the
comparator's endpoints on that netlist, run by hand, gave +908.7 ps at worst
(``u_cmp.copy0_b_r[2]`` from ``i_c1_tcm_addr[13]``), +1,699.0 ps at the
minority registers of the verdict stage and +1,697.2 ps at the alarm
registers, so the test mask select and the flip gates are far from the
limit.

In the layout (``make -o synth pnr CORES=3``) the estimate after placement
had 218 endpoints below zero, the worst of them -394.3 ps at
``o_c1_tcm_ready``, and the timing repair of the clock tree step brought it
to +73.0 ps. The tree step reported the ``core_clk`` tree
at 456.9 ps to 718.7 ps on estimated wires, against 449.9 ps to 469.6 ps in
the layout of ``64c2906``. Its hold repair stopped at the step's limit of
49,407 buffers after inserting 49,398, with hold at the comparator's
capture registers still at -163.0 ps on estimated wires, and the global
route step inserted 25,541 more, after which no hold path was short on
estimated wires.

The worst slack of each corner, clock and check in the final report is
given in the following table, with extracted wires. Paths to the outputs
are counted under ``core_io``.

.. list-table:: Slack of the 3-core layout (ps)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Clock
     - Setup, WC
     - Hold, WC
     - Setup, BC
     - Hold, BC
   * - ``core_clk``
     - -51.8
     - +149.7
     - +691.4
     - +62.2
   * - ``core_io``
     - +67.5
     - +307.7
     - +493.4
     - +153.3
   * - ``ref_clk``
     - +13,750.6
     - +168.4
     - +13,884.0
     - +78.4

``make pnr CORES=3`` and ``make pnr-check CORES=3`` therefore fail, on the
setup of ``core_clk`` at WC alone. The extracted tree of ``core_clk`` spans
370.1 ps to 657.0 ps at WC and 232.3 ps to 394.5 ps at BC, so the
``core_io`` latency of 387 ps lies 16.9 ps inside its lower end. All
298,067 signal nets are routed.

1.4.3 Three-core setup failures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three endpoints miss setup at WC, as given in the following table. They
were read from ``6_finish.rpt`` and from a timing report of the routed
database with its extracted parasitics, run by hand. Logic levels count the
gates of the path without the input buffer, the hold buffers and the
repeaters.

.. list-table:: Setup failures of the 3-core layout, WC
   :header-rows: 1
   :widths: 18 28 10 10 10 24

   * - Startpoint
     - Endpoint
     - Slack (ps)
     - Logic levels
     - Hold buffers
     - RTL path
   * - ``i_c0_araddr[14]``
     - ``u_chan.u_port.ar_hit_r``
     - -51.8
     - 24
     - 15 (575 ps)
     - system majority, then the read region decode (``hwd_region``)
   * - ``i_c2_awaddr[12]``
     - ``u_chan.u_port.aw_hit_r``
     - -26.6
     - 22
     - 15 (501 ps)
     - system majority, then the write region decode
   * - ``i_c0_tcm_req``
     - ``u_tcm.g_bank[5].u_bank.read_forward_r``
     - -2.3
     - 22
     - 18 (525 ps)
     - TCM majority, the port decode and the bank's read-forward compare

Each path starts at an input with the ``core_io`` latency and the 30% input
delay (1,092.9 ps), and each ends at a register whose clock arrives at
595 ps to 610 ps. On the path to ``ar_hit_r`` the 15 hold buffers sit on
the input net ahead of its input buffer, so every load of
``i_c0_araddr[14]`` sees them. The hold paths through them with the least
slack end at the capture registers of the comparator (``u_cmp.copy0_a_r``,
``copy1_a_n_r``), whose clock arrives at up to 644 ps at WC, and these
registers led the hold repair of both steps. On the extracted layout the
hold slack of every path through that chain is +356.9 ps or more at WC and
+378.1 ps or more at BC, so the chain is some 350 ps longer than hold needs
(some 280 ps beyond the 80 ps margin) and takes that much from the setup
of the region decode. The majority and the repeaters of its 36 loads take
347 ps more, and the region compare with its OR 946 ps. The layout of
``64c2906`` met these paths, with a tree of 383.8 ps to 452.1 ps at WC.

Commit ``97a5056`` takes the majority off the decode paths. In the 3-core
build each core's own page is decoded by its own ``hwd_region``, and the
three hit bits are voted into ``ar_hit_r`` and ``aw_hit_r`` in lock mode.
With two cores alike in the page this gives the same hit as the decode of
the voted page, and when all three differ the comparator gives no majority
(``doc/interface.rst`` section 11.2). The path to ``read_forward_r`` was
left as it is. Behind the TCM majority it runs through the port decode of
``hwd_tcm`` and the scrub select of each bank, which both builds share, so
a per-core compare would need a port decode per core in every bank and a
change outside the 3-core branches. Section 1.4.5 gives the layout of that
commit, in which all three paths meet setup.

1.4.4 Three-core netlist checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equivalence and gate-level runs of the 3-core build are given in the
following table. Each make call also set ``CORES=3``, ``JOBS=2``,
``EQ_THREADS=2`` for ``eq`` and ``EQ_BUDGET_S=4800``. The routed netlist is
that of the layout of ``9fea8ec`` (section 1.4.2), which fails setup.

.. list-table:: Equivalence and gate-level runs, 3-core build
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Synthesized netlist, register bits of the RTL found by name
     - 32,816 of 33,063, the 247 absent ones listed as unread
     - every read bit
     - ``eq EQ_NETLIST=build/synth3/hwd_dcls.v``
   * - Synthesized netlist, equivalence with free registers
     - proved in 449 s on 2 threads, 474 s of processor time, 5.5 GB,
       1,325 outputs and 4,812 macro pins
     - proof
     - ``eq EQ_NETLIST=build/synth3/hwd_dcls.v``
   * - Synthesized netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls``
   * - Synthesized netlist, ``top3.smoke``
     - passed, 18.0 s run, 5 min 57 s with the build
     - pass
     - ``gls-top``
   * - Routed netlist, register bits of the RTL found by name
     - 32,771 of 33,063, the 292 absent ones listed as unread
     - every read bit
     - ``eq``
   * - Routed netlist, equivalence with free registers
     - proved in 359 s on 2 threads, 511 s of processor time, 5.6 GB,
       1,325 outputs and 4,812 macro pins
     - proof
     - ``eq``
   * - Routed netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls GLS_NETLIST=build/pnr3/results/asap7/hwd_dcls/base/6_final.v``
   * - Routed netlist, ``top3.smoke``
     - passed, 10.5 s run, 77 s with the build
     - pass
     - ``gls-top GLS_NETLIST=build/pnr3/results/asap7/hwd_dcls/base/6_final.v``

The reset testbench drives every input of core 2 quiet and checks its
control outputs, in both builds. Before commit ``64c2906`` it declared no
port of core 2, and since those ports were added it no longer compiled on
either netlist. The netlist harness of ``gls-top`` no longer compiled
either, because it gave the netlist the core count parameter and read the
core count of the channel's votes from inside the design. Under
``GATE_LEVEL`` both now come from the harness's own parameter. On the
2-core synthesized netlist of commit ``64c2906`` (190,658 cells, ``make
synth``), ``make gls`` passed with every control output known for 256
cycles, and ``make gls-top`` passed ``top.lock.smoke_s1`` in a 9.6 s run,
88 s with the build.

1.4.5 Three-core layout with voted region hits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL of commit ``97a5056`` was laid out by ``make synth CORES=3``,
``make -o synth pnr CORES=3`` and ``make pnr-check CORES=3``, with the
settings, constraints and macro positions of section 1.4.2. Synthesis ran on
2 threads beside the harness builds and tests and took 213 s. The layout ran on 4
threads and took 1,032 s by the flow's own total and 1,130 s of wall time.
Its largest step in memory was detailed routing, at 4,436 MB.

Synthesis gave +174.9 ps on the core clock before buffer repair, from
``i_psel`` to a parity copy of the register block
(``u_regs.g_field[9].u_copies.parity_r[1]``), +150.4 ps at the outputs and
+18,056.1 ps on the reference clock, with 199,046 cells, 32,816 register
bits and 89,750.8 um2. That is 2,586 cells and 333 um2 more than the
netlist of ``9fea8ec``, with the same number of register bits.

At the clock tree step the timing repair went from -333.3 ps at 305
endpoints to +57.1 ps. The hold repair of that step inserted 49,532 buffers
and left some hold paths short of the 80 ps margin on estimated wires, and
the global route step inserted 17,726 more. The tree step reported
498.4 ps to 520.6 ps for ``core_clk`` on estimated wires. The detailed
router ended with no violation.

The figures of the layout are given in the following table.

.. list-table:: Layout of ``97a5056``, 3-core build
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Router DRC violations
     - 0
     - 0
     - ``pnr CORES=3``
   * - Routed signal nets
     - 290,578, none unrouted
     - every net
     - ``pnr CORES=3``
   * - Cells and macros
     - 284,827 cells, 56 macros
     -
     - ``pnr CORES=3``
   * - Tree of ``core_clk``, extracted, WC
     - 428.7 ps to 502.3 ps
     - contains the ``core_io`` latency (387 ps)
     - ``pnr-check CORES=3``
   * - Tree of ``core_clk``, extracted, BC
     - 256.9 ps to 303.4 ps
     -
     - ``pnr CORES=3``
   * - Layout check
     - failed, on the ``core_io`` latency alone
     - pass
     - ``pnr-check CORES=3``

The worst slack of each corner, clock and check in the final report is
given in the following table, with extracted wires. Paths to the outputs
are counted under ``core_io``.

.. list-table:: Slack of the 3-core layout of ``97a5056`` (ps)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Clock
     - Setup, WC
     - Hold, WC
     - Setup, BC
     - Hold, BC
   * - ``core_clk``
     - +48.4
     - +114.0
     - +715.3
     - +53.7
   * - ``core_io``
     - +131.6
     - +305.9
     - +506.9
     - +59.6
   * - ``ref_clk``
     - +13,749.6
     - +168.2
     - +13,876.9
     - +76.9

Every slack is above zero, and the worst setup path at WC now runs from
``i_c0_tcm_req`` to ``u_tcm.g_bank[4].u_bank.rmw_wdata_r[22]``
(``6_finish.rpt``). The three endpoints of section 1.4.3 were read from
the routed database with its extracted parasitics by a timing report run
by hand, as given in the following table.

.. list-table:: Former failing endpoints in the layout of ``97a5056``, WC
   :header-rows: 1
   :widths: 34 14 14 22 16

   * - Endpoint
     - Slack (ps)
     - Slack in ``9fea8ec`` (ps)
     - Worst startpoint
     - Hold buffers
   * - ``u_chan.u_port.ar_hit_r``
     - +152.8
     - -51.8
     - ``i_c0_araddr[13]``
     - 8 (220 ps)
   * - ``u_chan.u_port.aw_hit_r``
     - +201.1
     - -26.6
     - ``i_c0_awaddr[13]``
     - 5 (134 ps)
   * - ``u_tcm.g_bank[5].u_bank.read_forward_r``
     - +288.9
     - -2.3
     - ``i_c0_tcm_req``
     - 8 (217 ps)

On the paths to ``ar_hit_r`` and ``aw_hit_r`` the hold buffers sit on the
input net ahead of its input buffer, and the region decode of core 0 reads
the buffered input with no majority between. The clock reaches these two
registers at 443.3 ps and 447.4 ps. The path to ``read_forward_r`` is
unchanged in the RTL and meets because fewer hold buffers landed on it.

``make pnr-check CORES=3`` fails, because the extracted tree of
``core_clk`` at WC (428.7 ps to 502.3 ps) lies above the ``core_io``
latency of 387 ps in ``syn/hwd_dcls.sdc``, by 41.7 ps at its lower end.
Inputs are then launched earlier than a SoC clock as late as this block's
tree would launch them, so the input paths are read with that much in hand.
The constraints are shared with the 2-core build and were not changed. The
same timing report, run by hand with the latency moved, gave the figures
of the following table.

.. list-table:: Worst slack with the ``core_io`` latency moved (ps)
   :header-rows: 1
   :widths: 28 24 24 24

   * - ``core_io`` latency
     - Setup, WC ``core_clk``
     - Hold, BC ``core_io``
     - Worst setup endpoint
   * - 428.7 ps (lower end of the tree)
     - +6.7
     - +17.9
     - ``u_tcm.g_bank[4].u_bank.rmw_wdata_r[22]``
   * - 465.5 ps (middle)
     - -30.1
     - -18.9
     - the same
   * - 502.3 ps (upper end)
     - -66.9
     - -55.7
     - the same

The other slacks of ``core_clk`` and ``core_io`` stay above zero in these
readings. The worst setup
path starts at ``i_c0_tcm_req`` and the worst output hold path ends at
``o_c0_rest_data[14]``.

1.4.6 Netlist checks of the voted region hits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equivalence and gate-level runs of the 3-core build of ``97a5056`` are
given in the following table. Each make call also set ``CORES=3`` and
``JOBS=2``, and ``eq`` set ``EQ_THREADS=2`` and ``EQ_BUDGET_S=4800``. The
routed netlist is that of section 1.4.5.

.. list-table:: Equivalence and gate-level runs, 3-core build of ``97a5056``
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Synthesized netlist, register bits of the RTL found by name
     - 32,816 of 33,063, the 247 absent ones listed as unread
     - every read bit
     - ``eq EQ_NETLIST=build/synth3/hwd_dcls.v``
   * - Synthesized netlist, equivalence with free registers
     - proved in 231 s on 2 threads, 438 s of processor time, 5.4 GB,
       1,325 outputs and 4,812 macro pins
     - proof
     - ``eq EQ_NETLIST=build/synth3/hwd_dcls.v``
   * - Synthesized netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls``
   * - Synthesized netlist, ``top3.smoke``
     - passed, 8.8 s run, 93 s with the build
     - pass
     - ``gls-top``
   * - Routed netlist, register bits of the RTL found by name
     - 32,771 of 33,063, the 292 absent ones listed as unread
     - every read bit
     - ``eq``
   * - Routed netlist, equivalence with free registers
     - proved in 229 s on 2 threads, 439 s of processor time, 5.6 GB,
       1,325 outputs and 4,812 macro pins
     - proof
     - ``eq``
   * - Routed netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls GLS_NETLIST=build/pnr3/results/asap7/hwd_dcls/base/6_final.v``
   * - Routed netlist, ``top3.smoke``
     - passed, 9.2 s run, 43 s with the build
     - pass
     - ``gls-top GLS_NETLIST=build/pnr3/results/asap7/hwd_dcls/base/6_final.v``

The routed netlist fails the layout check on the ``core_io`` latency alone
(section 1.4.5), which none of these runs depends on.

1.4.7 Layouts with the coprocessor ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL of commit ``9f08fd8`` adds a coprocessor port per core, with a
two-entry request buffer and a two-entry result buffer per core, and
compares 591 bits per core instead of 380, so the comparator's two-rail
trees have one more level. It
was laid out in both builds by ``make synth``, ``make -o synth pnr`` and
``make pnr-check``, with ``CORES=3`` for the 3-core build, and with the
settings, constraints and macro positions of section 1.3. Synthesis and
layout ran on 3 threads, the checker and the harness builds on 2, all at
nice 5 on three cores shared with the other steps of this section, so the
run times are no measure of the tools.

The synthesis results are given in the following table. Slack is taken
before any buffer repair (``make synth``).

.. list-table:: Synthesis of ``9f08fd8``
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Build
     - Cells
     - Register bits
     - Area
     - Run time
   * - 2-core
     - 198,545
     - 35,861
     - 90,155.6 um2
     - 133 s
   * - 3-core
     - 212,399
     - 35,444
     - 91,526.9 um2
     - 152 s

In the 2-core netlist the core clock had -41.1 ps before buffer repair, from
the one-hot read pointer of the AW queue (``u_cbuf.u_aw_fifo.rd_hot_r[0]``)
to bit 136 of the descriptor registers (``u_cbuf.u_write.desc_r``), through
an inverter that drives 66 loads. The same pair of registers, at other
bits, had -4.7 ps in the netlist of ``99e4942`` (section 1.4.1), and the
timing repair of the layout closes it. The outputs had +123.4 ps and the
reference clock +18,040.8 ps. The 3-core netlist had +27.1 ps on the core
clock, from ``u_rsq.u_seq0.running_r`` to
``u_rsq.u_seq0.u_trig.timer_r[30]``, +5.7 ps at the outputs
(``o_c1_tcm_err``) and +18,043.8 ps on the reference clock.

In the 2-core layout the timing repair of the clock tree step went from
-322.3 ps at 107 endpoints, the worst at the address of a TCM bank 7 macro,
to +106.8 ps.
The tree step reported 447.5 ps to 465.1 ps for ``core_clk`` on estimated
wires. Its hold repair stopped at its limit of 49,279 buffers with some hold
paths short of the 80 ps margin on estimated wires, and the global route
step inserted 20,391 more, after which none was short. The detailed router
ended with no violation, and the power grid step left out the same 20 M5 to
M6 vias as before (section 1.6). The flow took 1,084 s by its own total and
1,161 s of wall time, and detailed routing had the largest peak memory,
4,295 MB.

The figures of the layout are given in the following table.

.. list-table:: Layout of ``9f08fd8``, 2-core build
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Router DRC violations
     - 0
     - 0
     - ``pnr``
   * - Routed signal nets
     - 291,829, none unrouted
     - every net
     - ``pnr``
   * - Cells and macros
     - 285,488 cells, 56 macros
     -
     - ``pnr``
   * - Tree of ``core_clk``, extracted, WC
     - 361.2 ps to 421.3 ps
     - contains the ``core_io`` latency (387 ps)
     - ``pnr-check``
   * - Tree of ``core_clk``, extracted, BC
     - 205.8 ps to 252.1 ps
     -
     - ``pnr``
   * - Layout check
     - passed
     - pass
     - ``pnr-check``

The worst slack of each corner, clock and check in the final report is
given in the following table, with extracted wires. Paths to the outputs
are counted under ``core_io``.

.. list-table:: Slack of the 2-core layout of ``9f08fd8`` (ps)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Clock
     - Setup, WC
     - Hold, WC
     - Setup, BC
     - Hold, BC
   * - ``core_clk``
     - +201.5
     - +145.3
     - +782.7
     - +47.9
   * - ``core_io``
     - +224.4
     - +252.2
     - +561.7
     - +24.1
   * - ``ref_clk``
     - +13,759.2
     - +167.0
     - +13,887.5
     - +76.9

The worst setup path at WC runs from ``u_rsq.u_seq0.running_r`` to
``u_rsq.u_seq0.u_trig.timer_r[30]``, and the worst output path from
``i_c0_tcm_addr[13]`` to ``o_c1_tcm_ready``. At BC the worst hold paths run
from ``u_chan.u_stage.s3_save_r[33]`` to a checkpoint buffer 1 macro and
from ``u_fence.pin_r[0]`` to ``o_failsafe[0]`` (``6_finish.rpt``).

The equivalence and gate-level runs of the 2-core build are given in the
following table. ``eq`` set ``EQ_THREADS=2`` and ``EQ_BUDGET_S=4800``, and
the run on the synthesized netlist wrote to ``build/eq_synth``
(``EQ_DIR``). Both ran beside the layouts. Times and memory are those of
the checker's report.

.. list-table:: Equivalence and gate-level runs, 2-core build of ``9f08fd8``
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Synthesized netlist, register bits of the RTL found by name
     - 35,861 of 35,962, the 101 absent ones listed as unread
     - every read bit
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v``
   * - Synthesized netlist, equivalence with free registers
     - proved in 418 s on 2 threads, 359 s of processor time, 5.8 GB,
       1,961 outputs and 4,812 macro pins
     - proof
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v``
   * - Synthesized netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls``
   * - Synthesized netlist, ``top.lock.smoke_s1``
     - passed, 8.4 s run, 4 min 36 s with the build
     - pass
     - ``gls-top``
   * - Routed netlist, register bits of the RTL found by name
     - 35,816 of 35,962, the 146 absent ones listed as unread
     - every read bit
     - ``eq``
   * - Routed netlist, equivalence with free registers
     - proved in 329 s on 2 threads, 438 s of processor time, 5.7 GB,
       1,961 outputs and 4,812 macro pins
     - proof
     - ``eq``
   * - Routed netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls GLS_NETLIST=build/pnr/results/asap7/hwd_dcls/base/6_final.v``
   * - Routed netlist, ``top.lock.smoke_s1``
     - passed, 11.3 s run, 84 s with the build
     - pass
     - ``gls-top GLS_NETLIST=build/pnr/results/asap7/hwd_dcls/base/6_final.v``

The reset testbench holds every coprocessor input of all three cores low
and checks the request and result valids and readies of each core port and
each coprocessor port, and each coprocessor's reset. A run by hand on the
2-core synthesized netlist with both resets held high failed, with the
ports of cores 0 and 1 and coprocessors 0 and 1 among the unknown outputs.
That netlist drives the ports of core 2 and coprocessor 2 constant. The
harness of ``gls-top`` already tied the coprocessor ports inactive, and its
``GATE_LEVEL`` build compiled and ran on all four netlists without a
change.

In the 3-core layout the timing repair of the clock tree step went from
-277.7 ps at 39 endpoints, the worst at the address of a TCM bank 1 macro,
to +94.8 ps.
The tree step reported 488.1 ps to 515.2 ps for ``core_clk`` on estimated
wires. Its hold repair stopped at its limit of 52,354 buffers with some
hold paths short of the margin on estimated wires, and the global route
step inserted 21,731 more, after which none was short. The detailed router
ended with no violation, and the power grid step left out the same 20 vias.
The flow took 948 s by its own total and 1,021 s of wall time, and detailed
routing had the largest peak memory, 4,531 MB.

The figures of the layout are given in the following table.

.. list-table:: Layout of ``9f08fd8``, 3-core build
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Router DRC violations
     - 0
     - 0
     - ``pnr CORES=3``
   * - Routed signal nets
     - 312,133, none unrouted
     - every net
     - ``pnr CORES=3``
   * - Cells and macros
     - 305,720 cells, 56 macros
     -
     - ``pnr CORES=3``
   * - Tree of ``core_clk``, extracted, WC
     - 413.4 ps to 493.4 ps
     - contains the ``core_io`` latency (387 ps)
     - ``pnr-check CORES=3``
   * - Tree of ``core_clk``, extracted, BC
     - 243.0 ps to 308.5 ps
     -
     - ``pnr CORES=3``
   * - Layout check
     - failed, on the ``core_io`` latency alone
     - pass
     - ``pnr-check CORES=3``

The worst slack of each corner, clock and check in the final report is
given in the following table, with extracted wires. Paths to the outputs
are counted under ``core_io``.

.. list-table:: Slack of the 3-core layout of ``9f08fd8`` (ps)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Clock
     - Setup, WC
     - Hold, WC
     - Setup, BC
     - Hold, BC
   * - ``core_clk``
     - +137.6
     - +133.2
     - +755.9
     - +39.6
   * - ``core_io``
     - +142.4
     - +280.6
     - +527.6
     - +45.9
   * - ``ref_clk``
     - +13,669.4
     - +168.0
     - +13,845.2
     - +78.6

Every slack is above zero. The worst setup path at WC runs from
``i_c0_awaddr[15]`` to ``u_chan.u_port.aw_hit_r``, and the worst output
path from ``i_c0_tcm_addr[5]`` to ``o_c2_tcm_ready``. At BC the worst hold
paths run from ``u_tcm.u_undo.entry_r[87]`` to an undo log macro and from
the request buffer of core 0's coprocessor port
(``u_chan.g_cop[0].u_cop.u_request.entry_r[1][62]``) to
``o_cp0_src_b[62]`` (``6_finish.rpt``).

``make pnr CORES=3`` and ``make pnr-check CORES=3`` fail, because the
extracted tree of ``core_clk`` at WC (413.4 ps to 493.4 ps) lies above the
``core_io`` latency of 387 ps in ``syn/hwd_dcls.sdc``, by 26.4 ps at its
lower end, as in the layout of ``97a5056`` (section 1.4.5). The
constraints were not changed. The worst slack with the latency moved was
read from the routed database with its extracted parasitics by a timing
report run by hand, as for section 1.4.5, and is given in the following
table. At 387 ps that report gives the figures of the final report.

.. list-table:: Worst slack with the ``core_io`` latency moved, 3-core build of ``9f08fd8`` (ps)
   :header-rows: 1
   :widths: 28 24 24 24

   * - ``core_io`` latency
     - Setup, WC ``core_clk``
     - Hold, BC ``core_io``
     - Worst hold endpoint, BC
   * - 413.4 ps (lower end of the tree)
     - +111.2
     - +19.5
     - ``o_cp0_src_b[62]``
   * - 453.4 ps (middle)
     - +71.2
     - -20.5
     - the same
   * - 493.4 ps (upper end)
     - +31.2
     - -60.5
     - the same

The worst setup path stays the one from ``i_c0_awaddr[15]`` to
``aw_hit_r``, and the other slacks of ``core_clk`` and ``core_io`` stay
above zero in these readings. Output hold at BC falls by as much as the
latency is moved and would be missed from about 433 ps on. The same report on the
2-core layout of this section gives -2.3 ps output hold at BC with the
latency at 413.4 ps and -10.2 ps at 421.3 ps, where the 2-core tree at WC
ends, on the path from ``u_fence.pin_r[0]`` to ``o_failsafe[0]``, with
setup at WC at +177.9 ps and +170.0 ps. No latency in the range that both
extracted trees contain (413.4 ps to 421.3 ps) therefore meets output hold
at BC in both layouts.

The equivalence and gate-level runs of the 3-core build are given in the
following table. Each make call also set ``CORES=3``, and ``eq`` set
``EQ_THREADS=2`` and ``EQ_BUDGET_S=4800``. The run on the synthesized
netlist wrote to ``build/eq3_synth`` (``EQ_DIR``). The routed netlist is
that of the 3-core layout of ``9f08fd8`` above, which fails the layout
check on the ``core_io`` latency alone, and none of these runs depends on
that latency.

.. list-table:: Equivalence and gate-level runs, 3-core build of ``9f08fd8``
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Synthesized netlist, register bits of the RTL found by name
     - 35,444 of 35,691, the 247 absent ones listed as unread
     - every read bit
     - ``eq EQ_NETLIST=build/synth3/hwd_dcls.v``
   * - Synthesized netlist, equivalence with free registers
     - proved in 252 s on 2 threads, 370 s of processor time, 5.7 GB,
       1,961 outputs and 4,812 macro pins
     - proof
     - ``eq EQ_NETLIST=build/synth3/hwd_dcls.v``
   * - Synthesized netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls``
   * - Synthesized netlist, ``top3.smoke``
     - passed, 9.5 s run, 152 s with the build
     - pass
     - ``gls-top``
   * - Routed netlist, register bits of the RTL found by name
     - 35,399 of 35,691, the 292 absent ones listed as unread
     - every read bit
     - ``eq``
   * - Routed netlist, equivalence with free registers
     - proved in 243 s on 2 threads, 431 s of processor time, 5.9 GB,
       1,961 outputs and 4,812 macro pins
     - proof
     - ``eq``
   * - Routed netlist, reset from unknown values
     - every control output known for 256 cycles
     - pass
     - ``gls GLS_NETLIST=build/pnr3/results/asap7/hwd_dcls/base/6_final.v``
   * - Routed netlist, ``top3.smoke``
     - passed, 9.9 s run, 51 s with the build
     - pass
     - ``gls-top GLS_NETLIST=build/pnr3/results/asap7/hwd_dcls/base/6_final.v``

1.4.8 Layouts with the crossing bounds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both builds of the RTL of commit ``92e8b6a`` were synthesized with 3
threads, laid out with 3 threads and checked, with the crossing bounds of
section 1.2 in the constraints. Every target of the 3-core build was run
with ``CORES=3``. Each layout took about 8 minutes.

The figures of both layouts are given in the following table. The layout
figures are those that ``syn/check_layout.py`` read from the reports at the
end of ``make pnr``.

.. list-table:: Layouts of ``92e8b6a``
   :header-rows: 1
   :widths: 30 24 24 22

   * - Figure
     - 2-core build
     - 3-core build
     - Make target
   * - Synthesis slack before buffer repair, cells
     - -49.9 ps, 199,234
     - -52.5 ps, 212,760
     - ``synth``
   * - ``core_clk`` setup at WC, hold at BC
     - +144.1 ps, +54.9 ps
     - +208.0 ps, +50.4 ps
     - ``pnr``
   * - Outputs (``core_io``) setup at WC, hold at BC
     - +180.9 ps, +35.3 ps
     - +202.7 ps, +36.3 ps
     - ``pnr``
   * - ``ref_clk`` setup at WC, hold at BC
     - +13,494.6 ps, +77.7 ps
     - +13,509.5 ps, +78.5 ps
     - ``pnr``
   * - Worst crossing slack, unconstrained crossing endpoints
     - +2,108.2 ps (reference to core at WC), 0
     - +2,042.9 ps (count word at WC), 0
     - ``pnr``
   * - Cells after layout, macros
     - 289,578, 56
     - 297,107, 56
     - ``pnr``
   * - Nets routed, unrouted, router DRC violations
     - 295,934, 0, 0
     - 303,513, 0, 0
     - ``pnr``
   * - Tree of ``core_clk``, extracted, WC
     - 355.9 ps to 450.1 ps
     - 385.8 ps to 461.8 ps
     - ``pnr-check``
   * - Layout check
     - passed
     - passed
     - ``pnr-check``

Both trees at WC contain the ``core_io`` latency of 387 ps, so the layout
check passes for both builds.

The synthesized and the routed netlist of each build were proved equal to
the RTL with registers matched freely (``make eq``, with ``EQ_NETLIST``
naming the synthesized netlist for its proof). On all four netlists the
reset run leaves every control output known (``make gls``), and
``top.lock.smoke_s1`` and ``top3.smoke`` pass on the netlists of their
builds (``make gls-top``). The lock bit of the non-idempotent address and
the shown flags of the coprocessor request buffers, which nothing reads,
are listed in ``syn/unread_registers.txt``.

1.4.9 Layouts with the split-port fail-stop fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both builds of the RTL of commit ``58f6849`` were synthesized with 3
threads, laid out with 3 threads and checked. This RTL adds the strobe cut,
the dropped AR and the response flush of the split ports (interface
specification sections 3.1 and 5.8). Later commits change only assertions,
the testbench and documents. Every target of the 3-core build was run with
``CORES=3``, and each layout took about 15 minutes with two running side by
side.

The figures of both layouts are given in the following table.

.. list-table:: Layouts of ``58f6849``
   :header-rows: 1
   :widths: 30 24 24 22

   * - Figure
     - 2-core build
     - 3-core build
     - Make target
   * - Synthesis slack before buffer repair, cells
     - -49.3 ps, 199,495
     - +15.6 ps, 213,491
     - ``synth``
   * - ``core_clk`` setup at WC, hold at BC
     - +163.2 ps, +45.3 ps
     - +130.8 ps, +52.0 ps
     - ``pnr``
   * - Outputs (``core_io``) setup at WC, hold at BC
     - +183.0 ps, +34.3 ps
     - +111.1 ps, +39.8 ps
     - ``pnr``
   * - ``ref_clk`` setup at WC, hold at BC
     - +13,379.5 ps, +76.8 ps
     - +13,415.0 ps, +78.6 ps
     - ``pnr``
   * - Worst crossing slack, unconstrained crossing endpoints
     - +2,106.9 ps (reference to core at WC), 0
     - +2,078.6 ps (reference to core at WC), 0
     - ``pnr``
   * - Cells after layout, macros
     - 288,663, 56
     - 305,014, 56
     - ``pnr``
   * - Nets routed, unrouted, router DRC violations
     - 295,018, 0, 0
     - 311,417, 0, 0
     - ``pnr``
   * - Tree of ``core_clk``, extracted, WC
     - 380.2 ps to 456.2 ps
     - 403.8 ps to 479.1 ps
     - ``pnr``
   * - Tree of ``core_clk``, extracted, BC
     - 235.4 ps to 283.5 ps
     - 239.7 ps to 296.7 ps
     - ``pnr``
   * - Layout check
     - passed
     - failed, on the ``core_io`` latency alone
     - ``pnr-check``

Every slack of both builds is above zero at both corners. The 3-core
layout fails ``pnr-check`` only because its tree of ``core_clk`` at WC
starts 16.8 ps above the ``core_io`` latency of 387 ps. Two other layouts
were made for this figure, and their trees at WC are given in the
following table. With 400 ps both trees moved above the latency, so the
constraints keep 387 ps. The slack with the latency moved into the 3-core
tree was not read for these layouts.

.. list-table:: Tree of ``core_clk`` at WC against the ``core_io`` latency
   :header-rows: 1
   :widths: 34 22 22 22

   * - Layout
     - Latency
     - 2-core tree
     - 3-core tree
   * - RTL of ``a846b93`` (strobe cut and dropped AR only)
     - 387 ps
     - 376.8 ps to 437.9 ps
     - 389.6 ps to 460.9 ps
   * - RTL of ``a846b93``
     - 400 ps
     - 421.5 ps to 483.0 ps
     - 409.7 ps to 477.2 ps
   * - RTL of ``58f6849``
     - 387 ps
     - 380.2 ps to 456.2 ps
     - 403.8 ps to 479.1 ps

The synthesized and the routed netlist of each build of ``58f6849`` were
proved equal to the RTL with registers matched freely (``make eq``, with
``EQ_NETLIST`` naming the synthesized netlist for its proof). On all four
netlists the reset run leaves every control output known (``make gls``),
and ``top.lock.smoke_s1`` and ``top3.smoke`` pass on the netlists of their
builds (``make gls-top``). No register was added to
``syn/unread_registers.txt``.

1.4.10 Layouts with the retired-core request gates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both builds of the RTL of commit ``55396bc`` were synthesized with 3
threads, laid out with 3 threads and checked. This RTL drops the split-mode
requests of a retired core before its system port and its TCM half
(interface specification section 11.7). The gates depend on the retirement
hold, which is constant in the 2-core build, so that build's logic is
unchanged. Later commits change only assertions, the testbench and
documents. Every target of the 3-core build was run with ``CORES=3``, and
each layout took about 23 minutes with two running side by side on a loaded
machine.

The figures of both layouts are given in the following table.

.. list-table:: Layouts of ``55396bc``
   :header-rows: 1
   :widths: 30 24 24 22

   * - Figure
     - 2-core build
     - 3-core build
     - Make target
   * - Synthesis slack before buffer repair, cells
     - -49.3 ps, 199,495
     - -66.1 ps, 214,009
     - ``synth``
   * - ``core_clk`` setup at WC, hold at BC
     - +163.2 ps, +45.3 ps
     - +170.1 ps, +50.9 ps
     - ``pnr``
   * - Outputs (``core_io``) setup at WC, hold at BC
     - +183.0 ps, +34.3 ps
     - +147.2 ps, +41.1 ps
     - ``pnr``
   * - ``ref_clk`` setup at WC, hold at BC
     - +13,379.5 ps, +76.8 ps
     - +13,479.1 ps, +76.0 ps
     - ``pnr``
   * - Worst crossing slack, unconstrained crossing endpoints
     - +2,106.9 ps (reference to core at WC), 0
     - +2,018.1 ps (reference to core at WC), 0
     - ``pnr``
   * - Cells after layout, macros
     - 288,663, 56
     - 300,514, 56
     - ``pnr``
   * - Nets routed, unrouted, router DRC violations
     - 295,018, 0, 0
     - 306,921, 0, 0
     - ``pnr``
   * - Tree of ``core_clk``, extracted, WC
     - 380.2 ps to 456.2 ps
     - 401.6 ps to 477.1 ps
     - ``pnr``
   * - Tree of ``core_clk``, extracted, BC
     - 235.4 ps to 283.5 ps
     - 239.3 ps to 293.6 ps
     - ``pnr``
   * - Layout check
     - passed
     - failed, on the ``core_io`` latency alone
     - ``pnr-check``

The 2-core figures are those of the layout of ``58f6849`` (section 1.4.9).
Every slack of both builds is above zero at both corners. The 3-core
layout fails ``pnr-check`` only because its tree of ``core_clk`` at WC
starts 14.6 ps above the ``core_io`` latency of 387 ps.

``make pnr-latency`` reads the port slack of a finished layout again with
the source latency of ``core_io`` moved, and the tree left as extracted.
For the 3-core layout it gave the figures in the following table. Up to
420 ps every port slack stays positive at both corners. The output hold at
BC falls by about 1 ps for each ps of latency, and goes negative between
420 ps and 439.4 ps, the middle of the tree.

.. list-table:: Port slack of the 3-core layout of ``55396bc`` against the ``core_io`` latency
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Latency
     - Input setup, WC
     - Output setup, WC
     - Input hold, BC
     - Output hold, BC
   * - 387 ps
     - +170.1 ps
     - +147.2 ps
     - +284.3 ps
     - +41.1 ps
   * - 401.6 ps
     - +155.5 ps
     - +147.2 ps
     - +298.9 ps
     - +26.5 ps
   * - 420 ps
     - +137.1 ps
     - +147.2 ps
     - +317.3 ps
     - +8.1 ps
   * - 439.4 ps
     - +117.7 ps
     - +147.2 ps
     - +336.7 ps
     - -11.3 ps

The worst output setup path starts at an input port, so the latency cancels
on it. These readings are of one layout. A layout made with another
latency gives another tree, because the tree step partly aims at the
latency.

The synthesized and the routed netlist of each build of ``55396bc`` were
proved equal to the RTL with registers matched freely (``make eq``, with
``EQ_NETLIST`` naming the synthesized netlist for its proof). On all four
netlists the reset run leaves every control output known (``make gls``),
and ``top.lock.smoke_s1`` and ``top3.smoke`` pass on the netlists of their
builds (``make gls-top``). No register was added to
``syn/unread_registers.txt``.

1.5 Not run
-----------

No equivalence proof of the block pairs the registers one to one. The
paired runs ended without an answer, although every register carries the
same name on both sides, so the duplicated copies are shown present only by
the lookup by name. Whether the pairs fail on the size of the search, on
logic that agrees only on states reached from reset, or on the unknown
defaults of the reference's unique cases, was not found.

Every unit of the top but the commit buffer was synthesized alone and
proved equal to its RTL module with paired registers, each in under 40 s.
These runs were made by hand on the RTL of ``968e49a``. They cover netlists
of their own, not the block's flat netlist. The commit buffer was not tried
alone, and a proof of the block's own netlist unit by unit, which needs
synthesis to keep the hierarchy of the units, was not set up.

No design rule deck beyond the router's own check exists for the kit, and no
LVS or IR drop analysis was run.
The fault campaigns and the self-test stuck-fault tests cannot run on the
netlist, because they force nets inside the units.
The top-level tests of ``top_cop.list`` drive the coprocessor ports on the
RTL only. The tests of ``gls-top`` leave the ports idle, so the coprocessor
buffers of the netlists are checked by the equivalence proofs and the reset
run alone.

1.6 Known issues
----------------

Hold is repaired on wires estimated from the placement and the global
route, and the extracted layout comes out faster. In the first layout of
``968e49a`` (section 1.4.1), which had no margin, the fastest outputs
(``o_c0_rdata``) missed hold at the fast corner by 40.4 ps after
extraction. On ``o_prdata[17]`` the estimate put the launch clock at
244.8 ps and the path behind it at 113.6 ps, and extraction at 215.2 ps
and 85.9 ps, 57 ps earlier in all. The repair therefore pads every hold
path to 80 ps on estimated wires. At the clock tree step this inserted
43,452 hold buffers, against 14,358 with a margin of 50 ps, which left an
output 7.3 ps short, and 4,257 with none. A hold repair on the extracted
layout would need far fewer buffers, but the stock flow has no such step.

In the 3-core build the padding reached the inputs. The capture registers
of the comparator take the core outputs almost straight from the ports, and
in the layout of ``9fea8ec`` the repair put up to 18 hold buffers on input
nets that the region decodes and the TCM majority also read, so three
input paths missed setup by up to 51.8 ps (1.4.3). With the region hits
voted after the decode (``97a5056``, 1.4.5) those paths meet setup.

One ``core_io`` latency serves both builds. In the 3-core layout of
``55396bc`` the extracted tree of ``core_clk`` at WC starts 14.6 ps above
the latency of 387 ps, so ``pnr-check`` fails for that build alone
(section 1.4.10). Read at 401.6 ps, the lower end of that tree, every port
slack stays positive, with +26.5 ps of output hold at BC. The 3-core layout
of ``92e8b6a`` held the latency 1.2 ps above the lower end of its tree
(section 1.4.8), and the 3-core layouts of ``97a5056``, ``9f08fd8`` and
``58f6849`` failed on this figure (sections 1.4.5, 1.4.7 and 1.4.9).
Raising the latency to 400 ps moved both trees above it.

The extracted tree of ``core_clk`` at the slow corner spread over
143.8 ps in the layout of release 1.0, where the tree step reported skews of
15 ps to 100 ps on estimated wires, and over 169.5 ps in the layout of
``99e4942``, where it reported 137.8 ps. Between layouts of one netlist
its range moved by up to 43 ps, also where the ``core_io`` latency was
lowered, so the figure in the constraints must be checked after every
layout, which ``pnr-check`` does.

The router closes the layout only at the macro positions of the fixed die.
With each spine moved by up to 2.7 um, so that its seam and pin edges kept
clear of the core M5 straps, the router left 2,282 violations (189 shorts)
on the netlist of ``b32bb85``, nearly all within 20 um of the pin edges of
the undo filter spine and the east column of the ring, and the final
extraction stopped. On the netlist of ``474043f``, whose smaller area moved
the spines by about 0.6 um, the power grid step left out M4 to M5 vias at
the seam of two TCM banks 868 times, and that layout was stopped before
detailed routing ended.
The cause of the violations at the moved positions was not found, so a
change of die or macro positions must be routed before it is kept.

The power grid step prints 20 warnings of M5 to M6 vias that are not
inserted, within 0.1 um of the lower edge of a register file, where a core
M6 strap crosses the end of the macro's own M5 strap. Every register file
is crossed by other M6 straps, but no IR drop analysis was run.

The TCM banks span the width of the lower band, so the TCM's logic reaches
tiles up to some 340 um apart. Every register-to-register path met the
clock in the layouts of ``92e8b6a``, but a tighter spine pitch was not
tried.
