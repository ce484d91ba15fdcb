1. Known issues
===============

Every test that is known to fail is listed here with its reason, together
with every missed target, every feature not yet built and every weakness
found by a probe, a review or by reasoning.

1.1 Failing tests
-----------------

No test is known to fail at present. A test that is known to fail is
listed in this section, in a table of the test name and its reason. The
test runner reads that table, so a listed failure is reported but does not
fail ``make test``.

1.2 Missed targets
------------------

The targets that are not met are listed in the table below with the best
figure and the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Best figure
     - Status
   * - Formal proof of the commit buffer at a depth that covers the longest
       path from acceptance to release
     - order properties full on a 2-descriptor buffer, other tasks bounded
       at depth 13 to 30 (``make formal``)
     - The two order properties are proved by induction on a buffer with 2
       descriptors and a 4-beat ring, with a decoder model that passes code
       words, while the read and non-idempotent paths stay at rest. That
       rest is checked only to depth 18. The beat data task reaches depth 13
       (the first beat of a burst without stalls), the address data task 15
       and the release bound 30. A burst queued behind three overlapping
       bursts under other IDs releases near step 50, which none of them
       reaches. The invariants that would place the tracked beat and
       address in the buffer and bound each wait are not written. In the
       measured ``make formal`` run under a heavy load, the order proof took
       483 s and the beat data task 1,608 s of its 1,800-s limit.
       ``doc/formal.rst`` gives the depth and run time of each task and what
       it covers.

1.3 Features not yet complete
-----------------------------

The following parts are built only in part.

* The equivalence check pairs registers by name only through
  ``syn/check_registers.py``. The mode of the equivalence checker that
  pairs registers one to one ended with no answer, although every register
  carries the same name on both sides, so the proof itself does not show
  that each duplicated copy survives and computes what its RTL register
  computes. Every unit but the commit buffer was proved with paired
  registers when synthesized alone, by hand on the RTL of ``968e49a``,
  which covers those separate netlists and not the block's own.
* Only fault-free smoke tests run on a netlist, because the fault campaign
  forces nets inside the units.
* A minority taken during a lock exit, before its commit, joins the exit
  as a forward recovery (interface section 11.7). Only the unit test
  ``unit.rsq.exit_minor`` covers it, and no 3-core top-level test makes a
  minority during a lock exit.
* The 3-core proofs (``rsq_tmr.sby``, ``rsq_fwd.sby``, ``vote.sby``) hold
  the comparator's self-test off in the vote proofs, prove the
  forward-recovery bound on one sequencer copy for neighbours within the
  bounds of ``doc/formal.rst`` section 2.5, and leave the split request
  low, so the forward recovery merged with a lock exit is not proved. The
  fault count, the fail-stop and the recovery bound of ``fv_rsq`` are
  proved on the 2-core build only.
* The random fault campaigns of the top tests flip bits of the core
  model's output vector, which holds the 372 bits of the outputs before the
  coprocessor fields. The coprocessor requests and results are flipped only
  by the directed tests of ``top_cop.list`` and the ``top3.cop`` rows.
* Three features of the requirements' later work are not built:
  checkpoint spill to external memory over AXI, a snoop port for
  cache-coherent lockstep, and an instruction-stream control-flow signature
  monitor. The block has no ports or registers for them. The snoop port
  needs the model check of its protocol before its RTL is written.
* The plan of the signature monitor has been reviewed twice and is not yet
  fit to build. The first review found that interrupt handlers break a
  block's signature, that restarting the monitor at every recovery lets a
  deterministic error through, and that a single flagged core must be a
  minority in the 3-core build. The second found, among others, that a
  fixed check value cannot serve a check placed inside a loop or where two
  paths join, because the branch words enter the signature, and that the
  monitor's self-test steps fail while the monitor is unsynchronized. A
  third version, in which a signature restarts at every block boundary,
  answers those findings and has not been reviewed. Neither the plan nor
  its findings are part of the specification.

1.4 Weaknesses
--------------

The following weaknesses were found by probes, by reviews or by reasoning,
and are not fixed.

Program lengths of the top tests

* Every core-domain reset starts the TCM initialization of 2,048 cycles,
  which the ``src_failstop`` rows pay once for each of their 16 sources.
  These rows were not shortened.

