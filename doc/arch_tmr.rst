9. Triple-Core Configuration
============================

With ``CORES`` = 3 the block serves three cores in lockstep at skew 0 and
votes every output 2 of 3 before it takes effect. The build is the 2-core
design with generate blocks in the units that face the cores, compare their
outputs or sequence them. No unit is duplicated for the third core as a
whole, and the paths of the 2-core build that leads from the compare tap to
the TCM, the system ports or the checkpoint store is kept, with the voted
values in place of core 0's and the second majority in place of core 1's
copy. The ports, registers, verdicts and sequences seen from outside are
specified in section 11 of the interface specification.

9.1 Units
---------

Each unit changes with three cores as listed in the table below. With two
cores the generate blocks listed here are left out, and the units are as in
sections 2 to 8 with the registers of ``hwd_regs`` added.

.. list-table:: Changes per unit with three cores
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Change
   * - ``hwd_chan``
     - One lock-mode input line per core, built from that core's own copy
       of the port's presentation registers and ready gates, skew tap fixed
       at 0, the TCM and system majority instances, the register of the TCM
       second majority, the control compare of the forward pipeline, the
       three per-core TCM and restore decoders, the per-core reset hold, and
       core 2 held in reset with halt requested in split mode.
   * - ``hwd_cmp``
     - Each copy registers three vectors, forms its own majority and
       reduces three two-rail trees, one per core. The verdict stage of
       each copy reads the tree outputs of both copies.
   * - ``hwd_fence``
     - Fence copy k closes on the no-majority word of comparator copy k.
       A minority verdict is not a close term.
   * - ``hwd_tcm``
     - The TCM first instance feeds the banks, the undo log and the data
       path. The registered second instance takes the place of core 1's
       request as ``i_copy``, and lock-mode requests take the skew-1 path of
       the 2-core build, so the second instance feeds the check-bit path and
       the request check one cycle after the request. An accepted read is
       compared with it in the same cycle.
   * - ``hwd_ckpt``
     - Capture check bits come from the system second instance, through
       the copy path of the forward pipeline.
   * - ``hwd_rsq``
     - Masks, forward-recovery counts and retirement in both copies, the
       forward recovery sequence and one reset output per core.
   * - ``hwd_cbuf``
     - Source 11 also takes the control compare of the channel.
   * - ``hwd_fcu``
     - Sources 24 to 29 are driven, and source 21 takes the voted decoder
       flags.
   * - ``hwd_regs``
     - CONFIG, CORE_STATUS and RESYNC_COUNT. SKEW reads 0, and the reset
       value of FCU_REACT 3 follows ``CORES``.

The package ``hwd_pkg`` gains the close cause ``CLOSE_RESYNC`` (code 5), the
sequence ``SEQ_RESYNC`` (code 6), the constant ``MAX_CORES`` (3), the
source numbers ``SRC_MINOR0`` (24) to ``SRC_RETIRE2`` (29) and the control
fields ``fwd_ctrl_t`` of the forward pipeline. The cause code
is carried with the close to the statistics block, which counts it in
RESYNC_COUNT and not in a CLOSE_COUNT register.

9.2 Core 2 in the 2-core build
------------------------------

The ports of core 2 are present in both builds so that one SoC netlist can
take either. With two cores each output is tied to a constant and each input
ends at a lint waiver. The waivers are grouped as in the table below, and
each carries the reason given there.

.. list-table:: Core 2 ports with two cores
   :header-rows: 1
   :widths: 30 20 50

   * - Ports
     - Driven
     - Waiver reason
   * - ``o_c2_*`` outputs
     - 0
     - core 2 is held in reset, and a held core gets no valid or ready
   * - ``i_c2_*`` inputs
     - unused
     - the third core exists only with ``CORES`` = 3

The ties are made in the port packing unit (``hwd_ports``), so that no
other unit carries logic of a core it does not serve. The 2-core netlist then differs from that of release 1.0
only by the constant ports and the three new registers.

9.3 Majority instances
----------------------

Every majority is the bitwise function (a AND b) OR (a AND c) OR (b AND c),
built as its own ``hwd_chan_vote`` instance. The first and second instance
of each pair read the same core values, and their outputs carry the
``keep`` attribute, so that synthesis does not share their gates. The
instances and their timing for a transfer made in cycle t are given in the
table below.

.. list-table:: Majority instances and timing
   :header-rows: 1
   :widths: 22 22 56

   * - Instance
     - Formed in
     - Checked by
   * - TCM first
     - t, from the core inputs
     - the compare with the TCM second instance in t + 1
   * - TCM second
     - t, from the core inputs, registered in t + 1
     - the request check of the TCM controller, the read compare, and the
       check bits of the stored word
   * - System first
     - t, from the staged vectors, registered by the forward pipeline in
       t + 1
     - the check bits and parities of the system second instance at the
       system port and at the descriptor, and the control compare in t + 2
   * - System second
     - t, as the system first
     - as above
   * - Comparator copy 0, copy 1
     - t + 1
     - the cross-copy name compare and the self-test

