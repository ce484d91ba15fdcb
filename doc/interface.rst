===============================================
Hawea-DCLS Interface Specification
===============================================

1. Description
==============

Hawea-DCLS wraps two external 64-bit cores as one delayed-lockstep channel.
Core 0 (the main core) is served directly. Core 1 (the shadow core) sees
every input of core 0 delayed by the skew S, which is 0 to 3 core cycles.
Every output of both cores is compared by two independent comparators
before any effect leaves the block, and a fence gate stops the outputs
within S + 3 cycles of the first mismatching output.

Execution is cut into epochs. External writes wait in a commit buffer and
are released only when the epoch closes with a clean checkpoint. Writes to
the 128 KiB tightly coupled memory (TCM) take effect at once, and the old
data is logged for undo. On a mismatch the block fences the outputs,
discards the open epoch, undoes the logged TCM writes, restores the last
checkpoint into both cores and restarts them on the same cycle. A counter
separates transient faults from permanent ones and ends in fail-stop.

In split mode the two cores run independently, each on its own system port
and its own half of the TCM, without compare.

The block is instantiated once per real-time cluster. The top module is
``hwd_dcls``.

2. Clocks and Resets
====================

The block has two clock domains, listed in the table below.

.. list-table:: Clock domains
   :header-rows: 1

   * - Clock
     - Frequency
     - Reset
     - Logic
   * - ``i_clk``
     - 425 MHz
     - ``i_rst_n``
     - everything except the watchdog and clock-monitor counters
   * - ``i_ref_clk``
     - 50 MHz, independent of ``i_clk``
     - ``i_ref_rst_n``
     - watchdog and clock-monitor counters

Both resets are synchronous and active low. The SoC delivers each one
already synchronized to its own clock and holds it for at least 16 cycles
of that clock.

2.1 Core-domain reset
---------------------

A core-domain reset returns every core-domain register to its reset value,
holds both cores in reset (``o_cN_rst_n`` low), closes both fence copies,
empties the commit buffer, the undo log and both checkpoint buffers, and
disarms the watchdog. After the reset the TCM controller writes zero data
with valid check bits to every TCM word, which takes 2,048 cycles with the
TCM ready low, so a word never written since the reset reads as zero. While
``i_rst_n`` is low every ready and valid that the block drives is low, so
no port accepts or presents a transfer.

The block registers ``i_rst_n`` once, and that copy resets the core-domain
logic, so the logic enters and leaves reset one cycle after ``i_rst_n``.
The ports are gated by both. The table below gives the port behaviour
around a reset, where cycle 0 is the first cycle in which ``i_rst_n`` is
seen high.

.. list-table:: Ports around a core-domain reset
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Ports
   * - ``i_rst_n`` low
     - every ready and valid, ``o_pready``, ``o_pslverr``, ``o_cN_tcm_err``,
       the request lines, halt, resume, save request and ``o_cN_rst_n`` low
       from the first cycle of the reset
   * - 0
     - as in reset, because the logic behind the ports is still in reset
   * - 1 on
     - the logic runs from its reset state, and the start-up of section 2.3
       begins, so each port can first be ready or valid in this cycle
       (``o_pready`` in cycle 2 for an access already presented)
   * - 2,049
     - first cycle in which the TCM ready can be high, after the 2,048
       cycles of the TCM initialization

The ready, valid, request and reset outputs of both cores and both system
ports, and ``o_pready`` and ``o_pslverr``, depend on ``i_rst_n`` through
one gate. ``i_rst_n`` must therefore arrive within the input budget of a
data input. The core resets ``o_cN_rst_n`` are the AND of ``i_rst_n`` and
a register of the block, and a core must sample them on ``i_clk``.

A core-domain reset also drops the reference domain's copy of the
watchdog and clock-monitor settings, which disarms both. After the reset
the core domain ignores the WDT and CLKMON pairs (sources 17 and 18) until
the reference domain has acknowledged the second settings transfer that
started after the reset. That transfer carries the defaults, because the
first one can be answered by an acknowledge from before the reset. An alarm
that stood before the reset is therefore never raised again by it, and
neither source is raised after the reset until the defaults are changed.

The SoC must isolate and flush, or reset, the interconnect side of both
system ports before it releases ``i_rst_n``. A response that arrives at a
system port after the reset for a request made before it would otherwise
be taken as the answer to a new request with the same ID.

2.2 Reference-domain reset
--------------------------

A reference-domain reset alone restarts the watchdog and clock-monitor
counters. It raises fault source 19 (REF_RST) in the core domain and no
other source. The core domain ignores the WDT and CLKMON pairs while it
sees the reference domain in reset. While the reset lasts, APB accesses to
the reference-domain registers (0x180 to 0x1BC) end with PSLVERR. When it
ends, the reference domain reloads its configuration from the core-domain
registers, which are the master copy. The clock monitor arms only once its
sample of the core count was taken after the reset, so the first window
after the reset, like every later complete window, counts the core cycles
of that window to within one (4,250 +/- 1 for the default window of 500 at
the nominal clocks).

2.3 Start-up
------------

After the core-domain logic leaves reset, one cycle after ``i_rst_n``
rises, the sequencer holds both cores in reset for 17 cycles with halt
requested, releases them together (core 1 S cycles after
core 0), waits until both report halted, restores the active checkpoint
(empty after reset, so both cores start from their reset state), runs the
comparator self-test, opens the fence and resumes both cores.

3. Ports
========

All ports are synchronous to ``i_clk`` except ``i_ref_clk`` and
``i_ref_rst_n``. Widths are those of ``hwd_pkg``.

3.1 Core ports
--------------

Each core N (0 or 1) connects to the ports in the table below. The AXI4
port is a subordinate with 64-bit data, 40-bit address and 4-bit IDs. A
core may have up to 8 reads and 8 writes outstanding and bursts of up to
16 beats. Write data is not interleaved. In a narrow read beat the bytes
outside the active lanes are undefined, and a core must not use them.

AxLOCK is compared between the cores like every other request field. In
lock mode the block gives no exclusive-access support, as AXI4 (section
A7.2) allows for a subordinate. An exclusive read is answered as a normal
read (OKAY, never EXOKAY), and an exclusive write is performed like a normal
one. In split mode AxLOCK and the system's responses, EXOKAY included, pass
unchanged.

.. list-table:: Ports of core N
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_cN_aw*``, ``i_cN_w*``, ``i_cN_bready``, ``i_cN_ar*``, ``i_cN_rready``
     - in
     - AXI4
     - core's AXI4 requests (AW: id, addr, len, size, burst, lock, cache, prot, qos)
   * - ``o_cN_awready``, ``o_cN_wready``, ``o_cN_b*``, ``o_cN_arready``, ``o_cN_r*``
     - out
     - AXI4
     - block's AXI4 responses
   * - ``i_cN_tcm_req``, ``i_cN_tcm_we``
     - in
     - 1
     - TCM request and write enable
   * - ``i_cN_tcm_addr``
     - in
     - 14
     - TCM word address (byte address bits 16 to 3)
   * - ``i_cN_tcm_wdata``, ``i_cN_tcm_wstrb``
     - in
     - 64, 8
     - TCM write data and byte strobes
   * - ``o_cN_tcm_ready``
     - out
     - 1
     - request accepted in this cycle
   * - ``o_cN_tcm_rdata``, ``o_cN_tcm_err``
     - out
     - 64, 1
     - read data and uncorrectable-error flag, the cycle after an accepted read
   * - ``i_cN_irq_in``
     - in
     - 64
     - level-sensitive interrupts from the SoC for core N
   * - ``o_cN_irq``
     - out
     - 64
     - interrupts to core N
   * - ``i_cN_dbg_req_in``
     - in
     - 1
     - level-sensitive debug request from the SoC for core N
   * - ``o_cN_dbg_req``
     - out
     - 1
     - debug request to core N
   * - ``o_cN_irq_hold``
     - out
     - 1
     - request hold, no request is taken while high
   * - ``o_cN_halt_req``
     - out
     - 1
     - halt request (level)
   * - ``i_cN_halted``
     - in
     - 1
     - core is halted at an instruction boundary
   * - ``o_cN_resume``
     - out
     - 1
     - one-cycle pulse, leave the halted state
   * - ``o_cN_rst_n``
     - out
     - 1
     - core reset, active low
   * - ``o_cN_save_req``
     - out
     - 1
     - request the state on the save stream (level, while halted)
   * - ``i_cN_save_valid``, ``i_cN_save_data``, ``i_cN_save_last``, ``o_cN_save_ready``
     - in, in, in, out
     - 1, 64, 1, 1
     - save stream of up to 256 words
   * - ``o_cN_rest_valid``, ``o_cN_rest_data``, ``o_cN_rest_last``, ``i_cN_rest_ready``
     - out, out, out, in
     - 1, 64, 1, 1
     - restore stream of up to 256 words

In lock mode core 0's ports are served directly. Every value presented to
core 0 on cycle t is presented to core 1 on cycle t + S, except the
coprocessor ready and result (section 12), including the readies, the reset, halt, resume, save ready, the restore stream and the
request lines described below. TCM read data reaches each core from its own
SECDED decoder. Core 1 never reaches the system, and its TCM request serves
only as the check copy of core 0's. Its address, write data and strobes give
the check bits of core 0's writes, and its request, write enable, address
and strobes are compared with core 0's write (section 5.6). In split mode each core is served on its own, with
no skew.

A core that the sequencer holds in reset (``o_cN_rst_n`` low) is given no
B, R or restore valid, as the AXI4 reset rule requires of a subordinate.

Each core has three request lines: its interrupts ``o_cN_irq``, its debug
request ``o_cN_dbg_req`` and its hold ``o_cN_irq_hold``. The interrupt and
debug request lines carry their sources unmasked. The hold line tells the
core to take no request (section 4, items 7 and 9).

In lock mode both cores take their interrupt and debug request lines from
the lock-mode source L. L is core 0 after a block reset, and after a lock
entry it is CTRL.LOCK_SRC as sampled for that entry, so the requests follow
the program that continues in lock mode. The lines ``i_cK_irq_in`` and
``i_cK_dbg_req_in`` of the other core K are ignored in lock mode. In split
mode core N takes ``i_cN_irq_in`` and ``i_cN_dbg_req_in``.

The hold-off H is a level of the sequencer. H rises in the cycle after a
recovery starts, which is the cycle in which the recovery discards the open
epoch and puts the cores in reset. It falls in the cycle after the resume
pulse that ends the recovery. When the replay slot then keeps a
non-idempotent access that the cores have not yet repeated (section 5.5),
H stays high until the commit buffer has taken the repeated access, and
falls at most 16 cycles after the address handshake of that access at core
0, or, when a close starts before then, in the cycle after that close's
resume. The commit of a lock exit also ends H. A recovery that starts while H is
high leaves it high, a fail-stop does not change it, and a block reset
clears it. The bound that follows for a request raised during a recovery
is given in section 5.7.