Tests of the corrections after release 1.0

* ``post_reg_flip`` reaches the fields that ``tb_reg_flip`` numbers. The
  fault unit's select and check copies are not flipped by it.
* ``post_writeback_recover`` cannot see whether a write-back was still
  queued when the replay began. It starts the recovery 0 to 7 cycles after
  the read and checks the image, which covers the race only if it falls in
  that span.
* No test flips the check bits of an undo entry itself, because the
  testbench has no way into the undo log, so the fail-stop on an
  uncorrectable entry code is not checked at the top.
* The line checker takes a non-idempotent address handshake on system port
  0 as an access kept in the replay slot. A non-idempotent write whose
  address was taken from the core but not yet sent when a recovery starts
  is taken as no access to repeat.
* The payload probe of ``post_ready_payload`` checks the AXI readies of both
  cores. The TCM readies depend on the address of their cycle by design and
  are not probed.

Triple-core build

* ``make synth CORES=3`` with 3 threads gave -52.5 ps on the core clock
  before buffer repair on the RTL of ``92e8b6a``, +15.6 ps on that of
  ``58f6849`` and -66.1 ps on that of ``55396bc``, and the layouts closed
  it (``make pnr CORES=3``). In the earlier 3-core runs the paths that
  depended most on buffer repair ran from the TCM address inputs through
  the majority to the banks and to ``o_c2_tcm_ready``, and in the layout
  of ``9fea8ec`` the hold repair of the clock tree step stopped at its
  limit of 49,407 buffers.
* The 3-core layout of ``55396bc`` fails ``make pnr-check CORES=3`` on the
  ``core_io`` latency alone. Its extracted ``core_clk`` tree at WC spans
  401.6 ps to 477.1 ps, 14.6 ps above the latency of 387 ps, while every
  slack at both corners is above zero (``doc/physical.rst``, section
  1.4.10). The best figure of the recent layouts is 2.6 ps short, in the
  3-core layout of ``a846b93``. A layout with 400 ps moved both trees above
  that figure, so one latency inside both trees was not found in two
  tries. Read with the latency at 401.6 ps (``make pnr-latency CORES=3``),
  the layout keeps every port slack positive, with +26.5 ps of output hold
  at BC, which goes negative before the middle of the tree.
* With three cores in split mode an uncorrectable TCM word read by core 0
  or 1 sets that core's ``o_cN_tcm_err`` but raises no fault source,
  because source 21 needs the decoders of two cores (interface
  specification section 11.8) and the comparators are quiet in split mode.
  The 2-core build raises TCM_RD in the same case. The specification does
  not say which rule applies to split mode with three cores. Found by
  reading, not tested.
* The 3-core TCM runs lock-mode writes at a lag of one cycle, so the write
  queue stages for skews 2 and 3 are never selected. Synthesis drops their
  data and the accept line (``syn/unread_registers3.txt``), but keeps their
  valid and address registers, which the check for a queued word reads,
  because the register rule keeps every register that is read. That logic
  sits beside the TCM address paths above and does nothing in this
  build.
* Synthesis joins the two system majorities into one. The log of ``make
  synth CORES=3`` reports every one of the 380 bits of
  ``u_chan.g_sys_vote.sys_first`` as one net with ``sys_second``, and 84
  bits of the TCM pair (``port_vote`` and ``tcm_second``) the same way,
  although both carry ``keep``. Both instances read the same wires, so a
  single fault in the shared gates reaches the forwarded data and its check
  bits alike, against interface specification section 11.2.
* The vote proofs hold the comparator's self-test off, so the admission of
  a live transfer in a self-test window is not proved. The cores are
  quiesced there by the sequencer, which no proof ties to the comparator.
* The 3-core proof tasks took 122.9 s of processor time together at a
  load average of 16 to 31, of which the two vote inductions took 113.0 s.
  Neither induction closes at depth 3, and the vote job has no cover task
  for that reason. ``make formal`` with them took 339 s of its 900-s share
  in the 2-core clean-clone run of ``b31d976`` (``doc/verification.rst``,
  section 8.2).
* The mask model of the vote proofs lets each copy take a named core in
  any cycle. The sequencer also checks the state and the count before it
  takes one, which the model leaves out, so the model allows more than
  the sequencer does.