The TCM first instance adds one majority gate and one mode multiplexer to
the request path of the 2-core build, between the core inputs and the bank
request. The second instance is registered, so the controller runs its
lock-mode requests on the path of skew 1 while the cores run at skew 0. A
write is queued for one cycle and issues with its data bits from the first
request and its check bits from the registered second, and the controller
checks the two as it checks core 0's request against core 1's copy at
skew 1. Write enables that differ cancel the write slot and raise source
23, and a differing address or strobe is found in the bank. An accepted
read is compared with the registered second request in its data cycle. The
channel returns the data with the error flag set to all three cores, which
each core takes as an uncorrectable word, and the controller raises source
23 once the compare of the request cycle is known clean.

The valids and readies of the forwarded transfers carry no check bits. The
forward pipeline therefore registers the control fields of both system
instances side by side in t + 1 (the valids and given readies of AW, W, AR
and the save stream, and the last flag of W) and compares them in every
cycle, whether or not a transfer fires, so that a stuck bit is found
without traffic. The payload of every transfer that fires (address and ID
fields, write data and strobes, save word and last flag) is registered
from both instances in t + 1 for the stage anyway, and the two copies are
compared in that cycle. This compare is needed because a bit that is wrong
in the second instance alone gives a single-bit syndrome at the port, and
the correction there would invert the right data bit of the first
instance. A difference of either kind is registered in t + 2 and raises
source 11 through the commit buffer, which is fail-stop by default, before
any transfer of that epoch can be released.

With a core masked or retired the instances keep all three inputs. Where
the two other cores agree the majority equals their value, whatever the
third core presents. Where they differ, the verdict is no majority and
nothing of that cycle is admitted, so the third core cannot decide a value
that leaves the block. A TCM write made in that cycle is undone by the
rollback's replay.

9.4 Comparators and verdict
---------------------------

Each comparator copy k holds a register for each core's vector, its own
majority of the three, and three two-rail trees that reduce the pairs
(vector N, not majority). The tree of core N gives the alarm word of core N
in copy k. The verdict stage of copy k reads the six alarm words of both
copies and the mask bits, and registers one two-rail no-majority word and a
3-bit name. The no-majority word is non-code in the cases of the verdict
table of interface section 11.3. The name holds the core of a minority, or
is 0 for a pass and a no majority. Reading both copies' alarm words in the
verdict stage lets a disagreement close the fence in the same cycle as any
other no majority, at the cost of a cross-copy wire per core.

The sequencer takes the names of both copies, each into one sequencer
copy, and the fence copies take the no-majority words. A minority reaches
the sequencer in t + 4. The verdict stage therefore masks the named core
itself from t + 3 and holds that mask until the sequencer's mask takes over
in t + 4.

The self-test grows to 38 steps with three cores. Its phase 1 loads equal
patterns into all three vector registers of both copies. From step 13 on,
the loads lead each copy's verdict stage through every row of its table:
copies that disagree on one core, a minority of each core in both copies,
a core set aside by the minority just named and by a test mask, a no
majority in one copy while the other gives a code word, and two cores
named in one step for each pair of cores. Cores 0 and 2 are inverted in
three code phases, so each majority sees every input outvoted at both
values. The test mask replaces the sequencer's mask for test loads only,
so a masked or retired core does not change the verdicts of the test, and
some steps send the alarm word with both rails inverted. The fence steps
of section 3.3 move so that each one-copy word, fail-stop pulse and close
meets an open fence, and the live vectors are loaded from step 34.

9.5 Sequencer
-------------

Each sequencer copy holds a 3-bit mask, a 3-bit retirement field and a 3-bit
forward-recovery count per core, all within the chunks of the copy compare.
The forward recovery is a new sequence that reuses the states of the
existing ones. Its path is given in the table below, with the paths that
change with three cores.

.. list-table:: Sequences with three cores
   :header-rows: 1
   :widths: 25 75

   * - Sequence
     - States
   * - Forward recovery
     - RUN, HALT, QUIESCE, TEST, REOPEN, CAPTURE, COMMIT, RESET, HALT,
       RESTORE, QUIESCE, TEST, REOPEN, RESUME, RUN
   * - Lock exit with a minority before its commit
     - RUN, HALT, QUIESCE, TEST, REOPEN, CAPTURE, COMMIT, RESET, HALT,
       RESTORE, QUIESCE, TEST, REOPEN, RELEASE, SPLIT