The block keeps a low record of one bit for each interrupt line and for
the debug request of L. A bit is set in every cycle in which its line
(``i_cL_irq_in[k]`` or ``i_cL_dbg_req_in``) is low, and every bit is
cleared by each commit of a checkpoint (epoch close, lock entry, lock exit
and, with three cores, forward recovery). The cycle of the commit counts
for the new record, so in cycle t a bit is set exactly when its line was
low in at least one cycle from the last commit to cycle t - 1. During a
lock entry L is the entry's source from the cycle in which the entry
starts.

In lock mode, while H is high, core 0 sees each line whose record bit is
set as low, and core 1 sees the same S cycles later, with the rest of core
0's lines. A line whose bit is clear keeps its source value. H is high
from the cycle after the discard at least to the cycle of the resume
pulse, so each restored core spends at least one cycle out of reset under
the hold after its last restore word, and item 9 of section 4 clears the
restored taken flag of every recorded line before H falls. A request that
was served, dropped and raised again after the last commit is therefore
taken again once H falls.

The hold lines are low in split mode. They stay low when a recovery starts
after the commit of a lock entry and holds the cores in reset before the
mode changes to lock, although H is then high. From the cycle in which the
mode changes, core 0 sees H and core 1 sees it S cycles later. The record
changes no line in split mode, so a core in split mode always sees its own
lines.

The lock exit clears the taken flags of the core whose lines change source,
which is the core X other than L (core 1 when L is 0, core 0 when L is 1).
The clear window W lasts from the cycle after the commit of the lock exit to
the cycle before the cores resume in split mode, which is at least 5 cycles.
In W both cores are halted.

The request lines follow the rules in the table below. The first matching
row applies. Core 0's lines are not registered, so ``o_c0_irq``,
``o_c0_dbg_req`` and ``o_c0_irq_hold`` follow their sources in the same
cycle.

.. list-table:: Request lines to the cores
   :header-rows: 1
   :widths: 22 39 39

   * - Condition
     - ``o_c0_irq``, ``o_c0_dbg_req``, ``o_c0_irq_hold``
     - ``o_c1_irq``, ``o_c1_dbg_req``, ``o_c1_irq_hold``
   * - ``i_rst_n`` low
     - 0, 0, 0
     - 0, 0, 0
   * - W
     - 0, 0, 1 if core 0 is X and not retired
     - 0, 0, 1 if core 1 is X and not retired
   * - lock mode, H high
     - ``i_cL_irq_in`` and ``i_cL_dbg_req_in`` with each recorded line 0, 1
     - core 0's three lines of S cycles earlier
   * - lock mode
     - ``i_cL_irq_in``, ``i_cL_dbg_req_in``, 0
     - core 0's three lines of S cycles earlier
   * - split mode
     - ``i_c0_irq_in``, ``i_c0_dbg_req_in``, 0
     - ``i_c1_irq_in``, ``i_c1_dbg_req_in``, 0

In W core L keeps the lock-mode row. W is applied after the skew line, so
when core 0 is X, core 1 sees core 0's lock-mode row of S cycles earlier,
without the W row. In the first S
cycles after the core-domain logic leaves reset core 1 sees the zero lines
of the reset.
While the cores are held in reset by the sequencer, or halted, the lines
follow the table as well. The mode changes only while both cores are halted
or in reset. From the cycle in which it changes, core 1's lines come from
the row of the new mode, which on a lock entry is core 0's lines of S cycles
earlier, and L changes only while the cores are in split mode.

None of the request lines is in the compared vector, which holds the
outputs of core 0 and the readies and valids given to it. A difference
between the cores' lines shows only through the accesses that the cores
make in response.

3.2 System ports
----------------

System ports 0 and 1 are AXI4 managers with the widths of the core ports
(``o_sN_*`` outputs, ``i_sN_*`` inputs). In lock mode only port 0 is used
and port 1 drives no valid. In split mode port N carries core N.

The block keeps at most 8 reads and 8 writes outstanding per port. In lock
mode writes keep the ID that the core gave them, and each read is issued
with the number of its merge window (0 to 7) as its ID, so that the block
can return R beats to the cores in their own per-ID order. In split mode
both keep the core's ID. A valid that the block presents is never
withdrawn before its handshake, including when the fence closes.

In lock mode AWLOCK and ARLOCK of port 0 are always 0, so an exclusive
access of the cores leaves as a normal access. In split mode port N passes
core N's AxLOCK unchanged.

3.3 Configuration, alarms and status
------------------------------------

The remaining ports are listed in the table below.

.. list-table:: Configuration and safety ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr``, ``i_pwdata``, ``i_pstrb``, ``i_pprot``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4 requester signals
   * - ``o_prdata``, ``o_pready``, ``o_pslverr``
     - out
     - 32, 1, 1
     - APB4 completer signals
   * - ``i_alarm_t``, ``i_alarm_f``
     - in
     - 32, 32
     - external alarm pairs; pair k is (``i_alarm_t[k]``, ``i_alarm_f[k]``)
   * - ``o_irq``
     - out
     - 1
     - interrupt to the SoC (level)
   * - ``o_nmi``
     - out
     - 1
     - non-maskable interrupt to the SoC (level)
   * - ``o_failsafe``
     - out
     - 2
     - fail-safe pin pair

An alarm pair is healthy while its two rails differ. A pair with equal
rails (00 or 11) for two consecutive core cycles is an alarm. The pairs are
synchronized to ``i_clk`` inside the block.

While the fence is open the fail-safe pins toggle every core cycle in
antiphase (``o_failsafe[1] = ~o_failsafe[0]``). A pin that stops toggling
means failed. Each pin is driven by its own fence copy. Pins stop while a
fence copy is closed by a mismatch or a recovery, and for good on
fail-stop. The comparator self-test closes and reopens both copies
(section 5.2), and a copy closed inside the test window keeps its pin
toggling until it is reopened, so the pins keep toggling through a periodic
or epoch-close self-test that passes. A recovery stops them from its close
until the sequencer reopens the fence, including during the self-test that
the recovery runs.

3.4 Paths without a register
----------------------------

Every other output is driven from a register of the block. The outputs in
the table below also depend on inputs of the same cycle, and each such path
must fit in the 40% of the ``i_clk`` period that the port budgets leave
inside the block.

.. list-table:: Input-to-output paths
   :header-rows: 1
   :widths: 40 60

   * - Input
     - Outputs
   * - ``i_rst_n``
     - the readies, valids, request lines, halt, resume, save request and
       ``o_cN_rst_n`` of both cores, the valids and readies of both system
       ports, the coprocessor readies and valids of every core and
       coprocessor and the payloads that go with those valids,
       ``o_cpN_rst_n``, ``o_cN_tcm_err``, ``o_pready``, ``o_pslverr``
   * - ``i_cN_irq_in``, ``i_cN_dbg_req_in``
     - ``o_cN_irq`` and ``o_cN_dbg_req`` of core 0, and of core 1 at skew 0
       or in split mode (section 3.1)
   * - ``i_cN_tcm_we``, ``i_cN_tcm_addr``
     - ``o_cN_tcm_ready`` of the same core (bank and half select, write
       fence). In lock mode only core 0's inputs reach a TCM ready, which is
       ``o_c0_tcm_ready`` and, at skew 0, ``o_c1_tcm_ready``

4. Core Integration Contract
============================

The block relies on the following core behaviour. A core that does not
follow it is not supported.

1. A core halts at an instruction boundary after its accepted bus
   transactions complete. A load or store still waiting for its address
   handshake does not block the halt. That instruction has not executed,
   its request stays presented on the bus, and it proceeds after resume.
   The TCM ready is not held off by the halt request, and a TCM request
   that has not had its ready is withdrawn when the core halts and made
   again after resume.
2. Stores that have executed but have not been accepted on the bus,
   including partly gathered bursts, are part of the saved state. After a
   restore the core issues them again.
3. A halted core sends its complete state on the save stream while
   ``o_cN_save_req`` is high, and loads the restore stream after reset.
4. A core that leaves reset with halt requested stays halted before its
   first instruction.
5. Given the same inputs on the same cycles, a core produces the same
   outputs, including AXI4 and coprocessor payloads while their valid is
   low.
6. A core may present W beats before their AW. The block accepts a W beat
   only after the AW of its burst, which AXI4 allows because the block's
   AWREADY never waits for WVALID.
7. A core takes interrupts and debug requests only at an instruction
   boundary while it runs (not halted and not in reset) with
   ``o_cN_irq_hold`` low, and runs one handler at a time. A line is taken
   once per rising level. The core keeps a taken flag per line, which it
   clears at such a boundary where it sees the line low. At such a boundary
   where no handler is running it enters the handler of a line that is high
   with its taken flag clear, and sets that flag. The debug request has
   priority over every interrupt line, and among interrupt lines the lowest
   number wins. A line that is high but not taken at a boundary waits for
   the next one.
8. A core takes ``o_cN_dbg_req`` as an interrupt of its own kind and
   enters its debug handler. The handler's loads, stores and TCM accesses
   are ordinary accesses, compared and forwarded like any other, and the
   handler returns to the interrupted program. The block has no debug
   access path of its own, and a core must not reach its state or memory
   other than through its compared ports.
9. In every cycle in which ``o_cN_irq_hold`` is high and the core is out of
   reset, halted or running, the core enters no handler and sets no taken
   flag, and it clears the taken flag of every line that it sees low in
   that cycle. A handler that is already running goes on. Flags loaded from
   the restore stream are cleared by this rule from the cycle after the
   word that carries them.
10. The taken flags and the state of a running handler are part of the
    saved state, and a core leaves reset with every flag clear. After a
    recovery both cores resume with the flags of the last checkpoint and
    take no request until H falls (section 3.1). A line that was low in
    any cycle since the commit of that checkpoint is shown low while H is
    high, so item 9 clears its restored flag, and a request on it that is
    high when H falls is taken. A request on any other line that stays
    high across a recovery is taken after that only if its flag was clear
    at the checkpoint. Either way a request is served once, as in a run
    without the fault. A line that rises and falls while the hold is high
    is not taken. The lock exit leaves core X with every flag clear and
    core L with its own (section 3.1). A lock entry restores the flags of
    core L into both cores, which then see core L's lines.

11. A core halts only when every coprocessor request that it made has had
    its result handshake. A request still waiting for its handshake does
    not block the halt, and it proceeds after resume, as item 1 gives for
    a load.

5. Lock-Mode Operation
======================

5.1 Compare and fence
---------------------