* Interface specification section 11.4 says that the fence stays open
  throughout a forward recovery, while its steps 4 and 11 run the self-test,
  which closes both fence copies for single cycles to test them and leaves
  them to the REOPEN state to open again (one cycle in the measured runs).
  The tests of a minority accept a closed fence in the self-test window and
  in REOPEN only, and require the fail-safe pins to toggle in every cycle.
* The uncorrectable word of ``tmr3_tcm_decoder`` is given at the core's
  input by the harness, after the block's decoder. The core's outputs
  then differ as they would for a word that its own decoder flags, but the
  block's per-core decoder flags and the vote of source 21 do not see it, so
  the test shows only that a differing core is handled as a minority.
* ``tmr3_cmp_stuck`` holds the vector register of one core in one copy equal
  to the next core's register. A fault on a tree output or in the verdict
  stage of one copy is not injected at the top.
* The Verilator build refuses a release of the comparator's vector
  registers. Once ``tb_cmp_stuck`` has held a register, the testbench keeps
  it forced, to its own shadow register after the hold ends, and the
  register's flop is not seen again in that run. No test ends a hold.
* The interface specification does not say whether CORE_STATUS.MASK keeps
  the bit of a retired core. The reference model follows section 9.5 of
  the triple-core architecture, in which the name of the minority sets the
  mask and only a forward recovery or a recovery clears it, and the RTL
  agrees.
* The transient, double, smoke and majority-force tests of three cores run
  the 12,000-operation program to its end, about 50,000 cycles each, and
  the majority-force tests 6,000 operations.
* Output flips in step 4 of a forward recovery (the self-test window) are
  not compared by design, so ``tmr3_forward_step`` flips a state word of
  the second core there, which shows in the capture of step 6. The rows of
  steps 1 to 11 each place one flip, at the start of the step.
* The sequencer's halt, resume, reset, save request and hold lines, the
  interrupt and debug request lines and the TCM read code word reach the
  three per-core lines as one net each. A stuck net there reaches all
  three cores alike. The code word is corrected in each core's decoder,
  and the sequencer lines are the merged outputs of its two copies.
* The record of request lines seen low (``hwd_chan_record``) is a single
  copy, and its bits are not compared. A flipped bit while the recovery
  hold-off is high can clear a restored taken flag whose line never fell,
  so that request is served a second time, or leave a flag set, so that a
  request raised again is not served.
* The persistence filter of the external alarm pairs
  (``hwd_alarm_filter``) holds one register per pair. That register stuck
  at 0 replaces every non-code value of its pair with a code word, so the
  pair's alarms are lost, and no self-test or sweep reaches it.
* The control compare of the two system majorities raises source 11,
  which is fail-stop by default, so a transient in a majority gate stops
  the block where a rollback would do. No source of its own is assigned.
* With three cores the TCM controller runs lock-mode requests on its
  skew-1 path, so a write holds the merge slot of its bank in the cycle
  after the request, as a 2-core write does at skew 1. ``top3.stall``
  gives a stall of 2.48% in 208,049 cycles of 60,000 operations with the
  38-cycle self-test, within the 3% target. The runs of 100,000 operations
  gave 2.50%, and 2.08% before the skew-1 path.
* ``top3.vote_tcm_first`` and ``_second`` force strobe bits only. No test
  yet forces an address, write-enable or valid bit of a TCM majority, so
  the read compare (error flag to all three cores, source 23) is not
  exercised at the top.
* The port unit's copies for cores 1 and 2 add about 300 registers (B, R
  and restore presentation) and one set of ready gates each. Their
  ``keep`` nets are not yet checked in a netlist.

Top

* Besides its declarations, instances and assertions, the top keeps its
  reset register and about 40 lines of glue between the units (the fence
  term joins, the buffer admission, the TCM write block, the fail-stop OR
  and the fault-source vector). The testbench forces the reset register by
  its name in the top.

Self-test and fault unit

* The self-test schedule tables are written by hand. The live step and the
  windows of the alarm and gate checks remain step numbers beside them, so
  an edit of a table must keep the two in step. Only the unit and top
  self-tests check that they agree.
* The fault unit's sweep timer, the second fail-stop decode, the second
  copy of the sweep state, the loading of the select and injection copies,
  their parity trees and the hold-off flip-flops are outside every measured
  netlist.
