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
     - 512 x 72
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
     - reference of every core-domain port delay, 510 ps source latency
   * - ``ref_clk``
     - 20,000 ps
     - ``i_ref_clk``
     - watchdog and clock-monitor counters, ``i_ref_rst_n``

The registers beyond the ports are taken to hang on the SoC's tree of the
core clock, with the same insertion delay as the block's own tree.
``core_io`` therefore carries 510 ps of source latency, the middle of the
tree of the previous layout (496 ps to 524 ps), and until the clock tree is
built ``core_clk`` carries the same figure as ideal latency. The
first layout, with port delays against an ideal clock, left every input
path 537 ps short of hold at the fast corner behind a tree of 373 ps to
685 ps. ``core_clk`` and ``core_io`` are asynchronous to ``ref_clk``.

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
     - ``syn/check_layout.py`` on the reports of the last layout.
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

The stock flow needs the following settings for this block: both corners
(``CORNERS = WC BC``) with the macro libraries added to each, a macro halo
of 8 um at the sides and 2 um above and below, rows kept 8 um from the
macros' sides, the power grid of ``syn/pdn.tcl``, and GDS allowed to be
empty for the ``fake*`` macros. A final report step (``syn/final_checks.tcl``) writes ``6_final_checks.rpt``, which
holds the worst setup and hold slack of every corner and clock, the routed
and unrouted signal nets, and the cell and macro counts.

``pnr-check`` fails when that report or the router's DRC report or metrics
are missing, when a section, corner or clock is absent or a line cannot be
read, when any slack is negative, when any net is unrouted, or when the
router left any DRC violation.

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
(valids, readies, interrupts, core resets, halt, resume, save and restore
handshakes, fail-safe pins) to be known at every core cycle for 256 cycles.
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
flip-flop stops the build.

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
of those can run under ``GATE_LEVEL``.

The commit probe cannot be tied off. A build with ``o_tb_commit`` held low
failed the smoke test on the netlist, first with writes that left before
their epoch closed and then with the closing commit missing.

1.4 Results
-----------

The figures in the following table were measured, with the make target
named in each row, on the RTL before the last changes to the commit buffer
and the register block. Those of the release RTL follow in a second table. Slack is in picoseconds and is worst over
the endpoints of each clock. Synthesis slack is taken with ideal clocks and
wires by fan-out alone, before any buffer repair. The layout rows come from
one run of the whole block with the settings of this release, on the
netlist of the synthesis rows. That run is the flow of ``make pnr``,
continued from a floorplan made with the same settings.

.. list-table:: Results
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Setup, ``core_clk``, synthesis
     - -371.5 (commit buffer merge)
     - 0 or more
     - ``synth``
   * - Setup, ``ref_clk``, synthesis
     - +18,136.7
     - 0 or more
     - ``synth``
   * - Setup, outputs, synthesis
     - +198.7
     - 0 or more
     - ``synth``
   * - Cells, register bits, area
     - 173,812, 31,619, 86,481 um2 with 56 macros
     -
     - ``synth``
   * - Clock tree of ``core_clk``
     - 459.1 ps to 483.2 ps latency, 24.1 ps skew
     -
     - ``pnr``
   * - Setup, worst of all clocks, WC, after global route
     - -234.0 (``i_rst_n`` to ``o_c1_tcm_err``), 130 endpoints below 0
     - 0 or more
     - ``pnr``
   * - Setup, ``core_clk``, WC, after global route
     - +31.3 (commit buffer merge window to pin registers)
     - 0 or more
     - ``pnr``
   * - Hold, worst of all clocks, WC, after global route
     - +21.0 (checkpoint RAM write data)
     - 0 or more
     - ``pnr``
   * - Router DRC violations
     - 403 (98 shorts), after 4 rounds
     - 0
     - ``pnr``
   * - Routed signal nets
     - 202,939, none unrouted
     - every net
     - ``pnr``
   * - Cells and macros after layout
     - 197,549 cells, 56 macros
     -
     - ``pnr``
   * - Final extraction and report
     - stopped on 96 faults of the layout (see 1.6)
     - report written
     - ``pnr``, ``pnr-check``
   * - ``top.lock.smoke_s1`` on the synthesized netlist
     - passed, 43 s run, 6 min 49 s with the build
     - pass
     - ``gls-top``
   * - Equivalence, synthesized netlist
     - no answer within the 2,400 s budget (2 threads, shared machine)
     - proof
     - ``eq EQ_NETLIST=build/synth/hwd_dcls.v``

The final report stops on the shorts, so the slack of the routed database
was read with the commands of ``syn/final_checks.tcl``, with propagated
clocks and wires estimated from the placement. The following table gives
the worst slack of each corner, clock and check. Paths to the outputs are
counted under ``core_io``.

.. list-table:: Slack of the routed layout, placement-estimated wires (ps)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Clock
     - Setup, WC
     - Hold, WC
     - Setup, BC
     - Hold, BC
   * - ``core_clk``
     - +64.2
     - +55.3
     - +533.3
     - +12.2
   * - ``core_io``
     - -329.6
     - +310.9
     - +221.9
     - +15.6
   * - ``ref_clk``
     - +13,826.6
     - +64.9
     - +13,909.5
     - +29.2

The RTL of this release was synthesized again after the layout, but not
laid out. It differs from the laid-out netlist in the commit buffer's write
side, its merge pipeline and strobe code, and the select copies of the
register block. The following table gives its figures.