Core 0's full output vector, together with the readies and valids that the
block gave it, is delayed by S cycles and compared with core 1's live
vector by both comparator copies. Each copy registers its inputs, reduces
the pairs (a, not b) through a two-rail checker tree with one pipeline
register, and registers a two-rail alarm. A vector compared at cycle t
raises its alarm at t + 3.

A transfer that core 0 made on cycle t is forwarded to the commit buffer,
the system port or the checkpoint engine on cycle t + S + 3, together with
its verdict. It is admitted only while both fence copies are open and both
alarm registers hold a code word, so the mismatching transfer itself never
leaves. This admission stop at t + S + 3 is the fence time of sections 1
and 10. Either alarm closes both fence copies on the next cycle
(t + S + 4), and only the sequencer reopens them.

Readies to core 0 are issued on credit, so the compare pipeline never
stalls. AWREADY and ARREADY depend on the credits and on registered state
only, never on the address, ID or other payload of the same cycle. While
any region of section 5.5 is enabled, AWREADY and ARREADY are given only to
a request that was presented without a handshake in the previous cycle, so
every AW and AR then takes at least two cycles. With no region enabled they
do not wait. No AW or AR ready is given while ``o_c0_halt_req`` is high, so
an address that is still waiting when the halt is requested stays
presented through the halt and is taken after the resume (section 4, item
1). The halt of a lock exit is the exception, and there the address is
taken in split mode as section 6 gives.

TCM reads go to the TCM controller at once. TCM writes are refused
(ready low) while a fence copy is closed. A lock-mode TCM write reaches its
bank S cycles after the handshake, when core 1 presents the same write, and
its check bits are computed from core 1's copy (see 5.6).

5.2 Comparator self-test
------------------------

At every epoch close, and otherwise once SELFTEST_PERIOD running cycles
(4,096 by default) have passed since the last self-test began, not counting
self-tests, closes and recoveries, the sequencer quiesces the core ports. It stops giving readies to
core 0, stops presenting new R, B and restore beats, and waits until every
beat already presented has been taken and its verdict has come back clean.
It then masks the comparator alarms towards the fault unit and runs the
test on both copies. Phase 1 applies four equal pattern pairs that give
every checker cell all four code-word inputs, and any non-code alarm fails.
Phase 2 applies complementary patterns to one copy at a time, so that each
alarm word is non-code while the other is a code word, and a code alarm
(stuck at equal) fails. The test takes 24 core cycles from its start to its
verdict. The comparators load the live vectors again from step 20, so that
the alarm pipeline is full when the mask is lifted. A core output that
reaches the comparators in steps 0 to 19 is therefore not compared, and one
that reaches them in steps 20 to 23 is compared as usual. With three cores
the test is longer (section 11.3). A SELFTEST_PERIOD of 0 acts as 1, so
that the cores run for a single cycle between self-tests.

The fence is checked within the same window. The test drives the reopen,
fail-stop and recover close terms of both fence copies for single cycles,
and a test valid at each gating stage shows the admission of each copy.
Both copies must admit before and after the closed steps, and neither may
admit while an alarm word is non-code, while a close term is active, or
while a copy is closed without a reopen. Any admission off its expected
state fails the test. A failure raises fault source 2, and the fail-safe
pins stop after a failed test.

The compare of the two TCM check-bit sets in each bank is checked in the
same window. From step 4 the test sends ten pairs to every bank in place
of the two encoder outputs: two equal pairs (all zeros and all ones) and
then eight pairs that differ in one bit each. Each bank must report
agreement for the first two and a difference for the other eight, and a
wrong verdict from any bank fails the test. The scrubber pauses while the
pairs are applied.

A recover request from the fault unit inside the window ends the test in
the same cycle without a verdict. The test drives no further fence term,
source 2 is not raised, and the request closes the fence and starts one
recovery as it would outside the window. The recovery runs its own
self-test before the fence is reopened. The comparator alarms stay masked
towards the fault unit until the test patterns have left the comparators,
so the abort raises neither source 0 nor source 1.

A fail-stop inside the window ends the test in the same way. It raises
neither source 2 nor sources 0 and 1, and no further self-test runs until
the next core-domain reset. In both cases a test that has already found a
fault in an earlier cycle of the window still fails and raises source 2,
because that fault can be the cause of the request or the fail-stop.

The fault unit's reaction select is swept every SELFTEST_PERIOD cycles,
counted from the start of the previous sweep, in lock mode, split mode and
during mode changes alike. The sweep takes 148 cycles and runs beside normal
operation. The register block presents every reaction code on every source
and then injects the sources in groups of five, one source to each
reaction tree. In the last 64 cycles (the walk part) it passes its own
copies of the reaction and injection fields again, with the codes flipped
under a mask that changes every cycle and the injection of one source
flipped in each cycle, so every line that carries the configuration to the
fault unit takes both values. The fault unit checks each tree root against
its flags and its expected column in every cycle, and a difference gives
fail-stop without a status bit. In the cycle after the sweep the
injection line of source 2 alone is flipped, apart from its check, and
the repair flag that holds off the check of that cycle must rise, as after
a repair of a register copy, or the difference gives fail-stop. A sweep
always runs all 148 cycles, so with a period below 148 the sweeps follow
each other with one idle cycle between them, and a period of 0 gives the
same. The sweep is independent
of the comparator self-test.

The reactions follow the stored configuration throughout the sweep, and
configured injections continue. A source that turns non-code in cycle c of
any sweep step, the walk part included, gives its recover request in cycle
c + 1 and its status bit, interrupt, NMI and both fail-stop copies in cycle
c + 2, as outside the sweep. The two fail-stop copies are set from
separate decodes of separate configuration copies.

Within one self-test period these tests detect 99.10% of the 47,920 single
stuck-at faults in the comparator trees, the fence gates with their term
joins, the fault unit, the register block's select paths, the repair
hold-off and the TCM check-bit compare (``make stuckat``), which meets the
target of section 10.

Core outputs are not compared during the window. The ports are quiesced,
so no transfer can fall in it, and an output flip that starts and ends
inside the window has no effect.

5.3 Epochs
----------

An epoch closes on the first of the following causes:

* commit-buffer high water (CBUF_HW),
* undo-log high water (UNDO_HW),
* the epoch timer (EPOCH_TIMER, 20,000 running cycles by default),
* a software request (CTRL.CLOSE_REQ),
* a pending non-idempotent access.

When several causes are present in one cycle the close is counted once, in
CLOSE_COUNT, under the first cause in the order: non-idempotent access,
commit-buffer high water, undo-log high water, software request, timer. A
software request made while a close is already under way is remembered and
starts another close after the resume, unless a lock exit drops it
(section 6). The epoch timer is loaded from
EPOCH_TIMER at every resume, so a new value takes effect from the next
epoch. The close of a lock exit is counted under no cause.

The undo log holds 512 entries, and UNDO_HW is a number of entries. While
the log is full, or would be filled by the writes already in flight,
lock-mode TCM writes are held with ready low until a commit or a recovery
empties the log. An UNDO_HW above 512 therefore never starts a close, and
the held writes wait for another cause, such as the epoch timer.

The close halts both cores, waits until both report halted, runs the
comparator self-test, opens a capture in the inactive checkpoint buffer,
and requests the save stream. When the last word has compared clean the
close commits in one cycle. Commit makes the new checkpoint active, marks
the epoch's held writes released, clears the undo log and switches the
logged-word filter. The cores are resumed at once. Released writes drain
to the system while the next epoch runs.

The check bits of each captured word are formed from core 1's copy of the
word and its last flag at the compare stage, and from core 0's copy as
well. The checkpoint store adds the buffer number and the word index to
them before the word is written. The index in the code is counted by a
counter of its own, separate from the one that addresses the buffer, so a
word that reaches the wrong row, or a row read for the wrong word, decodes
as uncorrectable. The active-buffer select, the captured flag and the word
count of each buffer are held in two copies that are compared in every
cycle.

Each word is decoded as the store takes it. A word whose two check-bit sets
differ, or that fails this decode for any other reason, is a capture fault.
It raises source 31 (CKPT_CAP), and the capture ends without being
committed. At an epoch close a capture fault is taken as a capture cut
short by a mismatch. The recovery of section 5.7 starts and rolls back to
the older buffer, which the capture has not touched. It counts in the fault
count and in RECOVERY_COUNT like any recovery, and it is taken as fail-stop
where a recovery would be, at the fault count limit or during the close of
a lock exit. A capture fault at a lock entry is handled as given in
section 6.

A restore word travels to the cores as a code word over its data and last
flag, and is decoded in each core's own decoder after the skew line. A
single-bit error is corrected in that core's copy and raises source 8
(CKPT_CE). An uncorrectable word raises source 9 (CKPT_UE). The decoders
add no cycle to the restore stream. A restore that meets an uncorrectable
word ends in fail-stop (section 5.7).

5.4 Commit buffer
-----------------

Compared write bursts are held in the commit buffer (64 bursts, 512 beats).
The B response to the core is given once the last beat is stored. When an
epoch commits, its bursts are sent on system port 0 in arrival order with
their own IDs, up to 8 outstanding. A buffered burst is freed when its
system B arrives. An error response on a released write raises fault
source 15. The core already had OKAY. An exclusive write is buffered and
answered in the same way, and it is performed when it is released. An error
response to a system read reaches the core with its beat and raises no fault
source.

Descriptors, beats and merge windows carry SECDED, and so do the beats of
the replay slot. A single-bit error is corrected and raises fault source 10. A double-bit
error in a descriptor raises fault source 11 (CBUF_UE, fail-stop by
default). If the burst is released, its beats leave with zero strobes and
its AW raises fault source 12 at the system port.

The check bits of a descriptor are tested against core 1's AW parity when
the descriptor is formed. A descriptor that fails raises fault source 11
and is then handled as one with a double-bit error, except that its stored
address and ID are used without correction. A released AW is tested
against core 1's parity in the output register, and a difference raises
fault source 12.

A burst or beat that would cross the high-water marks starts an epoch
close, and new write addresses are held until space frees. The marks must
leave room for every write the cores can have accepted (8 bursts of 16
beats), so BURSTS must not exceed 56 and BEATS must not exceed 384.

5.5 Non-idempotent regions
--------------------------

REGION_BASE, REGION_LIMIT and REGION_EN mark up to eight address ranges
non-idempotent (inclusive, 4 KiB grain). An access there is held at its
address handshake while the epoch closes, and then runs compared and
unbuffered as the first operation of the new epoch. A write is collected
whole and sent only after its last beat has compared clean. Its response
is kept for the life of that epoch, so that an access repeated after a
rollback is answered without being sent again. A repeated access that
differs raises fault source 14 and is answered with SLVERR: a read with the
len+1 beats of the repeated request, each with zero data, and a write with
one B. The beats of a repeated write are compared with the stored beats
after correction, so a single-bit error in the slot raises fault source 10
and not 14. Other device accesses are ordinary reads and buffered writes.
Non-idempotent accesses also leave with AxLOCK 0 (section 3.2).