* The repair hold-off adds 28 faults to the measurement, of which 12 are
  not detected within one self-test period. Each holds a line-check or
  fail-stop-root net at its quiet value or selects a branch that carries
  the same value as the other in every fault-free cycle, so no fault-free
  test can show it (section 1.2).
* 73 select path faults stay undetected (``make stuckat``). Each is on a
  sweep code bit that synthesis shares among a group of sources, and moves
  an even number of sources per tree, which the column parity cannot see
  (``doc/stuckat.rst``, section 1.6).
* The select, check and injection copies add 512 registers to the register
  block. Their parity, repair state and kept walk masks add 142 more, the
  parity and repair state of the stored fields 84 more, and the repair
  hold-off two more in the register block and two in the fault unit.
* The fence term joins are measured in a wrapper that repeats the joins of
  ``hwd_dcls``, not in a netlist of ``hwd_dcls`` itself.
* A recovery that the sequencer starts for a capture fault discards the
  epoch without a recover request of the fault unit, and the fence close
  and the fail-safe pin stop are wired to that request alone. The fence
  may then stay open and the pins keep toggling through such a recovery,
  where interface specification section 3.3 stops them from its close
  until the fence reopens. Found by reading, not simulated.
* A recover request that lands in the self-test window aborts the test
  without a verdict. A second abort in every following window would leave
  the comparator untested until a window passes undisturbed.
* After an abort the comparator alarms stay masked towards the fault unit
  for 3 cycles. A live mismatch that reaches the alarm register in those
  cycles closes the fence but sets neither CMP0 nor CMP1. The recovery or
  fail-stop that caused the abort is already under way.

Comparator with three cores

* A line of ``o_minor`` held at 0 after the verdict register is not found
  by the self-test, because the test holds ``o_minor`` at 0. It shows only
  as a disagreement of the sequencer copies at the next minority.
* The false rail of each no-majority word is 0 outside the self-test.
  Only the flipped words of steps 4, 5, 22 and 26 of the test carry a 1
  on it, so a fault that needs the false rail high shows there alone.
* The self-test votes its own loads with a test mask in place of the
  sequencer's mask, so the mask lines into the verdict stage are never
  read by the test and lie outside the ``make stuckat CORES=3`` netlist.
  A select of the test mask stuck at its test value in live operation is
  not found by the test either. It leaves the verdict stage without the
  sequencer's mask. A retired or masked core that differs is then named
  as a minority again, which the sequencer ignores by interface
  specification section 11.10, and a difference of another core gives a
  no majority, as it does with the mask.
* The 3-core self-test takes 38 cycles, 11 more than before the verdict
  steps were added, at every epoch close and every self-test period.
* No step of the 3-core self-test names core 2 in the test mask of copy 1,
  so that mask bit is a constant register in the layout of ``97a5056``
  (``doc/physical.rst``), and the set-aside term of copy 1 never sees
  core 2 through the test mask.
* ``hwd_cmp.sv`` holds about 620 lines that are neither blank nor comment,
  near the split mark of about 600 lines of logic. About 90 of them are the
  two self-test schedule tables.

Register block

* The fault unit's line checks are held off in the cycle after a repair
  of a select or injection copy. A fault of the trees or of the select
  decode that shows only in the disturbed cycle is not seen there, and
  fail-stop copy 0 follows the second flag decode in that cycle. Repairs of
  these copies in two cycles running hold off the first only, so the
  second gives fail-stop.
* The parity trees of the select and injection copies, the repair term and
  the loading of the two hold-off flip-flops in the register block are
  outside the ``make stuckat`` netlists, which start at the copy registers
  and at the hold-off pair. A stuck parity line that the walk excites
  makes the copy reload in every cycle, which raises REG, and a hold-off
  flip-flop that cannot rise is found by the sweep's hold-off test. Both
  are reasoned and not measured.
* The parity trees (up to 225 inputs for REGION_BASE and REGION_LIMIT), the
  comparison of the copies and the multiplexer that gives the
  configuration outputs the other copy before a repair sit between the
  configuration registers and every consumer of the configuration.
  ``hwd_regs`` synthesized alone, before its APB part moved to
  ``hwd_regs_apb`` and the hold-off was added, met 425 MHz with +99.1 ps
  before buffer repair, the worst path running from ``i_psel`` through the
  write enable into the parity of the written field, with 22,864 cells and
  2,817 um2. The block with these trees met the clock in the layouts of
  ``55396bc`` (``doc/physical.rst``, section 1.4.10).