The mask of core M is set by the name of a minority and cleared at the end
of REOPEN in the second half of a forward recovery, and by the first cycle
of a recovery. The HALT of a forward recovery waits for the halted status of
the unmasked cores only, and ``o_save_req`` goes to all three cores while
the capture takes the system first instance, whose value is the two
unmasked cores' value whenever they agree. The reset hold of the second half
is that of a lock entry, without the skew update, so all three cores leave
reset in the same cycle and start halted.

A minority that would make the count of core M reach ``i_fault_limit``
sets the retirement bit of core M and starts no sequence. Core M's reset
output is low while either copy holds the core in reset or has retired it,
so it falls two cycles after the sequencer sees the name. The retirement
bits are cleared only by block reset. A retired core is left out of every
wait of a mode change: the split-mode halted status counts it as halted,
its outstanding count is held at zero, and a lock entry whose
``i_split_src`` names it takes the other core of the pair as the source.

The control outputs with three cores are combined from the copies as in
section 6.3. The masks, the counts and the retirement bits are compared
with copy 1, and ``o_core_rst_n`` becomes a 3-bit output that is the AND of
both copies per core.

9.6 Forward-recovery budget
---------------------------

The budget of interface section 11.4 is built from the fixed delays of
section 6.4 and the self-test of section 9.4, with the capture and restore
of 256 words at one word per cycle. The table below lists each delay and
its source, for a transfer made in cycle 0.

.. list-table:: Forward-recovery budget
   :header-rows: 1
   :widths: 50 12 38

   * - Delay
     - Cycles
     - Source
   * - Output to registered verdict, verdict to sequencer, start of HALT
     - 5
     - compare pipeline of section 9.4
   * - ``i_halted`` ignored after entering HALT
     - 17
     - section 6.4, plus the cycle of the change
   * - QUIESCE, TEST, REOPEN
     - 32
     - sections 6.4 and 9.4
   * - Capture, 256 words and the compare pipeline
     - 262
     - one word per cycle
   * - COMMIT
     - 1
     - section 6.4
   * - Reset hold, and HALT after the release
     - 34
     - section 6.4
   * - Restore, 256 words and the decoders
     - 262
     - one word per cycle
   * - QUIESCE, TEST, REOPEN, RESUME
     - 33
     - sections 6.4 and 9.4
   * - Total
     - 646
     - against the target of 1,500

The 2-core recovery was measured at 834 cycles at skew 1 with a full undo
log, of which the replay of 512 entries is the largest part. The forward
recovery replays nothing and adds a capture of the same size as the
restore, so the two sums are of the same order. A transfer accepted before
the halt adds its latency to step 2, which the target leaves out as the
2-core target leaves out the drain.

9.7 Unit interfaces
-------------------

The parameter ``CORES`` (2 or 3) is passed from ``hwd_dcls`` to every unit
that has a generate block for the third core. Core-side arrays of those
units are sized ``[CORES]``, and the system-side arrays keep ``NUM_CORES``
(2), because split mode and the system ports serve two cores in both builds.
With 2 every new port below is tied at the top and every 2-core interface
keeps its meaning, so that the 2-core netlist is unchanged. The signals
that cross units with three cores are given in the table below.