5.6 TCM
-------

The TCM holds 16,384 words of 64 bits. Check bits cover the data and the
word address, so a word read from the wrong row is flagged. A single-bit
error is corrected and raises source 5 (from a scrub, a read-modify-write or
a core read) and an uncorrectable word read by a core sets ``o_cN_tcm_err``
and raises source 21. A write whose strobes are partial merges with the old word.

In lock mode word address bit 13 (byte address bit 16) selects the half,
inverted after a lock entry from core 1 (section 6). In split mode each
core reaches its own half, and word address bit 13 is ignored. Word address
bits 1 and 0 select one of four banks in the half, and each bank serves one
access per cycle. A write uses its bank twice, in the cycle it reaches the
bank and again two cycles later, when the merged word is written. A core
request that meets a busy bank is held with ready low (section 9).

While CTRL.SCRUB_EN is set the scrubber reads one word per cycle in
ascending physical address order, in banks with no core access and no write
slot in that cycle, so a full pass takes at least 16,384 cycles. It writes
back the corrected word after a single-bit error and raises source 5.
There is no register for the scrub rate.

A single-bit error found by a core read raises source 5 once and queues the
word's address, up to two addresses per core port. The scrubber reads a
queued word ahead of its walk, also with CTRL.SCRUB_EN clear, and writes it
back as it does a scrubbed word. Any write to a queued word, the undo replay
included, removes it from the queue. A queue that is full drops the address,
and the word is then repaired by the walk.

The data bits of a lock-mode write come from core 0's request and its check
bits from core 1's copy of the address, data and strobes, merged and encoded
on a separate path. A write whose two paths give different check bits is
stored as an uncorrectable word. Source 6 is raised for it four cycles after
the write reaches its bank (t + S + 4 for a write taken in cycle t), and only
if the compare of the cycle in which core 1 presented the write was clean.
A stuck bit between the compare point and the array is therefore found at
the write and again at the next read or scrub of the word. When that compare
mismatched, as for a transient in either core's write data, source 6 is not
raised for the write. The mismatch starts the recovery, and its undo replay
restores the word. In split mode the check bits come from a second register
of the same core's request, and source 6 is raised for every disagreement.

Each path decodes the old word in its own decoder, and a scrub write-back
takes its data bits from one decoder and its check bits from the other. A
write-back whose two decoders disagree is dropped, so the word stays
correctable, and raises source 6 as a disagreeing write does.

The write enable, strobes and address of a lock-mode write that reach the
bank are compared with core 1's copy in the cycle after the write reaches
its bank. A difference drops the write and raises source 23 at t + S + 4,
under the same compare rule as source 6. A store that core 0's request
inside the block turns into a load raises source 23 in the same way, and the
recovery executes it again.

Before the recovery holds the cores in reset, a word stored uncorrectable by
such a transient can still be loaded (source 21), merged by a partial store
or scrubbed (source 6). Each of these reports reaches the fault unit no
earlier than the mismatch and while the cores are still held in reset, so it
joins that recovery and adds no count (section 5.7).

5.7 Recovery
------------

On a mismatch, or a fault source whose reaction is recover, the block
closes the fence, holds both cores in reset, discards the open epoch's
writes (released writes keep draining), drains system reads with a
1,024-cycle timeout (source 13 on timeout), replays the undo log newest
first, releases both resets together with halt requested, restores the
active checkpoint, runs the self-test, reopens the fence and resumes both
cores. The hold-off H raises the hold lines of both cores from the cycle
after the recovery starts until the cores are resumed, or, when the replay
slot keeps an access that awaits its repeat, until that access has been
repeated (section 3.1). The cores therefore take no request before a
repeated non-idempotent access, which is answered from the replay slot.
The interrupt and debug request lines keep carrying their sources, except
that a line recorded low since the last commit is shown low while H is
high (section 3.1). The restored taken flags therefore agree with the
lines as the cores would have seen them without the fault.

An interrupt or debug request that rises during a recovery waits for H to
fall. The latency is counted from the first cycle of the recovery (the
discard) to the cycle in which ``o_c0_irq_hold`` falls, and core 1's hold
falls S cycles later. The drain is the number of cycles of the recovery in
which a system read is still owed a beat, which is below 1,024. The bounds
are listed in the table below.

.. list-table:: Request latency after a recovery
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Bound (cycles)
   * - no access awaits its repeat
     - 1,500 + drain
   * - an access awaits its repeat
     - 2,100 + drain

The second bound holds because the repeated access is the first access of
the restored cores. It is held at its address handshake until the close
that it starts has committed, and that close saves the checkpoint again.

Each recovery adds one to the fault count. The count clears after
FAULT_POLICY.CLEAR_EPOCHS clean epoch closes (100 by default). A recovery
that would make the count reach FAULT_POLICY.FAIL_COUNT (4 by default)
ends in fail-stop instead. A recover request that arrives while a recovery
holds the cores in reset joins that recovery and adds no count, because one
fault can raise several sources a few cycles apart. A mismatch later in the
recovery restarts it and counts again. An uncorrectable undo-log entry
found during recovery is fail-stop.

A restore ends in fail-stop (section 5.8), and the cores are not resumed,
when any of the following is found:

* a word that the store or a core's restore decoder finds uncorrectable,
* a restore whose address count and index count differ at its last word,
* a difference between the two copies of the checkpoint store's control.

This holds whatever reaction FCU_REACT gives source 9 or 30, because no
good state is left to restart from. It applies to every restore, after a
recovery, a lock entry or, with three cores, a forward recovery. A
difference between the two copies of the store's control raises source 30
(CKPT_CTL) and ends in fail-stop at any time, because the store can no
longer tell which buffer holds the committed checkpoint.

The undo log keeps the old TCM word of each entry exactly as it was read
(data and check bits), under check bits of the entry's own, and the replay
writes it back unchanged. A word that was uncorrectable before the epoch is
therefore restored uncorrectable and raises source 6 or 21 only when it is
next merged, scrubbed or read, and the replay raises nothing for it. Only a
double-bit error in an entry's own code raises source 7. The replay starts
only when the scrubber is idle and no scrub write-back is pending.

In split mode, and during a mode change until the new lock checkpoint
commits, a recover reaction is taken as fail-stop.

RECOVERY_COUNT counts the recoveries that start, each when it discards the
open epoch. A recover request that ends in fail-stop instead, at the fault
count limit, in split mode or during a mode change, does not count.

FAIL_COUNT and CLEAR_EPOCHS must not be written with 0. The effect of 0 in
either field is not defined.

5.8 Fail-stop
-------------

Fail-stop keeps the fence closed, holds both cores in reset, stops both
fail-safe pins and drives ``o_nmi`` high until the next core-domain reset.
Nothing new is admitted or released on either system port. From the first
cycle of fail-stop no AW or AR valid rises on either port, and a W burst
starts only for an AW that the block accepted before. A burst already started on a
system port completes with zero strobes, except that a W beat presented when
fail-stop starts keeps its strobes until its handshake. This holds for a beat
that the block took from a core before fail-stop and had not yet presented.

In split mode a port can hold one AW and one AR behind those it presents.
The AW still leaves after the presented one, because W beats of its burst
can have left ahead of it, and its burst completes with zero strobes. The AR
is dropped, so an AR handshake in fail-stop is the last one on that port.

6. Split Mode and Mode Changes
==============================

CTRL.SPLIT_REQ selects the mode. Leaving lock mode halts both cores, closes
the epoch without resuming, waits for the released writes to drain, and
resumes both cores in split mode. In split mode core N uses system port N
and TCM half N at the same core addresses, with its own interrupt and
debug request lines, no skew and no compare. Between the commit of the
exit and the resume, core X (the core other than the lock-mode source) sees
its hold line high and its other request lines low, so it enters split mode
with every taken flag clear (section 3.1). TCM SECDED, scrubbing, the fence (fail-stop blocks
both ports), the fault unit and the watchdog stay active.

An address that a core keeps presented through a lock exit can be taken
from one cycle before the resume, and belongs to split mode. A handler that
runs when the exit halts the cores goes on in both cores in split mode.
Software must therefore request an exit outside handlers, or write handlers
that can run twice.

Entering lock mode waits until both cores are halted with no outstanding
transaction, captures the state of core CTRL.LOCK_SRC into a checkpoint
buffer and commits it at once, then resets both cores and restores that
state into both. When core 1 is the source its TCM half is mapped to the
low addresses in lock mode, and its interrupt and debug request lines drive
both cores, until the next exit to split mode.

The two check-bit sets of each word captured at a lock entry come from
two separately registered copies of the source core's save word. A capture
fault at a lock entry (section 5.3) raises source 31 and repeats the
capture once. The sequencer lowers the save request of the source core,
which is still halted with its state, and captures its save stream again
into the same buffer. A second capture fault in the same lock entry ends in
fail-stop. Nothing is committed before a clean capture.

CTRL.LOCK_SRC is sampled when lock entry starts. The commits of mode
changes count in EPOCH_COUNT and towards clearing the fault count. A
software close request made from the start of a lock exit to the commit of
the next lock entry, split mode included, is dropped, and so is one still
waiting when a lock exit starts. A
SELFTEST_REQ made in split mode runs with the self-test of the next lock
entry. In split mode a system port may present a W beat before its AW.

7. Faults
=========

7.1 Sources
-----------

The fault unit takes 64 sources as two-rail pairs, listed in the table
below with their default reactions (FCU_REACT reset values).