* The parity trees no longer lie on the path from the select and injection
  copies through the fault unit's trees into its column check. They feed
  only the reloads and the hold-off flip-flops, whose pair reaches the
  fault unit's fail-stop registers through two gate levels. These paths
  met the clock in the layouts of ``55396bc``.
* Parity covers a whole field, so upsets in two elements of one array
  field, one in each copy, fail both parities and stay on REG until both
  elements are written, although each element alone could have been
  repaired.
* An upset that lands on the edge that writes the same bits is overwritten
  by the write and never reported.

Watchdog and clock monitor

* The fault unit takes a static code word (10) from every source, and no
  static pair can show both rails stuck at their healthy values. The true
  rail of the WDT, CLKMON, REF_RST and REF_STOP pairs, on the branch from
  the inverter of copy 0's error flop into the fault unit, stuck at 1
  hides an alarm of both copies (the pair stays 10). Every node before that
  branch is either seen within 80 core cycles by a heartbeat or still
  leaves a non-code pair on a real alarm. Found by reasoning.
* The hold-off input of each ``hwd_refsync_alarm`` (settings crossing not
  yet confirmed, reference domain in reset or stopped) is one net. Stuck at
  1 it silences that source, and no self-test exercises it. The flops that
  drive it raise REF_RST or REF_STOP when stuck in their alarm state.
* The reference alarm paths are not in the ``make stuckat`` measurement.
  Its netlists are single-clock cones that the comparator self-test trace
  drives, while these paths span both clocks and detect a stuck node by a
  heartbeat that stops for 80 core cycles. Adding them needs a two-clock
  trace and a sequential fault model with a detection window, which the
  measurement does not have. The ``top.ref_pair`` tests hold three such
  nodes stuck and see the source raised.

System ports

* Section 5.8 of the interface specification gives no latency from the
  first fail-stop cycle to the reset of the cores. A core is still out of
  reset in the first fail-stop cycle, so it can take a handshake or be
  shown a response there. The fence admits nothing taken
  then, and the fail-stop tests allow that cycle.
* The ports stop admitting on the next value of the fail-stop registers,
  which adds a path from the fault unit's detection registers and the
  sequencer's fail-stop request to AWREADY, WREADY and ARREADY of both
  cores in split mode and to the commit buffer's issue terms. It met the
  clock in the layouts of ``55396bc``, but it is one of the longer control
  paths.
* While any non-idempotent region is enabled, every AW and AR of core 0
  takes at least two cycles, because the region decode is registered and a
  ready is given only to a request that already waited. Back-to-back
  single-beat reads then reach at most one every two cycles. The
  specification sets no AW or AR rate, and the stall workload has not been
  measured with a region enabled.
* ``o_cN_rst_n`` is the AND of ``i_rst_n`` with a register of the block, so
  it can pulse within a cycle when ``i_rst_n`` falls on the edge at which
  the sequencer releases the cores. A core must sample it on ``i_clk``.
* The reset stage register holds a random value until the first clock edge
  of a reset. The top-level testbench starts it low, so that the units'
  assertions do not check their random state in that cycle.
* The commit buffer's issue is also held off in the cycle before fail-stop.
  This was added by reasoning, because its port registers have the same
  one-cycle latency as the split-mode stages. No test places a release in
  that cycle, so only the top-level assertion would show the case.

Commit buffer

* The descriptor check compares the parity of the check bits with core 1's
  AW parity, so it finds an odd number of differing encoder inputs only.
  First byte, last byte and ring place have no copy from core 1.
* A descriptor that fails its check or is uncorrectable gets no early B.
  When CBUF_UE is set to log, interrupt or NMI, its B leaves as SLVERR
  under the stored ID after 32 cycles, and that ID is wrong if the fault
  hit the ID. The 32 cycles cover the fail-stop and recover reactions, which
  arrive 4 cycles after the descriptor is taken in
  ``top.cbuf_check.aw_fault_failstop`` and ``top.cbuf_check.aw_fault_recover``,
  but no check ties the wait to the fault unit's latency.