.. list-table:: Signals between units with three cores
   :header-rows: 1
   :widths: 30 18 52

   * - Signal
     - From, to
     - Meaning
   * - ``o_cmp_a``, ``o_cmp_b``, ``o_cmp_c`` (``CMP_W`` each)
     - ``hwd_chan``, ``hwd_cmp``
     - the output vectors of cores 0, 1 and 2 at skew 0 (``o_cmp_c`` is 0
       with two cores, where ``o_cmp_a`` is core 0's staged vector as now)
   * - ``o_alarm[k]`` (``tr_t``)
     - ``hwd_cmp``, ``hwd_fence``, fault unit
     - the no-majority word of copy k. With two cores it is the mismatch
       alarm of copy k as now, so the fence and sources 0 and 1 are the
       same units in both builds
   * - ``o_minor[k]`` (3 bits, one-hot)
     - ``hwd_cmp``, ``hwd_rsq`` copy k
     - the core that copy k names as a minority, registered with the
       verdict, 0 for a pass or a no majority
   * - ``i_mask[k]`` (3 bits)
     - ``hwd_rsq`` copy k, ``hwd_cmp`` copy k
     - the cores that copy k sets aside (masked or retired)
   * - ``o_core_hold`` (3 bits)
     - ``hwd_rsq``, ``hwd_chan``
     - core N held in reset beyond the common reset (retired), OR of both
       sequencer copies
   * - ``o_mask`` (3 bits)
     - ``hwd_rsq``, ``hwd_chan``
     - cores whose halted status and save stream are ignored, OR of both
       copies
   * - ``o_src_minor[N]``, ``o_src_retire[N]`` (``tr_t``)
     - ``hwd_rsq``, fault unit
     - sources 24 + N and 27 + N
   * - ``o_fwd_count[N]``, ``o_resync_count``
     - ``hwd_rsq``, ``hwd_regs``
     - CORE_STATUS count fields and RESYNC_COUNT
   * - ``i_copy`` (``tcm_req_t``)
     - ``hwd_chan``, ``hwd_tcm``
     - the check copy of the TCM request: core 1's request with two cores,
       the TCM second majority registered with three; ``i_req[0]`` is the
       TCM first majority with three
   * - ``o_fwd_differ``
     - ``hwd_chan``, ``hwd_cbuf``
     - the control compare of the forward pipeline, 0 with two cores
   * - ``o_save.check``
     - ``hwd_chan``, ``hwd_ckpt``
     - check bits of a captured word from core 1's copy with two cores,
       from the system second majority with three

The sequencer's single ``o_core_rst_n`` stays the common reset of the
channel. The channel drives core N's reset low while the common reset is
low or ``o_core_hold[N]`` is set, and then gives core N a line that is zero
except for the halt request, so a retired core sees no valid or ready in
either mode. Core 2's halt request, reset and request lines are held in
split mode as section 11.7 of the interface specification states. The
lock-mode outstanding count behind ``o_idle`` follows the system first
majority of the handshakes, not core 0's own (section 2.11).

In lock mode each core's input line is built in the channel from its own
copy of the port's B, R and restore presentation registers and of the AW,
W, AR, TCM and save ready gates, which read the shared credit counters,
commit-buffer outputs and sequencer lines. The copies load the same beats
and pop on the voted readies. The handshakes towards the commit buffer and
the checkpoint engine, and the quiet detect, take the majority of the three
copies, so that a copy that differs cannot take a beat from the other two.
A fault in one copy reaches one core only and shows as its minority. TCM
read data and restore words reach the copies as code words and are decoded
per core.

9.8 Verification
----------------

The C++ reference model takes a ``cores`` setting. With 3 it forms the
bitwise majority and the verdict of three output vectors, keeps the masks,
the forward-recovery counts, the retirement and the fault count, predicts
the sources raised and the registers of interface section 11.8, and runs
three program models in the model self-test ``top.model.selftest_tmr``. The
checks that the 3-core tests must make are listed in the table below. Each
is run on the 3-core build, with expected images from the reference model's
fault-free run.

.. list-table:: Checks of the 3-core build
   :header-rows: 1
   :widths: 36 64

   * - Injection or run
     - Expected outcome
   * - A transient in each core in turn, on an output field of each group
       (AXI, TCM request, save stream) and on a state word
     - Minority of that core, no fence, pins toggling, one forward
       recovery within 1,500 cycles plus the wait, MINOR bit, count 1,
       RESYNC_COUNT 1, images equal to the fault-free run
   * - Different bits flipped in two cores in one cycle
     - No majority, fence within 3 cycles, rollback, fault count 1, images
       equal to the fault-free run
   * - A second core's transient in each step of a forward recovery
     - Rollback to the older checkpoint before the commit and to the new
       one from the commit on, masks cleared, images equal
   * - A permanent fault in one core
     - Forward recoveries up to the limit, then retirement (RETIRE bit,
       CORE_STATUS, interrupt), the pair runs on, and transients in the
       pair roll back up to fail-stop at the fault-count limit
   * - Each of the six comparator copies stuck at equal
     - The next self-test fails (source 2). A minority of that core before
       the test is a no majority because the copies disagree
   * - A forced bit on each majority instance
     - TCM instances raise source 23 with no silent write, system instances
       raise source 11 or 12 with no corrupted write, comparator majorities
       give a no majority or a failed self-test
   * - An uncorrectable word in one core's TCM decoder
     - Minority of that core, source 21 not raised
   * - Each corner case of the requirements once (mismatch during capture,
       second mismatch during recovery, overlapping read under another ID,
       device access with the buffer full, double-bit checkpoint error)
     - As in the 2-core build, with a minority in place of a mismatch
       where the corner case allows both
   * - Split-mode round trip from each source core
     - Core 2 held in reset in split mode, lock entry loads the source state
       into all three, images equal
   * - Stall workload at the default timer
     - At most 3% of cycles
   * - Stuck-at faults of the comparators, majority instances, fence gates
       and alarm trees, one self-test period
     - At least 99% detected
   * - Register map
     - CONFIG gives 3 (2 in the 2-core build), SKEW reads 0 and ignores
       writes, FCU_REACT 3 reset value
   * - The 2-core build, every existing test
     - Unchanged results, core 2's outputs at 0 throughout

Formal proofs on the 3-core build leave one core's outputs free and show
that nothing admitted differs from the other two cores' common value and
that the fence never closes. With two cores' outputs free they show that
nothing is admitted unless two cores agree.