.. list-table:: Fault sources
   :header-rows: 1

   * - Number
     - Name
     - Raised when
     - Default
   * - 0, 1
     - CMP0, CMP1
     - comparator copy 0 or 1 alarm outside the self-test window
     - recover
   * - 2
     - SELFTEST
     - comparator, fence or TCM check-bit compare self-test failed
     - fail-stop
   * - 3
     - FENCE
     - the fence copies disagree
     - fail-stop
   * - 4
     - RSQ
     - the sequencer copies disagree
     - fail-stop
   * - 5
     - TCM_CE
     - TCM single-bit error corrected (scrub, merge or core read)
     - log
   * - 6
     - TCM_UE
     - TCM uncorrectable word in a merge or scrub, or a write or scrub read
       whose data and check paths disagree, in lock mode only after a clean
       compare (section 5.6)
     - recover
   * - 7
     - UNDO_UE
     - uncorrectable undo-log entry
     - fail-stop
   * - 8
     - CKPT_CE
     - a checkpoint word was corrected as it was read from its buffer, or
       by a core's restore decoder as the core took it
     - log
   * - 9
     - CKPT_UE
     - a checkpoint word was uncorrectable as it was read from its buffer,
       or in a core's restore decoder as the core took it (the restore
       ends in fail-stop whatever the reaction)
     - fail-stop
   * - 10
     - CBUF_CE
     - commit-buffer word corrected
     - log
   * - 11
     - CBUF_UE
     - uncorrectable commit-buffer word
     - fail-stop
   * - 12
     - PORT_CHK
     - check bits failed at the system port
     - fail-stop
   * - 13
     - DRAIN
     - recovery drain timed out
     - fail-stop
   * - 14
     - REPLAY
     - a repeated non-idempotent access differs
     - fail-stop
   * - 15
     - SYS_WERR
     - error response on a released write
     - interrupt
   * - 16
     - REG
     - the copies of a register field differ and parity cannot name the
       disturbed one, or a copy keeps failing its parity after a reload
     - fail-stop
   * - 17
     - WDT
     - watchdog window violated
     - NMI
   * - 18
     - CLKMON
     - core clock outside its window
     - fail-stop
   * - 19
     - REF_RST
     - reference domain in reset alone
     - interrupt
   * - 20
     - REF_STOP
     - reference clock stopped
     - fail-stop
   * - 21
     - TCM_RD
     - a core's TCM decoder found an uncorrectable word
     - recover
   * - 22
     - REG_CE
     - the two copies of a register field differed and parity named the
       disturbed copy, which was reloaded from the other (once for each
       repair)
     - log
   * - 23
     - TCM_REQ
     - the write enable, strobes or address that reached a TCM bank differ
       from the check copy of the request
     - recover
   * - 24 to 29
     - (none)
     - only by injection in the 2-core build (section 11.8 for three cores)
     - log
   * - 30
     - CKPT_CTL
     - the two copies of the checkpoint store's active select, captured
       flag or word counts differ (fail-stop whatever the reaction)
     - log
   * - 31
     - CKPT_CAP
     - a capture fault, a captured word whose two check-bit sets differ or
       that fails the store's decode (section 5.3)
     - log
   * - 32 to 63
     - EXT0 to EXT31
     - external alarm pair 0 to 31 non-code
     - interrupt

7.2 Reactions
-------------

Every source sets its status bit in FCU_STATUS. The reactions are as
follows:

* log: only the status bit,
* interrupt: ``o_irq`` is high while a status bit with this reaction is set,
* NMI: ``o_nmi`` is high while a status bit with this reaction is set,
* recover: a recovery starts (section 5.7),
* fail-stop: section 5.8.

Each source has an injection bit in FCU_INJECT that forces its pair
non-complementary at the fault unit's input. The reaction and injection
fields lock with LOCK.FCU until reset. An injected unused source (24 to 29
in the 2-core build) sets its status bit and takes its reaction like any
other source.

A recover reaction starts a recovery as described in section 5.7, which
also gives the cases in which it is taken as fail-stop.

FCU_FIRST holds the source that set the first status bit. It keeps that
source until every status bit is clear, even after the first source's own
bit has been cleared.

7.3 Watchdog and clock monitor
------------------------------

The watchdog and the clock monitor count in the reference domain with
duplicated counters. When WDT_CTRL.ENABLE is set, a kick (0x0000C0DE
written to WDT_KICK) earlier than WDT_WINDOW_MIN reference cycles after the
previous kick or the enable, no kick within WDT_WINDOW_MAX cycles, or any
other value written to WDT_KICK raises source 17. The clock monitor counts
core cycles in every window of CLKMON_WINDOW reference cycles and raises
source 18 when the count is outside [CLKMON_LOW, CLKMON_HIGH]. A reference
clock that stops for 64 core cycles raises source 20.

Sources 17 to 20 are two-rail pairs whose rails come from two copies of
the logic, each through registers and synchronizers of its own. Copy 0
drives the true rail and copy 1 the false rail. The false rail rises only
while the true rail is high, so that an alarm of both copies gives 00. In
the watchdog and the clock monitor each counter copy sends its alarm level
and a heartbeat that toggles on every reference cycle while its alarm is
clear and the copies agree. The core domain raises the source on the alarm
level, or when a heartbeat has not changed for 80 core cycles, so a node
stuck at either value on the heartbeat path of a copy raises the source
without any alarm. The core domain ignores both pairs while the reference
domain is in reset or REF_STOP is raised, so a stopped reference clock
raises source 20 alone. For REF_RST and REF_STOP the reference domain drives
two liveness flops and two toggle flops, and the core domain checks each
copy on its own.

8. Register Map
===============

Registers are 32 bits wide at byte addresses on the APB4 port. Address bits
1:0 are ignored, so an access is made to the register of its word. PREADY is
high in the access phase, so an access takes two cycles. One exception is
an access to 0x180 to 0x1BC whose setup phase falls in the
first four cycles after ``i_rst_n`` rises. The core domain does not yet
know whether the reference domain is in reset, so the access waits with
PREADY low until it does, which adds at most four wait states. The access
then ends as any other. The other exception is an access phase that a
core-domain reset cut off, which ends with PSLVERR after one wait state once
the reset is over. The access types are:

* RW: read and write,
* RO: read only,
* W1C: write one to clear,
* W1S: write one to start, reads as zero,
* WO: write only, reads as zero,
* WO1: write once, each bit can only be set until reset.

Fields marked S are safety fields. They are stored twice, the second copy
inverted, and each copy carries a parity bit over the whole field. A copy
loads only at reset, from a write of its field and from the other copy.
The copies are checked every cycle. A copy whose parity fails while the
other's passes is reloaded from the other at the next clock, the
configuration outputs take the other copy meanwhile, and source 22 is
raised for one cycle two cycles after the upset. A copy is never reloaded
from the other in any other cycle. Any other difference raises source 16
from the next cycle until the differing bits are written or the block is
reset, so under a lock it lasts until reset. The fault unit's select,
check and injection copies of FCU_REACT and FCU_INJECT follow the same
rules, but their lines come straight from the copies, so an upset is on
its line for the cycle before the reload. The fault unit's check of that
cycle is held off in the next cycle by a two-rail repair flag, which the
sweep raises once in each sweep (section 5.2). Fields marked L lock with
LOCK.CFG and fields marked F with LOCK.FCU.

An access ends with PSLVERR and changes nothing when it writes a locked
field, writes an RO register, addresses an unmapped location, writes with
PSTRB other than 4'b1111, or addresses 0x180 to 0x1BC while the reference
domain is in reset. Reserved bits read as zero. When a W1C write and the
hardware set the same bit in one cycle, the bit stays set. A W1C of
FCU_STATUS takes effect one cycle after its access phase, so a read that
follows at once still returns the bits, and FCU_FIRST.VALID, from before
the clear.

.. list-table:: Registers
   :header-rows: 1

   * - Address
     - Name
     - Fields
     - Access
     - Reset
   * - 0x000
     - ID
     - 31:0
     - RO
     - 0x48574443
   * - 0x004
     - VERSION
     - 31:0
     - RO
     - 0x00010000
   * - 0x008
     - CTRL
     - 0 CLOSE_REQ (W1S), 1 SCRUB_EN (RW, S, L), 2 SPLIT_REQ (RW), 3 LOCK_SRC (RW), 4 SELFTEST_REQ (W1S)
     - mixed
     - 0x00000002
   * - 0x00C
     - STATUS
     - 0 MODE (0 lock, 1 split), 1 FAILSTOP, 2 FENCE_OPEN, 3 ACTIVE_CKPT, 7:4 SEQ_STATE, 10:8 FAULT_COUNT, 24:16 CKPT_WORDS
     - RO
     - 0
   * - 0x010
     - SKEW
     - 1:0 SKEW, taken at the next synchronized restart
     - RW, S, L
     - 0
   * - 0x014
     - EPOCH_TIMER
     - 31:0 cycles
     - RW, S, L
     - 20000
   * - 0x018
     - FAULT_POLICY
     - 2:0 FAIL_COUNT, 15:8 CLEAR_EPOCHS (section 5.7)
     - RW, S, L
     - 0x00006404
   * - 0x01C
     - CBUF_HW
     - 6:0 BURSTS, 25:16 BEATS (a mark of 0 acts as 1)
     - RW, S, L
     - 0x01800038
   * - 0x020
     - UNDO_HW
     - 9:0 ENTRIES (a mark of 0 acts as 1)
     - RW, S, L
     - 480
   * - 0x024
     - SELFTEST_PERIOD
     - 15:0 cycles
     - RW, S, L
     - 4096
   * - 0x028
     - LOCK
     - 0 CFG, 1 FCU
     - WO1
     - 0
   * - 0x040 + 4n
     - REGION_BASE n (n = 0 to 7)
     - 27:0 address bits 39:12
     - RW, S, L
     - 0
   * - 0x060 + 4n
     - REGION_LIMIT n
     - 27:0 address bits 39:12, inclusive
     - RW, S, L
     - 0
   * - 0x080
     - REGION_EN
     - 7:0
     - RW, S, L
     - 0
   * - 0x100 + 4n
     - FCU_REACT n (n = 0 to 7)
     - field k (bits 4k+2 to 4k) is the reaction of source 8n+k: 0 log, 1 interrupt, 2 NMI, 3 recover, 4 to 7 fail-stop
     - RW, S, F
     - section 7.1
   * - 0x120
     - FCU_INJECT_LO
     - 31:0 sources 0 to 31
     - RW, S, F
     - 0
   * - 0x124
     - FCU_INJECT_HI
     - 31:0 sources 32 to 63
     - RW, S, F
     - 0
   * - 0x128
     - FCU_STATUS_LO
     - 31:0
     - W1C
     - 0
   * - 0x12C
     - FCU_STATUS_HI
     - 31:0
     - W1C
     - 0
   * - 0x130
     - FCU_FIRST
     - 5:0 SOURCE (valid only while VALID is set), 31 VALID (clears when every status bit is clear)
     - RO
     - 0
   * - 0x140
     - EPOCH_COUNT
     - 31:0 committed epochs
     - RO
     - 0
   * - 0x144
     - STALL_CYCLES
     - 31:0 cycles core 0 was held by the epoch machinery
     - RO
     - 0
   * - 0x148 + 4c
     - CLOSE_COUNT c (0 timer, 1 commit buffer, 2 undo log, 3 software, 4 non-idempotent)
     - 31:0
     - RO
     - 0
   * - 0x15C
     - SELFTEST_COUNT
     - 31:0
     - RO
     - 0
   * - 0x160
     - RECOVERY_COUNT
     - 31:0 recoveries started (section 5.7)
     - RO
     - 0
   * - 0x180
     - WDT_CTRL
     - 0 ENABLE
     - RW, S, L
     - 0
   * - 0x184
     - WDT_WINDOW_MIN
     - 23:0 reference cycles
     - RW, S, L
     - 0
   * - 0x188
     - WDT_WINDOW_MAX
     - 23:0 reference cycles
     - RW, S, L
     - 0x00FFFFFF
   * - 0x18C
     - WDT_KICK
     - 31:0 key 0x0000C0DE
     - WO
     - none
   * - 0x190
     - CLKMON_CTRL
     - 0 ENABLE
     - RW, S, L
     - 0
   * - 0x194
     - CLKMON_WINDOW
     - 15:0 reference cycles
     - RW, S, L
     - 500
   * - 0x198
     - CLKMON_LOW
     - 23:0 core cycles
     - RW, S, L
     - 4000
   * - 0x19C
     - CLKMON_HIGH
     - 23:0 core cycles
     - RW, S, L
     - 4500
   * - 0x1A0
     - CLKMON_COUNT
     - 23:0 core cycles in the last window
     - RO
     - 0