* A strobe error in the beat ring or the replay slot is detected but not
  corrected, because the strobes are folded into the check bits as columns
  of weight 5. The beat leaves with zero strobes and raises PORT_CHK, and
  a merge takes no byte of it and raises CBUF_UE.
* The replay slot's descriptor is encoded from core 0's AW or AR. Only core
  1's parity is kept beside it, so an even number of differing bits ahead
  of the encoder is not found.
* The formal order and data tasks assume the read and non-idempotent paths
  idle, which is checked only to depth 18 and in simulation.

TCM

* In split mode the TCM check bits come from a second register of the same
  core's request, so a fault ahead of the TCM port is not found. The write
  enable of a split-mode write has no copy to be checked against.
* The TCM write-back queue holds two addresses per port. A core that reads
  correctable words in one bank every cycle fills it, and a dropped address
  waits for the scrubber's walk, for good when scrubbing is off. The queue
  is not reported when full.
* The bank cancels a scrub or queued write-back on a replay write to the
  same row in the cycle after the read, but the replay cannot write then,
  because it drains for at least three cycles after the scrubber is
  blocked. No test can fail without that cancel. The replay also waits
  until no write-back is in flight (``writeback_busy``), which the
  assertion ``a_replay_clear_of_writeback`` checks.
* The read check adds a decoder behind the bank multiplexer in the read
  return cycle, the merge cycle gains a second decoder beside the first, and
  the scrub address passes a select of the write-back queue ahead of the
  bank decode. ``hwd_tcm`` was synthesized alone at the slow corner with
  only the core clock constrained. The estimate of the layout leaves 21 ps
  of the 2,353-ps period against 54 ps before these changes, on the merge
  path from the forward select to the stored check bits, and the block
  grows by 3,792 cells and 134 registers. The whole block met the clock
  with these paths in the layouts of ``55396bc``.
* The self-test select in front of the TCM check-bit compare adds one
  multiplexer to the merge-cycle path of every bank, and the undo entry
  decoder now corrects 86 bits in the cycle after the log read.
* The self-test selects in front of the TCM check-bit compare and the
  registers that carry the test pairs and verdicts are outside the
  ``make stuckat`` netlists. Their faults are covered by reasoning only
  (``doc/stuckat.rst``, section 1.7).
* The fault-count policy for a TCM store transient rests on the sequencer
  merging a recover request that arrives while a recovery holds the cores in
  reset, and on the comparator reporting three cycles after the compare.
* The scrub write-back cancel does not change the stored data, and the part
  that acts on a core write issued in the cycle before the scrub read
  (``rmw_cancel_r``) has no test that can fail without it. No top-level test
  can make the scrubber write back, because the harness cannot flip a TCM
  bit.

Checkpoint

* A buffer RAM whose write enable sticks at 0, or that drops a write,
  keeps the words of its previous capture, and their check bits match their
  buffer and index. No capture generation is folded into the code, so a
  restore from that buffer loads an older state that decodes clean.
* A RAM row read in place of another whose index differs in three or more
  bits can decode as a corrected data bit, as with any SECDED code. A stuck
  address bit differs in one bit and a skipped count is caught by the count
  compare, so only a fault inside the RAM's own row decode is exposed.
* A difference between the two copies of the store's control ends in
  fail-stop even while the cores run, so a transient upset of one copy
  stops the block although the committed checkpoint may still be good.
* The sequencer proofs (``dv/formal/rsq.sby``, ``rsq_tmr.sby``) tie
  ``i_cap_fail`` and ``i_ckpt_stop`` to 0. The capture retry, the rollback
  on a failed capture and the checkpoint stop are checked by the step
  module's assertions, by ``unit.rsq.capture_close``, ``capture_entry`` and
  ``ckpt_stop``, and by the top-level tests only.
* The checkpoint path tests hold the bit inverted for a whole save or
  restore stream. A fault on a single word is covered only by the buffer
  flip tests.
* The tests of the store's counts and control hold a register whole at the
  value it had when the force began, as the force-point table asks, so a
  held count or select is frozen in every bit rather than stuck in one.
  A skip is a single write of the count's next state plus one.