.. list-table:: Synthesis of the release RTL
   :header-rows: 1
   :widths: 40 24 16 20

   * - Figure
     - Result
     - Target
     - Make target
   * - Setup, ``core_clk``
     - -144.4 (read return stage to merge address)
     - 0 or more
     - ``synth``
   * - Setup, ``ref_clk``
     - +18,164.1
     - 0 or more
     - ``synth``
   * - Setup, outputs
     - +171.8
     - 0 or more
     - ``synth``
   * - Cells, register bits, area
     - 173,708, 32,708, 86,904 um2 with 56 macros
     -
     - ``synth``
   * - Reset from unknown values on this netlist
     - every control output known for 256 cycles
     - pass
     - ``gls GLS_NETLIST=...``
   * - ``top.lock.smoke_s1`` on this netlist
     - passed, 19 s run
     - pass
     - ``gls-top GLS_NETLIST=...``

Its own layout estimate of synthesis misses the clock by 8 ps, with the
latest path from ``i_c0_awaddr`` to ``o_c0_awready``. The worst endpoints
before repair are the merge's address and pin registers, reached from the
read return stage of the commit buffer, and the beat head of the write
side, reached from the descriptor head.

The merge of the commit buffer was brought from -414.0 ps to the figures
above in four steps, each measured with ``make synth``: the corrected ring
beat registered before the merge, the merged word registered before the
held RAM write with each byte's source chosen a stage earlier, the burst
select split into pick, fetch and decode cycles, and the ring read port held
by the merge through a burst. The merge now has four bypass registers and
three select cycles.

The earlier layouts were made on a netlist of 132,166 cells with a 2 um
macro halo at all sides and the platform's power grid. They left 1,309
(40% utilization, 2 um row halo) and 315 (35%, 8 um row halo) router DRC
violations, nearly all on M4 at the pin edges of the ``fakeregfile_128x64``
macros, and their equivalence proofs passed.

The equivalence and gate-level runs of the RTL that was laid out, before
the block reset and the region decode were registered and the commit buffer
was retimed, are given in the following table. The routed netlist is that
of the layout with the macros in fixed back-to-back columns. It was made
from the synthesized netlist of the first rows, which synthesis wrote again
here byte for byte. Wall times are on 4 threads of the checker unless a row
says otherwise. The earlier run that gave no answer within 2,400 s on 2
threads, beside a layout, was not reproduced on this netlist.

.. list-table:: Equivalence and gate-level runs, RTL of the layout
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
netlist. It was checked after the worktree had moved to the current RTL, so
the reference, stages and job of the first routed run were used again by
hand, and ``top.lock.smoke_s1`` was not run on it, because the harness now
follows the current RTL.

The following table gives the same runs on the current RTL, whose netlist
holds 170,939 cells and 32,964 register bits (``make synth``). It has not
been laid out here. The RTL between the two, with the registered block
reset but before the retimed commit buffer, was also proved equal to its
netlist (828 s on a loaded machine) and passed ``gls`` and ``gls-top``.

.. list-table:: Equivalence and gate-level runs, current RTL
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
These runs were made by hand on the RTL of the layout. They cover netlists
of their own, not the block's flat netlist. The commit buffer was not tried
alone, and a proof of the block's own netlist unit by unit, which needs
synthesis to keep the hierarchy of the units, was not set up.

The routed netlist of the current RTL was neither proved nor simulated,
because no layout of it had finished.

The fault campaigns and the self-test stuck-fault tests cannot run on the
netlist, because they force nets inside the units.

1.6 Known issues
----------------

Every signal pin of a register file lies on one M4 edge, at a pitch of
0.144 um in the 128 x 64 macro, with the M4 power rails 24 nm inside that
edge. With the former 2 um halo the macro placer set these macros side by
side, about 2.1 um from a pin edge to the back of the next macro, and put
the pin edges of the undo filter 2.5 um from a TCM bank. Core M5 straps
also crossed some pin edges and dropped M4-M5 vias among the pins. The
settings of this release give the macros an 8 um halo at their sides and
give the register files their own M5 straps 2 um in from both sides, so
every pin edge has at least 8 um of free space in front of it and no power
via within 0.5 um of its pins.

The router still leaves 403 violations, every one within 0.1 um of a
register-file pin edge. 329 lie on ``u_cbuf.u_ring`` row 1 column 0, whose
pin edge faces the pin edge of row 2 column 0 across a 16 um channel
without rows, so about 420 pins escape into the same channel. 49 lie on
``u_tcm.u_undo.g_filter[0]`` row 0 and 20 on ``u_cbuf.u_ring`` row 3
column 1. A placement in which no two pin edges face each other (by
orientation or a fixed macro placement) has not been tried. Because of the
shorts, the final extraction does not run and ``pnr-check`` fails on the
missing final report.

After global route, 130 output endpoints miss setup at the slow corner,
the worst by 234.0 ps. In the routed database with estimated wires 144 miss
it, the worst by 329.6 ps. Of these paths 142 start at ``i_rst_n`` and run
through combinational logic to an output within the same cycle, and two
run from ``i_c0_awaddr`` and ``i_c0_araddr`` to outputs. The worst passes
the TCM read decoder to ``o_c1_tcm_err``. In ``hwd_chan`` the input feeds
``core0_rst_n`` (``i_rst_n & i_core_rst_n``) with no register between. With
30% of the period for each port, such a path has 941 ps. Synthesis does
not see these paths, because it leaves both resets untimed. Every
register-to-register path meets the clock.

The port delays take 510 ps of insertion delay on the SoC's core clock
tree, the middle of the tree of the previous layout. The tree of this
layout has 459.1 ps to 483.2 ps.