9. Ordering and Collisions
==========================

Where requests meet on one address or resource the outcome is fixed, or
the order is free, as listed in the table below.

.. list-table:: Collision rules
   :header-rows: 1

   * - Requests
     - Outcome
   * - TCM write then read or partial write of the same word in the next cycle
     - the read or merge sees the new data, and in lock mode a read of the word is held (ready low) for S cycles after the write
   * - TCM scrub and a core write to the same word
     - a core write accepted from one cycle before the scrub read until the write-back cancels the write-back
   * - TCM write-back queued after a core read and any write to the same word, the undo replay included
     - the write removes the queued address, and a write-back already read is cancelled as for a scrub
   * - TCM accesses to one bank in one cycle, or during a write's second slot
     - one is served and the other sees ready low
   * - TCM scrub read and a lock-mode write to another word of the same bank whose issue cycle meets the scrub's write-back
     - the scrubber skips the bank in that cycle and reads the word later
   * - core read overlapping a held or released, unacknowledged write
     - held bytes are merged over the system data byte by byte, the newest write winning; this covers every burst whose last beat arrived before the read's address, under any ID
   * - core read and a write whose last beat arrives after the read's address
     - the read returns the system data or the held data; AXI4 leaves the order free
   * - B responses of one ID
     - in the order the writes were issued, including an unbuffered write that is older than a buffered one
   * - B responses to a core in lock mode
     - in the arrival order of the write addresses over all IDs
   * - R beats of one ID
     - in the order the reads were issued; other IDs may interleave
   * - R bursts to a core in lock mode
     - whole, in the order of the reads' overlap checks, which is the arrival order of the read addresses
   * - released bursts that overlap under different IDs
     - a younger burst waits for the older burst's B before it is sent
   * - non-idempotent access while the commit buffer is full
     - the access stays held at its address handshake, the close releases the buffer, and the access runs after the close
   * - epoch close and a presented system valid
     - the valid stays until its handshake; the close does not withdraw it
   * - mismatch on a beat of a non-idempotent write
     - nothing of that write reaches the system
   * - W1C write and a hardware set of the same status bit in one cycle
     - the bit stays set
   * - CTRL.CLOSE_REQ and another close cause in one cycle
     - one close, counted under the first cause in the order of section 5.3
   * - CTRL.CLOSE_REQ while a close is under way
     - a second close starts after the resume, except during the close of a
       lock exit, which drops the request (section 6)
   * - CTRL.SELFTEST_REQ in split mode
     - the request waits, and the lock entry runs one self-test

10. Targets
===========

The specification's targets are listed in the table below. Each measured
figure is reported by the make target named in the README.

.. list-table:: Targets
   :header-rows: 1

   * - Item
     - Target
   * - Fence after the first mismatching output
     - within S + 3 core cycles, for every injected fault
   * - Recovery with a full undo log and a 2 KiB checkpoint
     - within 1,500 cycles plus AXI drain
   * - Epoch stall at the default timer on the stall workload
     - at most 3% of cycles
   * - Single stuck-at faults in comparators, fence gates and alarm trees
     - at least 99% detected within one self-test period
   * - AXI throughput
     - one beat per cycle per channel (W ingress, R return, release) while
       no read merges held bytes
   * - TCM
     - one access per cycle; a read returns data the next cycle
   * - Clocks
     - 425 MHz core and 50 MHz reference, ASAP7 slow corner

The stall workload is fixed as follows. Each core program issues at most
one operation per cycle and blocks on loads. Of its operations, 30% are
loads, 15% stores, 1% device accesses (two reads to one write, to device
registers not marked non-idempotent) and 54% register operations. Of the
loads and stores, 7/8 go to the TCM (15/16 of those within a 2 KiB hot
set) and 1/8 to system memory, where sequential stores are gathered into
16-beat bursts. The memory returns the first beat 40 cycles after the
address and the device 20 cycles after. Stall counts every cycle in which
a core is held by the epoch machinery (closes for any cause, high-water
holds, self-test quiesce). The cost of non-idempotent accesses, one close
each, is reported beside the target.

11. Triple-Core Configuration
=============================

The top module ``hwd_dcls`` has a parameter ``CORES``, which is 2 (the
default) or 3. With 2 the block behaves as sections 1 to 10 and 12
describe, together with the core 2 ports of section 11.1 and the registers
of section 11.8. With 3
three cores run in lockstep at skew 0, and each output that can take effect
is voted 2 of 3 before it does. A core that alone differs from the other two
is masked, the outputs stay open and the block brings the core back by a
forward recovery, which loads a fresh checkpoint into all three cores
without discarding the epoch. A difference that leaves no majority fences
the outputs and rolls back as in section 5.7.

11.1 Ports of core 2
--------------------

Core 2 has the ports of section 3.1 with N = 2 in both builds. The table
below lists them with the value that the 2-core build drives on each
output. The inputs of core 2 are unused in the 2-core build.

.. list-table:: Ports of core 2
   :header-rows: 1
   :widths: 36 10 12 42

   * - Port
     - Dir
     - Width
     - Output with CORES = 2
   * - ``i_c2_aw*``, ``i_c2_w*``, ``i_c2_bready``, ``i_c2_ar*``, ``i_c2_rready``
     - in
     - AXI4
     - unused
   * - ``o_c2_awready``, ``o_c2_wready``, ``o_c2_b*``, ``o_c2_arready``, ``o_c2_r*``
     - out
     - AXI4
     - 0
   * - ``i_c2_tcm_req``, ``i_c2_tcm_we``, ``i_c2_tcm_addr``, ``i_c2_tcm_wdata``, ``i_c2_tcm_wstrb``
     - in
     - 1, 1, 14, 64, 8
     - unused
   * - ``o_c2_tcm_ready``, ``o_c2_tcm_rdata``, ``o_c2_tcm_err``
     - out
     - 1, 64, 1
     - 0
   * - ``i_c2_irq_in``, ``i_c2_dbg_req_in``
     - in
     - 64, 1
     - unused
   * - ``o_c2_irq``, ``o_c2_dbg_req``, ``o_c2_irq_hold``
     - out
     - 64, 1, 1
     - 0
   * - ``o_c2_halt_req``, ``o_c2_resume``, ``o_c2_rst_n``, ``o_c2_save_req``
     - out
     - 1 each
     - 0 (core 2 held in reset)
   * - ``i_c2_halted``
     - in
     - 1
     - unused
   * - ``i_c2_save_valid``, ``i_c2_save_data``, ``i_c2_save_last``, ``o_c2_save_ready``
     - in, in, in, out
     - 1, 64, 1, 1
     - ``o_c2_save_ready`` 0
   * - ``o_c2_rest_valid``, ``o_c2_rest_data``, ``o_c2_rest_last``, ``i_c2_rest_ready``
     - out, out, out, in
     - 1, 64, 1, 1
     - 0 on the outputs

With three cores every value presented to one core in a cycle is presented
to the other two in the same cycle, each from its own register after the
last register that the cores share. A core held in reset by the sequencer is
given no B, R or restore valid, as in section 3.1.

In lock mode the request lines of all three cores are core 0's lines of the
table in section 3.1, in the same cycle. Core 2's lines are low in split
mode and in the clear window W, and the lines of a retired core (section
11.6) are low, in W too. The lock-mode source L is core 0 or core 1 only.

The paths without a register of section 3.4 change as given in the table
below. Only the TCM path passes through a vote. The TCM readies of all three
cores are computed from the bitwise majority of the three cores' write
enables and addresses, which adds one majority gate to that path. The
interrupt and debug request lines are taken from L without a vote, and the
inputs ``i_c2_irq_in`` and ``i_c2_dbg_req_in`` reach no output. As with two
cores, the AW and AR readies depend on no input of the same cycle other
than ``i_rst_n``. Each core's AW and AR page is decoded by its own region
check, and the hits are voted and registered before they reach the readies
(section 11.2).

.. list-table:: Input-to-output paths with three cores
   :header-rows: 1
   :widths: 40 60

   * - Input
     - Outputs
   * - ``i_rst_n``
     - as in section 3.4, and the same outputs of core 2
   * - ``i_cN_irq_in``, ``i_cN_dbg_req_in`` of cores 0 and 1
     - ``o_cN_irq`` and ``o_cN_dbg_req`` of all three cores in lock mode,
       and of the same core in split mode
   * - ``i_cN_tcm_we``, ``i_cN_tcm_addr`` of the three cores
     - ``o_cN_tcm_ready`` of all three cores in lock mode (majority, bank
       and half select, write fence), and of cores 0 and 1 from their own
       requests in split mode

11.2 Voting
-----------

The skew is 0 with three cores, because a TCM request must be voted in the
cycle it is made. The voted values are formed by the majority instances in
the table below. Each instance forms the bitwise majority of the three
cores' values. The first and second instances of a pair take separate
copies of the inputs and share no gate.

.. list-table:: Majority instances
   :header-rows: 1
   :widths: 22 38 40

   * - Instance
     - Input
     - Use
   * - TCM first
     - the three TCM requests (valid, write enable, address, strobes, data)
       in the request cycle
     - the request that reaches the TCM controller, the ready, the undo log
       and the data bits of a write
   * - TCM second
     - the same requests, registered
     - the check bits of a write, and the compare with the first request in
       the next cycle
   * - System first
     - the three registered output vectors at the compare stage
     - the transfers forwarded to the commit buffer, the system read path,
       the non-idempotent path and the checkpoint capture
   * - System second
     - the same vectors, from a separate register
     - the check bits of write data and save words, and the parity of
       addresses, IDs and control fields
   * - Comparator copy 0, copy 1
     - the three vectors registered by that copy
     - the reference of the copy's three comparators (section 11.3)