* A held or written next state reaches the register at the following
  clock edge, so every fault of these tests starts one cycle after the
  call that sets it. A held staged save word lets the word already staged
  pass unchanged.
* The address faults are forced on the address inputs of a buffer's macros
  from the RAM's own input, not on ``g_buffer[b].address``, because the
  driven value of a forced net cannot be read back. The fault reaches the
  array in the same cycles.
* The one-word check-bit flip of a lock entry inverts the other
  generator's bits as read one cycle ahead, and the test takes CKPT_CAP
  as the sign that a word was hit.
* ``top.ckpt.ue_failstop_s1`` also passes on the RTL before the store's
  change, which already stopped at once on CKPT_UE under the fail-stop
  code. The other 24 new store tests fail there.

Lines to the cores

* The interrupt and debug request lines are not compared. A stuck line on
  one core shows only through the accesses that core makes in response.
* A request that rises and falls while the hold line is high is never taken.
* While the replay slot keeps an access to be repeated, the hold lasts
  through the close that the held repeat starts, so a request raised during
  such a recovery waits up to 2,100 cycles plus the drain instead of 1,500
  plus the drain. The repeat must come before any handler, because a
  handler could make another non-idempotent access first, which would
  differ from the slot.
* The commit buffer's slot-wait flag reaches both sequencer copies as one
  net. A fault that drops it early ends the hold before the repeat, and a
  handler taken then shows only as a differing repeat (source 14).

Coprocessor port

* A coprocessor that never answers holds its core at the operation, and the
  core then cannot halt for an epoch close (interface specification section
  4, item 11). When both coprocessors of a lock-mode pair stop alike, no
  compare sees it. The block has no timeout of its own for a result, so
  only the watchdog (section 7.3) ends such a hang, and it is off after
  reset.
* The block relies on the coprocessor holding no state between operations
  (section 12.4). A coprocessor with a register file of its own loses it at
  every recovery, and the block cannot detect that.

Layout and equivalence

* Synthesis leaves the resets untimed, and the block reset register
  ``block_rst_n_r`` drives every port gate. A layout of ``968e49a``, before
  the block reset was registered, missed output setup by 316.4 ps on
  ``i_rst_n`` to ``o_c1_tcm_err``, because synthesis had moved the port
  gate to the start of the TCM read decoder. The layouts of ``55396bc``
  meet every output path (+183.0 ps with two cores and +147.2 ps with
  three at WC, ``make pnr``), but that depends on how synthesis
  places the gate. A run that times the reset paths to the ports in
  synthesis met the clock there (+93.5 ps at the outputs), but was not
  laid out.
* The synthesis slack of the core clock before buffer repair changes with
  the number of threads and with small RTL edits. The RTL of release 1.0
  gave +8.2 ps with 4 threads and -64.8 ps with 2, an earlier run of the
  corrections after release 1.0 alone gave -105.2 ps, and the RTL of
  ``55396bc`` gives -49.3 ps with 3 threads (``make synth``). Only the
  layout figures are signed off.
* Hold is repaired on estimated wires with an 80 ps margin, because the
  extracted paths come out faster. In the layout of ``968e49a`` the
  margin added 43,452 hold buffers, about a quarter of the cells. The
  stock flow has no hold repair on the extracted layout.
* The layout routes clean only with the macros at the positions of
  ``syn/macro_place.tcl`` on the fixed die. Moving the columns clear of the
  core power straps left 2,282 violations, for a reason not found.
* One insertion figure (387 ps) serves both corners. At the fast corner the
  modelled SoC clock is about 155 ps later than the block's own tree, so
  output hold is pessimistic and input hold optimistic by that much. The
  worst input hold slack there was +272.3 ps in the layout of release 1.0.
* The power grid step reports 20 missing M5 to M6 vias near the lower edges
  of register files. No IR drop, LVS or design rule deck beyond the
  router's own check was run, because the kit has none for the flow.
* The equivalence check does not cover clock-domain crossings.
* The synchronizers of ``hwd_refsync_alarm`` are kept only by the
  synthesis script's register rule, not by keep attributes in the RTL.

Verification

* ``make coverage`` runs the ranked selection of
  ``dv/coverage/selection.txt`` and every test that it does not list, so a
  fault that shows only in the coverage build in a test outside the
  selection is not seen in CI. An RTL change that leaves a cover point
  unhit in the selection fails the check until ``make coverage COV_ALL=1``
  ranks the tests again.