The first TCM request reaches the controller in the request cycle, as core
0's request does in the 2-core build. The two voted requests are compared in
the next cycle. A difference cancels the write slot of a write, returns the
read data of a read with ``o_cN_tcm_err`` high to all three cores, and
raises source 23 (TCM_REQ). A write's data bits come from the first request
and its check bits from the second, merged and encoded on separate paths,
so a single fault in either is stored as an uncorrectable word and raises
source 6 as in section 5.6.

A transfer that the three cores made in cycle t is forwarded with the
majority of the system first instance in cycle t + 3, together with its
verdict. The check bits and parities from the system second instance are
tested where the data leaves the block, as core 1's copy is in the 2-core
build (sections 5.4 and 5.6). The valids and given readies of AW, W, AR
and the save stream, and the last flag of W, carry no check bits. They are
compared between the two system instances in every cycle. The address and
ID fields, write data, strobes and save words of every transfer that fires
are compared between the two instances as well, because a bit that is
wrong in the second instance alone would make the check at the port
correct the right bit of the first. A difference of either kind raises
source 11 in t + 3, before any write of that epoch is released. The TCM read data and the restore stream travel
as code words and are decoded in each core's own decoder after the last
shared register.

The readies and responses given to the cores depend only on credit and on
voted values. A core that differs therefore sees the same inputs as the
other two.

The region check of section 5.5 is made on each core's own AW and AR page,
and an address is held as non-idempotent when two or three of the checks
hit. While two cores present the same page this is the check of the voted
page. Three different pages make every comparator copy name two or three
cores, so the verdict is no majority and the transfer is not admitted.

11.3 Verdicts
-------------

Each core has a comparator, and each comparator has two copies. Copy k
(0 or 1) registers the three output vectors, forms its own majority of
them and compares each core's vector with that majority. Core N is named by
copy k when its vector differs from copy k's majority in any bit. A vector
made in cycle t is registered in t + 1, reduced in t + 2, and its verdict is
registered in t + 3. The verdict of a cycle is given by the first matching
row of the table below.

.. list-table:: Verdict per cycle
   :header-rows: 1
   :widths: 45 15 40

   * - Condition
     - Verdict
     - Effect
   * - the two copies name different cores
     - no majority
     - section 11.5
   * - a core is masked or retired, and another core is named
     - no majority
     - section 11.5
   * - two or three cores are named
     - no majority
     - section 11.5
   * - one core is named, and it is not masked or retired
     - minority
     - the core is masked from t + 3, and the transfer is forwarded
   * - no core is named, or only the masked or retired core
     - pass
     - the transfer is forwarded

A minority and a pass both admit the transfer with the voted value, and the
fence stays open. A no-majority verdict blocks the admission of the transfer
in t + 3, which is the fence time of section 11.11, and closes both fence
copies in t + 4, so no later transfer is admitted either.

The self-test of section 5.2 runs on all six comparator copies and both
comparator majorities. With three cores it takes 38 cycles, and a core
output that reaches the comparators in steps 0 to 33 is not compared. The
test drives each verdict of the table above from its own test loads: a
minority of each core in both copies, each core inverted at both values of
every majority leaf, a core set aside by the minority of the previous
verdict and by a test mask, and two cores named in one step. While the
test loads are voted, the core mask of the sequencer is replaced by the
test mask, and no test verdict reaches the sequencer's mask or counts. The
test also sends each no-majority word with both rails inverted in some
steps, and gives a non-code word in one copy while the other is a code
word, so the fence decode of each word is checked on its own.

Note that identical errors in two cores make the third, correct core the
minority, and the wrong value is forwarded. Such errors are outside the
fault model of section 11.9.

11.4 Forward recovery
---------------------

A minority verdict that names core M masks core M in the verdict cycle.
From then on the alarms of core M are ignored, its halted status and save
stream are ignored, and the two other cores are checked as a pair. The
sequencer then runs the forward recovery in the steps of the table below,
whose cycle counts are the bounds that verification checks. Each count
excludes the wait for transfers accepted before the halt, as in section 5.3.

.. list-table:: Forward recovery
   :header-rows: 1
   :widths: 6 64 15 15

   * - Step
     - Action
     - Cycles
     - From the first mismatching output
   * - 1
     - Verdict registered, core M masked, source 24 + M raised, close with
       cause 5 (RESYNC) started
     - 5
     - 5
   * - 2
     - Halt requested from all three cores, wait until the two others
       report halted
     - 17
     - 22
   * - 3
     - Core ports quiesced
     - 3
     - 25
   * - 4
     - Self-test of all six comparator copies, both comparator majorities
       and every fence close term
     - 38
     - 63
   * - 5
     - Reopen
     - 2
     - 65
   * - 6
     - Capture of 256 save words, each compared between the two other cores
     - 262
     - 327
   * - 7
     - Commit (release, undo log cleared, filter switched)
     - 1
     - 328
   * - 8
     - All three cores held in reset with halt requested
     - 17
     - 345
   * - 9
     - Cores released together, wait until all three report halted
     - 17
     - 362
   * - 10
     - Restore of the new checkpoint into all three cores
     - 262
     - 624
   * - 11
     - Quiesce, self-test, reopen, mask cleared, resume
     - 44
     - 668

A forward recovery must end within 1,500 cycles of the first mismatching
output, plus the wait for transfers accepted before the halt. The end is the
cycle in which the resume reaches the cores.

No epoch is discarded and the undo log is not replayed. Every transfer
admitted before and during the forward recovery leaves the block exactly
once, in the order of section 9, and a held write is released by the commit
of step 7. The fence stays open and the fail-safe pins keep toggling
throughout. The hold-off H is not raised, because no instruction is
executed twice, so no line is shown low for the low record of section
3.1, and the commit of step 7 clears the record. A pending non-idempotent
access runs after the resume as after any close.

The checkpoint rules of sections 5.3 and 5.7 hold in the forward recovery.
A capture fault in step 6 is taken as a capture cut short by a mismatch,
so the recovery of section 5.7 rolls back to the checkpoint from before the
forward recovery, as in section 11.5. A restore in step 10 that meets an
uncorrectable word, a count difference or a control difference ends in
fail-stop, and no core is resumed.

A forward recovery is counted in RESYNC_COUNT when it starts, and its close
is counted in no CLOSE_COUNT register. Its commit counts in EPOCH_COUNT and
as a clean close for the fault count of section 5.7. Every cycle from step 2
to step 11 counts in STALL_CYCLES.

11.5 No majority
----------------

A no-majority verdict raises source 0 or 1 (CMP0, CMP1) for each copy that
gives it and closes both fence copies. The default reaction of these
sources starts the recovery of section 5.7, which holds all three cores in
reset, discards the open epoch, replays the undo log, restores the active
checkpoint into all three cores and clears the mask. A retired core stays
in reset. While H is high, every core that is not retired sees the
recorded lines of section 3.1 low in the same cycles as core 0. The
recovery counts in the fault count with the fail-stop rule of section 5.7.

During a forward recovery a no-majority verdict, or a recover reaction of
any source, starts this recovery at once. Before the commit of step 7 it
rolls back to the checkpoint from before the forward recovery and discards
the capture. From step 7 on it rolls back to the checkpoint just committed,
with an empty undo log. The count of the masked core keeps the step of
section 11.6.

11.6 Counting and retirement
----------------------------

Each core has a forward-recovery count. The count of core M adds one
when a forward recovery of core M starts, and clears once
FAULT_POLICY.CLEAR_EPOCHS commits have followed that start, not counting
the commit of the forward recovery itself. A minority of core M that would
make its count reach FAULT_POLICY.FAIL_COUNT retires core M instead of
starting a forward recovery. The count then shows the limit.

A retired core is held in reset with halt requested and is left out of the
verdicts until the next core-domain reset. Its reset is asserted within 3
cycles of the verdict, source 27 + M (RETIRE0 to RETIRE2) stays raised and
CORE_STATUS.RETIRED shows it. No epoch closes for a retirement, and the two
other cores run on as a pair at skew 0. Any difference between them is a
no-majority verdict, which fences and rolls back (section 11.5). A second
core is never retired, because two cores cannot name a minority.

The masks, the three counts and the retirement are held in both sequencer
copies and compared with the rest of the sequencer state (source 4).

11.7 Split mode and mode changes
--------------------------------

Split mode runs cores 0 and 1 as in section 6 and holds core 2 in reset
with halt requested. A lock entry captures core CTRL.LOCK_SRC, commits,
holds all three cores in reset and restores the captured state into all
three. A retired core stays in reset in split mode, and its system port and
TCM half stay idle. A lock entry whose CTRL.LOCK_SRC names a retired core
takes the other core of the pair as the source, with its TCM half and
request lines.

A minority that registers during a lock exit before its commit masks the
core as in section 11.4. The exit commits as the close of a forward
recovery, runs steps 8 to 11 with halt kept requested, and then goes on to
release the writes and resume in split mode. From the commit of a lock exit
to the commit of the next lock entry a minority is taken as a no-majority,
which is fail-stop there as a recover reaction is.

11.8 Faults and registers
-------------------------

With three cores the fault sources in the table below replace the rows of
the same numbers in section 7.1. Sources 30 and 31 keep their meaning of
section 7.1.

.. list-table:: Fault sources with three cores
   :header-rows: 1
   :widths: 10 14 56 20

   * - Number
     - Name
     - Raised when
     - Default
   * - 0, 1
     - CMP0, CMP1
     - comparator copy 0 or 1 gives a no-majority verdict outside the
       self-test window
     - recover
   * - 11
     - CBUF_UE
     - as in section 7.1, or the forwarded fields of the two system
       majority instances differ (section 11.2)
     - fail-stop
   * - 21
     - TCM_RD
     - the decoders of at least two cores found an uncorrectable word in
       the same read
     - recover
   * - 23
     - TCM_REQ
     - the first and second voted TCM requests differ
     - recover
   * - 24 to 26
     - MINOR0 to MINOR2
     - a minority verdict names core 0, 1 or 2
     - log
   * - 27 to 29
     - RETIRE0 to RETIRE2
     - core 0, 1 or 2 is retired, until the next core-domain reset
     - interrupt

The forward recovery is not a reaction and follows each minority whatever
the reaction of sources 24 to 26. A recover reaction configured on one of
them starts the recovery of section 5.7 in addition, which takes precedence.
An uncorrectable word found by the decoder of one core alone names that core
as a minority and does not raise source 21.

The registers in the next table are added to the map of section 8 in both
builds.

.. list-table:: Registers of the core configuration
   :header-rows: 1
   :widths: 10 16 46 10 18

   * - Address
     - Name
     - Fields
     - Access
     - Reset
   * - 0x02C
     - CONFIG
     - 1:0 CORES
     - RO
     - CORES (2 or 3)
   * - 0x030
     - CORE_STATUS
     - 2:0 MASK (bit N core N), 6:4 RETIRED, 10:8 FWD_COUNT0, 14:12
       FWD_COUNT1, 18:16 FWD_COUNT2
     - RO
     - 0
   * - 0x164
     - RESYNC_COUNT
     - 31:0 forward recoveries started
     - RO
     - 0

With three cores the SKEW field reads 0, and a write that the rules of
section 8 allow ends without PSLVERR and changes nothing. The reset value of
FCU_REACT 3 is 0x00111000, which gives sources 27 to 29 the interrupt
reaction. STATUS.SEQ_STATE shows the states of the existing sequences
during a forward recovery. In the 2-core build CORE_STATUS and RESYNC_COUNT
read 0.

11.9 Fault model
----------------

The three-core build tolerates any single fault in the list below without a
wrong value leaving the block.

* A transient or permanent error in the outputs or the state of one core.
  It gives a minority and a forward recovery, and a permanent one ends in
  retirement.
* Errors in two cores in the same cycle that differ in at least one bit.
  They give a no-majority verdict and a rollback.
* A fault in one comparator copy, one majority instance, one fence copy or
  one sequencer copy. It is found by the copy compare, the check bits, the
  voted-request compare or the self-test.
* The faults of the 2-core build in the TCM, the commit buffer, the
  checkpoint store and the fault unit, with the same detection.

Identical errors in two cores in the same cycle are outside the model,
because they form the majority and the correct core is masked. Errors that
reach all three cores alike, for example through an input before the last
shared register, are outside the model as they are in the 2-core build.

11.10 Ordering and collisions
-----------------------------

Where a minority meets another sequence the outcome is the one given in the
table below.

.. list-table:: Collision rules with three cores
   :header-rows: 1
   :widths: 45 55

   * - Requests
     - Outcome
   * - minority during an epoch close, before its commit
     - the close goes on as the close of the forward recovery and keeps its
       counted cause, and steps 8 to 11 follow its commit
   * - minority during a periodic self-test
     - the test goes on, and the forward recovery starts after its reopen.
       A failed test raises source 2 as in section 5.2
   * - minority in steps 0 to 33 of a self-test window
     - cannot occur, because outputs are not compared there
   * - minority from a reset hold to the resume of a start, a recovery, a
       lock entry or a forward recovery
     - taken as a no-majority, which starts the recovery of section 5.7
   * - no majority or recover reaction during a forward recovery
     - section 11.5
   * - minority of the masked core again
     - ignored
   * - software close request or SELFTEST_REQ during a forward recovery
     - remembered and served after the resume, as during a close
   * - minority that reaches the count limit during a close
     - the core is retired and the close ends as an ordinary close
   * - minority and a recover reaction of another source in one cycle
     - the recovery of section 5.7, and the count of the core still adds one
   * - minority during a lock exit
     - section 11.7

11.11 Targets
-------------

The targets of section 10 apply to the 3-core build with S = 0, together
with those in the table below.

.. list-table:: Targets with three cores
   :header-rows: 1

   * - Item
     - Target
   * - Fence after the first mismatching output with no majority
     - within 3 core cycles
   * - Fence after a minority
     - never closed, fail-safe pins toggling
   * - Forward recovery with a 2 KiB checkpoint
     - within 1,500 cycles plus the wait for transfers accepted before the
       halt
   * - Single stuck-at faults in comparators, majority instances, fence
       gates and alarm trees
     - at least 99% detected within one self-test period

12. Coprocessor Port
====================

Each core has a coprocessor port, through which it hands an operation with
two 64-bit operands to a floating-point or vector unit and gets one 64-bit
result back. Every core has a coprocessor of its own, and the block sits
between the two. A coprocessor belongs to its core's side of the compare,
as the core's own pipeline does, so in lock mode the coprocessors run in
lockstep with their cores, and both directions of every coprocessor port
are compared. A fault in one coprocessor therefore shows as a mismatch, as
a fault in one core does, and no coprocessor is shared between cores.
Nothing that a core sends to its coprocessor leaves the block's compared
outputs, so the fence does not gate the coprocessor ports.

12.1 Ports
----------

Each core N (0, 1 or 2) connects to the ports in the first table below, and
coprocessor N to those in the second. A request and a result are each a
valid-ready handshake. While a valid that the block drives is low, the
payload that goes with it is 0.

.. list-table:: Coprocessor ports of core N
   :header-rows: 1
   :widths: 30 8 10 52

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_cN_cop_valid``, ``o_cN_cop_ready``
     - in, out
     - 1, 1
     - request handshake
   * - ``i_cN_cop_op``
     - in
     - 8
     - operation code
   * - ``i_cN_cop_tag``
     - in
     - 3
     - request tag
   * - ``i_cN_cop_src_a``, ``i_cN_cop_src_b``
     - in
     - 64, 64
     - operands
   * - ``o_cN_cop_rvalid``, ``i_cN_cop_rready``
     - out, in
     - 1, 1
     - result handshake
   * - ``o_cN_cop_rtag``
     - out
     - 3
     - tag of the answered request
   * - ``o_cN_cop_rdata``, ``o_cN_cop_rerr``
     - out
     - 64, 1
     - result and error flag

.. list-table:: Ports of coprocessor N
   :header-rows: 1
   :widths: 30 8 10 52

   * - Port
     - Dir
     - Width
     - Function
   * - ``o_cpN_rst_n``
     - out
     - 1
     - coprocessor reset, active low, equal to ``o_cN_rst_n``
   * - ``o_cpN_valid``, ``i_cpN_ready``
     - out, in
     - 1, 1
     - request handshake
   * - ``o_cpN_op``, ``o_cpN_tag``, ``o_cpN_src_a``, ``o_cpN_src_b``
     - out
     - 8, 3, 64, 64
     - request, as the core gave it
   * - ``i_cpN_rvalid``, ``o_cpN_rready``
     - in, out
     - 1, 1
     - result handshake
   * - ``i_cpN_rtag``, ``i_cpN_rdata``, ``i_cpN_rerr``
     - in
     - 3, 64, 1
     - result

The operation code, tags, operands, result and error flag pass through the
block unchanged. The block gives them no meaning, and the error flag is not
a fault source. In the 2-core build the outputs of core 2's and coprocessor
2's ports are 0 and their inputs are unused.

12.2 Transfer
-------------

Core N's requests go to coprocessor N and the results of coprocessor N go to
core N, in every mode. Each direction passes through a two-entry buffer
whose valid and ready are registered at both sides, so a request handshaken
with the core on cycle t is presented to the coprocessor on cycle t + 1 at
the earliest, and likewise for a result. Each buffer takes one transfer per
cycle when neither side stalls, and keeps its order. No input reaches a
coprocessor port output or a core's coprocessor output in the same cycle.

The buffers of core N take no request, and begin to present no result,
while any of the following holds, as seen by core N:

* the core-domain logic is in reset, or ``o_cN_rst_n`` is low,
* ``o_cN_halt_req`` is high, for requests only,
* the sequencer holds core N's ports quiet for the comparator self-test
  (section 5.2), from the cycle in which the R beats to core N stop until
  the cycle in which they may start again.

"As seen by core N" means that in lock mode core 1 sees each of these
conditions S cycles after core 0, through the skew line, so the two cores
and their coprocessors go through the same cycles S cycles apart. In split
mode and in the 3-core build every core sees them in the same cycle. A
retired core is held in reset, so its buffers are empty and its
coprocessor is held in reset as well. The conditions stop a result from
being presented, never withdraw one: a result already presented to the core
stays, with its payload, until its handshake, as an R beat does. A buffer
that holds a result when presentation stops keeps it until presentation
resumes. The buffers toward a coprocessor keep presenting a request
already presented, and may go on taking results from it while they have
room. Before the self-test the sequencer waits until no result is
presented to core 0 (with three cores, to any core) and for the verdict of
the last request and result handshake, as for the other ports (section
5.2).

While ``o_cN_rst_n`` is low both buffers of core N are empty. A
coprocessor is reset through ``o_cpN_rst_n`` and holds no state of its own
across that reset, so every recovery, lock entry, forward recovery and
fail-stop resets the coprocessors together with their cores.

12.3 Compare
------------

In lock mode the request that core N presents (valid, operation, tag and
both operands) and its result ready are part of the compared vector, and
the request ready and the result (valid, tag, data and error flag) that
the block presents to core N are part of the given vector. Core 0's
vectors are delayed by S cycles and compared with core 1's as in section
5.1. Unlike every other input of core 1, which is core 0's input delayed
by S cycles, core 1's coprocessor ready and result come from coprocessor 1,
so the compare of the given vectors compares the two coprocessors. A
difference in either direction is fenced as in section 5.1 and starts a
recovery as any other mismatch does. In the 3-core build each core's vectors
take part in the vote of section 11.3, so a difference in one core's coprocessor traffic is
that core's minority.

In split mode nothing is compared, as for the other ports.

12.4 Contract
-------------

Section 4 lists the rules that the block relies on. For the coprocessor
ports they are items 5 and 11, and for the coprocessor itself the
following:

* Given the same inputs on the same cycles since its reset, a coprocessor
  gives the same outputs, including its ready and the timing of its
  results.
* A coprocessor holds no state between operations. A rounding mode, flag
  or other setting that an operation needs travels with the request, and
  a sticky status travels back with the result for the core to keep.
* A coprocessor may return results in any order and with any latency. The
  block imposes no order between a core's coprocessor requests and its
  AXI4 and TCM accesses.

A core must not reuse a tag that is still outstanding, and it does not
block its halt on a request that has not had its handshake (section 4,
item 11). A checkpoint is therefore taken with no coprocessor operation in
flight, and a restored core starts with none.

12.5 Collisions
---------------

The outcomes where coprocessor transfers meet other events are listed in
the table below.

.. list-table:: Coprocessor collisions
   :header-rows: 1
   :widths: 45 55

   * - Event
     - Outcome
   * - a recovery, forward recovery, lock entry or fail-stop while
       operations are in flight
     - the core and its coprocessor are reset, both buffers are emptied,
       and the operations are lost without a result; the restored core
       starts with none outstanding
   * - halt request and a request not yet handshaken
     - the request stays presented and is taken after resume
   * - self-test quiesce and a result in a buffer
     - the result waits in the buffer until presentation resumes
   * - one coprocessor's result or ready differs from the other's in lock
       mode
     - mismatch, fence and recovery as in section 5.7
   * - results of two requests of one core
     - presented in the order in which the coprocessor returned them