* Verilator gives continuous assignments no line points, so the line figure
  overstates how much of files such as ``hwd_dcls.sv`` is exercised. Toggle
  and expression coverage are not measured.
* The reference model holds no TCM image. TCM data in the collision tests is
  checked against an image kept in the test, and ``finish()`` checks the TCM
  through the program's read-back loads only.
* The overlap check of released bursts looks at write addresses only.
* The program of ``top.dr.dr04_reads_overlap`` runs 399,330 cycles in the
  block against 74,038 in the reference run, which has no buffer. The
  merges into one read are made one after another, so a read over 16 held
  bursts takes 335 cycles against 66 over none (``top.merge.latency_s1``).
  The specification sets no bound on that latency, and the share of the
  dr04 cycles spent this way has not been measured.
* A differing repeat of a non-idempotent access after a rollback is tested
  only in the unit testbench.
* The merge tests accept either outcome for bytes of a write whose last
  beat meets the read's address in the same cycle, or which the system
  answered before the read reached the buffer, because the specification
  does not fix the timing of the overlap check to the cycle. In the random
  merge mixes this holds for 25% to 45% of the checked bytes.
* The undo log RAM has no flip point in the top-level harness. Undo
  entries are reached through the rule that an entry holds the old word as
  read.
* A full store over a word with a double-bit error raises nothing but logs
  the bad word in the undo log, so any recovery later in that epoch ends in
  fail-stop (``top.faults.undo_ue``). A partial store does the same after
  TCM_UE (``top.faults.merge_ue_first``).
* The tests of scrub write-backs in flight at a recovery
  (``top.undo.scrub_s1``, ``top.undo.scrub_s2``) also pass on the release
  1.0 RTL. That RTL writes back no word corrected on a core read, and its
  last scrub write-back always lands before the first replay write, so only
  a write-back that stays in flight longer can fail them.
* The replay restores a word that had a single-bit error before the epoch
  with that error. It stays until the scrubber or the next store corrects
  it, or for good when scrubbing is off (``top.faults.undo_ce``).
* A bad TCM word that is not in the undo log survives every recovery, and
  each scrub pass starts another recovery until the fault limit unless
  software rewrites the word (``top.faults.scrub_ue_persist``).
* A bit of the first register copy held inverted is not carried into the
  inverted copy. Held for 80 cycles, it is reloaded from the second copy in
  every cycle, REG stays raised, and the register reads its written value
  during the hold and after the release (``top.regs2.hold_first_*``). These
  tests hold bits of EPOCH_TIMER, REGION_LIMIT and FCU_REACT only. A held
  bit of the fault unit's select or injection copies is held off only once
  and then gives fail-stop as a stuck line, which is checked in the unit
  testbenches only (``unit.regs.repair_lines``,
  ``unit.cmp.sweep_copy_stuck``).
* The harness checks a system W beat before it tells the release checker
  of a fail-stop in the same cycle, so the TCM and register fault tests
  declare their fault to the checker themselves.
* The merge's bypasses of two and three cycles are needed only when the
  held RAM port is taken between two beats into one word. The
  ``top.merge.bypass_*`` rows aim at that case, but no cover point shows
  that a bypass was taken, and no directed unit test covers it.
* Strobe folding and the replay descriptor code are tested in the unit
  testbench only, because the harness has no force point on the ring or
  the slot.
* The watchdog's latency from the window limit to its alarm (about 10
  reference cycles) is not specified, and the tests allow a tolerance.
* The request latency after a recovery is measured with a short undo log
  and checkpoint (``top.chan.irq_after_*``). With a full log and a 2 KiB
  checkpoint it is bounded by the recovery time of ``top.perf.recovery_s1``
  and ``_s3``, because the hold falls the cycle after the resume at core 0,
  but no test raises a request in that case.
* When the dropped epoch took a non-idempotent access, the line checker
  accepts a fall of the hold at any cycle from the resume to 16 cycles
  after the repeat's handshake, because it does not know whether the access
  reached the replay slot before the discard. Only the
  ``top.chan.irq_after_repeat_*`` tests check that the hold outlasts the
  repeat.
