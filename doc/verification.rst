=============================================
Hawea-DCLS Verification
=============================================

1. Testbench
============

The top level is verified by a C++ harness around the Verilated design. Two
program models act as core 0 and core 1, memory and device models answer on
both system ports, and a transaction-level reference model of the subsystem
decides what the block may do. The harness and the reference model are
written from the interface specification and the architecture, without
reference to the RTL. Expected values come from the reference model or from
a run of the same program on an ideal memory, never from the design.

1.1 Structure
-------------

The harness is built from the files in the table below. One binary runs
every top-level test, selected on its command line.

.. list-table:: Harness files
   :header-rows: 1
   :widths: 28 72

   * - File
     - Content
   * - ``dv/tb/hwd_tb_top.sv``
     - Wrapper around ``hwd_dcls`` (instance ``u_dut``). It carries the
       ``force`` statements of the fault campaign, enabled from C++, exports
       the observed unit ports and holds the wrapper-level assertions. The
       stuck-fault points of section 8 are compiled only under
       ``HWD_TB_STUCK_POINTS``.
   * - ``dv/tb/harness.{h,cpp}``
     - Clocks, resets, port wiring, APB driver, flips and forces, protocol
       monitors, release and image checks, fence latency measurement,
       recovery probe.
   * - ``dv/tb/axi_models.{h,cpp}``
     - System memory, idempotent device, non-idempotent device, AXI4
       subordinate with latency, backpressure and per-ID order, AXI4 and
       stream protocol monitors.
   * - ``dv/tb/direct_rig.{h,cpp}``
     - One program model on an ideal TCM and the system models, used for the
       fault-free reference run and for the self-test of the models.
   * - ``dv/tb/tests.cpp``
     - The tests and the entry point.
   * - ``dv/tb/tests_verify.cpp``
     - Clock monitor, watchdog, single-domain reset, held-burst rollback,
       release ordering and debug request tests.
   * - ``dv/tb/tests_collide.cpp``
     - Collision and ordering tests, with a TCM driver that replaces the
       program model's TCM requests.
   * - ``dv/tb/tests_hold.cpp``
     - Requests held across a recovery and across lock exit and entry.
   * - ``dv/tb/tests_vcb.cpp``
     - Commit-buffer tests at the top and their port watcher.
   * - ``dv/tb/tests_vmd.cpp``
     - Register map, reactions, fault count, recovery points, mode changes,
       watchdog and clock-monitor limits.
   * - ``dv/tb/tests_cbuf_check.cpp``
     - Write address fault ahead of the commit-buffer descriptor check.
   * - ``dv/tb/tests_merge.cpp``
     - Reads timed against held writes of the same words, driven from a
       script of timed anchors instead of the program model.
   * - ``dv/tb/tests_faults.cpp``
     - TCM bit flips and register copy mismatches.
   * - ``dv/tb/tests_sources.cpp``
     - Every fault source under every reaction code.
   * - ``dv/tb/tests_ckpt.cpp``
     - Forced bits on the checkpoint capture and restore paths, and bit
       flips in the active checkpoint buffer.
   * - ``dv/tb/tests_ckpt_faults.cpp``
     - Faults of the checkpoint store: RAM address bits, capture and restore
       counts, the duplicated control, the check-bit generators and the
       staged save word, and uncorrectable restore words under each
       reaction.
   * - ``dv/tb/tests_post.cpp``
     - Corrections after release 1.0: TCM repair on a core read, raw undo
       entries, register copies with parity, readies against the payload
       and the interrupt latency after a recovery.
   * - ``dv/model/ckpt_model.h``
     - The two checkpoint buffers filled from the capture core's save
       stream, and the outcome of a capture or restore fault.
   * - ``dv/model/merge_model.{h,cpp}``
     - Expected bytes and responses of reads over held writes.
   * - ``dv/model/bus_script.{h,cpp}``
     - Scripted AXI requests of one core, each timed from an earlier event.
   * - ``dv/model/secded.h``
     - TCM check bits from the column table of the TCM architecture.
   * - ``dv/model/tcm_image.h``
     - Stored TCM code words, the undo log and the sources they raise.
   * - ``dv/model/core_model.{h,cpp}``
     - Seeded program model of one core.
   * - ``dv/model/ref_model.{h,cpp}``
     - Register map, release checker, request line checker and fault
       reactions.
   * - ``dv/model/hwd_types.h``
     - Port bundles, AXI4 burst rules, memory images.

1.2 Clocks and resets
---------------------

The core clock runs at 425 MHz (2,353 ps) and the reference clock at 50 MHz
(20,000 ps), with no common edge pattern. At power-up both resets are held
for 140 core cycles (more than 16 reference cycles). The reference reset is
released 10 core cycles before the core reset, so that the core domain never
sees the reference domain in reset alone. Each test then writes SKEW, when it
is not 0, in the first APB access after the reset.

The reference period is a harness option (``--ref-period``). A test can also
change the period during a run or stop the reference clock at its current
level, which is how the clock monitor tests place the core clock outside its
window and stop the reference.

1.3 Program model
-----------------

Each core is a ``CoreModel`` built from the same seed and profile. It is
driven only by its own ports, so core 1 behaves exactly as core 0 does, S
cycles later, unless a fault is injected. A program is a function of the
seed and the program counter. Data flows through 31 registers and a scratch
area, loads fold their data into a register, and stores take their data from
registers, so a corrupted word changes later stores.

The model issues at most one operation per cycle and blocks on loads. It
first writes every TCM word of its footprint with full strobes, so that its
results do not depend on what the TCM held before, and takes no interrupt
until this is done. It then runs the operations of its profile, flushes its
stores, reads the footprint back through the TCM port and stays idle. The
footprint is the lowest 512 TCM words and the 64 interrupt words, unless
``--footprint`` or the test sets another size (section 4.4). Its lowest
256 words form the hot set.

The model follows the core integration contract. It halts at an operation
boundary after its accepted transactions complete. A request still waiting
for its address handshake stays presented through the halt. Sequential
system stores are gathered into bursts of up to 16 beats. A gathered burst
and up to four bursts not yet accepted are part of the architectural state,
so they are saved and issued again after a restore. A load waits until no
older write to an overlapping address is gathered, queued or unacknowledged.
Interrupts are taken on a rising line at an operation boundary, and the
handler writes a constant to one TCM word per line, so its memory effect
does not depend on when it runs. The harness raises two lines at fixed
fractions of the ideal run and holds them, so that every recovery restarts
with them high.

Each line has a taken flag in the saved state. While ``o_cN_irq_hold`` is
low the flags follow the core integration contract at each boundary. In
every cycle with the hold high and the core out of reset, the model enters
no handler and sets no flag, and clears the flag of every line it sees low.
The clear also reaches restore words taken in earlier cycles, so flags
loaded from the restore stream are cleared from the cycle after their word.

The debug request is taken as an interrupt of its own kind, as the core
integration contract requires. It has its own taken flag, it wins over every
interrupt line at a boundary, and its handler writes two words after the
interrupt words (TCM words 4,160 and 4,161), each as an ordinary compared
TCM store. The words hold the number of earlier debug handler runs, so a
handler that runs twice leaves a different TCM image. The taken flag, the handler step and the count of debug
handlers are kept in state word 60, so they are saved and restored with the
rest of the state. Programs of the debug tests include the two words in their
footprint and read-back, and other programs are unchanged.

With ``--core-backpressure P`` the model drops RREADY, BREADY and its restore
ready together in a fraction P of its cycles. The choice comes from a
generator that is seeded at the core's reset release and advanced once per
cycle of the core, and never from the harness cycle count. Core 1 therefore
makes the same choices as core 0, S cycles later, and a beat that the block
counts as taken while the core's ready is low changes the run.

The architectural state is the 256-word save stream, laid out as shown in
the table below.

.. list-table:: Program model state
   :header-rows: 1
   :widths: 20 80

   * - Words
     - Content
   * - 0 to 31
     - registers (register 0 reads as zero)
   * - 32
     - program counter
   * - 33 to 40
     - store pointer, interrupt lines seen, handler in progress, handler
       count, write ID sequence, progress of a multi-burst load
   * - 41 to 59
     - store gather buffer (header, strobes, 16 data words)
   * - 60
     - debug request taken flag, debug handler step and count
   * - 61 to 141
     - queue of four write bursts executed but not accepted
   * - 142 to 255
     - scratch words read and written by register operations

The profiles differ in their operation mix. The stall workload is the one
fixed by the interface specification: 30% loads, 15% stores, 1% device
accesses (two reads to one write), 54% register operations, 7/8 of loads and
stores to the TCM and 15/16 of those in a 2 KiB hot set. Directed profiles
add narrow, WRAP and FIXED bursts, loads of up to eight bursts in flight,
error accesses, non-idempotent accesses and a single AXI ID.

Two further options serve the commit-buffer tests. With sparse strobes,
every beat of a burst store keeps a seeded subset of its byte lanes, never
fewer than one. With narrow bursts, the narrow burst stores (1, 2 or 4 bytes
a beat) become INCR bursts of up to 16 beats, and half of the INCR burst
loads become narrow in the same way. Both start in the first word of a
128-byte block, so they never cross a 4 KiB boundary.

1.4 System models
-----------------

Both system ports are answered by one ``SystemSpace``, decoded as shown in
the table below.

.. list-table:: System address map of the testbench
   :header-rows: 1
   :widths: 30 20 50

   * - Base
     - Size
     - Target
   * - 0x00_8000_0000
     - 1 MiB
     - memory, seeded background, first read beat after 40 cycles
   * - 0x00_4000_0000
     - 4 KiB
     - device registers, read back as written, 20 cycles
   * - 0x00_5000_0000
     - 4 KiB
     - non-idempotent device, every beat counted, reads return the count
   * - 0x00_6000_0000
     - 4 KiB
     - SLVERR on every access
   * - any other
     -
     - DECERR

The subordinate accepts every channel with a set chance, returns B and R in
order per ID, may interleave IDs and may insert gaps between beats. A
response that it has presented stays until its handshake. On a block reset it
drops every outstanding transaction, as the interface specification asks of
the SoC.

The commit-buffer tests turn on four more options of the subordinate. Each
B and R burst can take an extra latency drawn up to a set number of cycles,
so that responses of different IDs return out of order. With interleaving,
the next R beat of a burst may instead come, with a chance of one half,
from any due burst that is the oldest of its ID. Memory writes can be made
to land at their B handshake, so a read accepted before it returns the old
data and the new bytes must come from the merge. The R bytes outside the
active lanes of a narrow beat can be filled with random values.

1.5 Reference model
-------------------

The reference model judges every transfer at the system side and every value
returned to a core. Its parts are listed in the table below.

.. list-table:: Reference model
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Function
   * - Release checker
     - Records every write burst and read that each core made, with the
       number of committed epochs at core 0's AW handshake. Each system
       write must match the next compared write in arrival order, must have
       been produced identically by both cores, and must belong to a
       committed epoch unless it lies in a non-idempotent region. Each
       system read must match the next read of both cores, apart from its
       ID, which must be a merge window (0 to 7) not in use by another
       outstanding read. At the end every committed write must have left
       exactly once.
   * - Ideal run
     - The same program on an ideal memory (``DirectRig``) gives the value of
       every load by program counter, the final system memory, device and
       TCM images and the non-idempotent access count.
   * - Checkpoint
     - Core 0's compared save stream becomes the checkpoint at each commit.
       Every restore must stream exactly that checkpoint back, and the
       empty checkpoint after reset at most one word.
   * - Register model
     - Reset values, writable bits, W1S and WO1 behaviour, both locks and
       every PSLVERR rule of the register map.
   * - Fault reactions
     - Expected ``o_irq``, ``o_nmi``, fail-stop and recovery from the status
       bits and FCU_REACT.
   * - Line checker
     - Interrupt, debug request and hold lines to both cores by the table of
       the interface specification, every cycle. Core 0 is checked in the
       same cycle and core 1 against core 0's lock-mode lines S cycles
       earlier, except in the first 64 cycles after a reset. The hold-off
       and the lock-mode source follow the rules given below this table.
   * - TCM image
     - Stored code word of every TCM word that a test touches. A core read
       that corrects a single-bit error raises TCM_CE and repairs the word,
       and an uncorrectable word gives the error flag and TCM_RD. The first
       write to a word in an epoch logs its raw code word, and a recovery
       writes the logged words back unchanged, newest first.
   * - Register copies
     - Flipped bits and parity of both copies of one field. Copies that
       differ with one failing parity are reloaded from the good copy and
       give REG_CE once. A difference with both parities good or both bad
       gives REG until the field is written or the block is reset.

Commits are counted on the sequencer's ``o_commit`` port and compared with
EPOCH_COUNT at the end of each test. The open epoch is discarded on the
sequencer's ``o_discard`` port.

The hold-off must be high from the discard cycle to the recovery's resume
pulse and low in the cycle after it. The harness marks a non-idempotent
address handshake on system port 0 as an access held in the replay slot
until the next commit. When the slot holds one at the discard, the hold-off
must instead stay high, across the close that the repeat starts, until core
0 repeats the address handshake of a non-idempotent access, and must be low
within 16 cycles of it. Once low it stays low until the next discard, and
a lock exit's commit ends it. The lock-mode source is taken from
CTRL.LOCK_SRC when SPLIT_REQ clears.

The line checker has no view of the mode register, so it follows the mode
changes from the ports. After SPLIT_REQ is set, a commit followed in the
next cycle by the clear row on core X starts the clear window, which must
last at least 5 cycles and ends at core 0's resume. A commit without the
clear row is taken as an ordinary close. During a lock entry either mode's
row is accepted on each core until core 0 resumes after the entry's
commit.

2. Checks
=========

Every test runs the checks in the table below. A check that fails prints its
cycle and the test ends with ``FAIL``.

.. list-table:: Checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - AXI4 protocol
     - On both core ports and both system ports: valid held with a stable
       payload until ready on all five channels, WLAST and RLAST on the beat
       that the length gives, no B before its burst completed, no response
       without a request, at most 16 beats.
   * - Streams
     - Save and restore streams: valid held with stable data until ready.
   * - APB4
     - PREADY high in the access phase of every access, PSLVERR and PRDATA as
       the register model gives.
   * - Reset
     - No ready or valid from the block, and cores held in reset, from the
       second cycle of a core-domain reset.
   * - Lock mode
     - System port 1 presents no valid. In split mode the release checks
       are off and start again from the lock-entry restore.
   * - Release
     - As in section 1.5.
   * - Load data
     - Every load of core 0, the TCM read-back included, returns the value of
       the ideal run.
   * - Write responses
     - OKAY for buffered writes, the device response for an unbuffered
       non-idempotent write.
   * - Images
     - System memory, device registers and the non-idempotent access count
       equal those of the ideal run.
   * - Fail-safe pins
     - Antiphase toggling while both fence copies are open (assertion), still
       toggling at the end of every clean run.
   * - Progress
     - A test fails when the reference core (core 0 unless the test names
       another) makes no progress for 20,000 cycles outside fail-stop.
   * - Lines
     - In the debug tests and in the recovery-point, mode-change,
       recover-at-commit and stress tests of ``tests_vmd.cpp`` and in
       ``post_irq_latency``, the line checker of section 1.5 every cycle.
   * - Commit-buffer ports
     - In the ``vcb_*`` tests, the port watcher described below.

The port watcher of ``tests_vcb.cpp`` follows every write of core 0 from
its address handshake to its system B, and checks the rules listed below
every cycle.

* In lock mode, core 0 is given its B responses in the arrival order of the
  write addresses over all IDs, the unbuffered write included, and its R
  bursts whole and in the arrival order of the read addresses.
* Core 0 is given no B or R valid while the sequencer holds it in reset.
* One epoch accepts at most 8 write bursts more than the burst mark and 128
  beats more than the beat mark, when the test sets the marks.
* System port 0 has at most 8 writes and 8 reads outstanding.
* No released burst is presented on system port 0 while an older burst
  under another ID that shares a byte with it waits for its B.

The order records start again at every discard, while core 0 is in reset
and in split mode. The watcher also counts reads over held and over
released writes, narrow bursts of several beats, system B responses out of
order across IDs, interleaved R beats, and the most bursts and beats in one
epoch and held at once. The counts are printed at the end of each test.

3. Fault Injection
==================

Faults are injected by the means listed in the table below.

.. list-table:: Injection means
   :header-rows: 1
   :widths: 30 70

   * - Fault
     - Means
   * - Output flip
     - One bit of one core's 372-bit output vector (``core_out_t`` order)
       is inverted in the value driven into the block for one cycle.
   * - State flip
     - One bit of one state word of one core's model is inverted.
   * - Comparator alarm
     - ``force`` on ``u_cmp.o_alarm[k]``, for one cycle or for good.
   * - Fence copy
     - ``force`` on ``u_fence.o_open[k]``.
   * - Sequencer reset release
     - ``force`` on ``u_rsq.u_seqK.o_core_rst_n`` from power-up.
   * - External alarm
     - A pair held at 00 or 11.
   * - Fault sources
     - The FCU_INJECT bit of the source.
   * - Checkpoint paths
     - ``force`` of data bits under a mask on core 0's save word behind the
       compare tap (``u_chan.staged_out``), on core 1's copy of it
       (``u_chan.copy_out``), or on the restore stream where it fans out to
       both cores (``u_chan.port_rest``), through ``tb_ckpt_force``.
   * - Checkpoint buffer
     - Data and check bits of one word of the active buffer inverted in the
       macro array, through ``tb_ckpt_flip``.
   * - Checkpoint store
     - An address bit of one buffer held on the address inputs of its
       macros (``tb_ckpt_address``), a check-bit generator of the save stage
       held at a value (``tb_ckpt_check``), or the next state of a register
       of the force-point table below forced to a new value for one clock
       edge (``tb_ckpt_deposit``) or held at a value (``tb_ckpt_hold``), all
       read back through ``tb_ckpt_peek``.
   * - Majority instance (3 cores)
     - ``force`` of one output bit of a TCM, system or comparator majority
       (``u_chan.g_tcm_vote.port_vote.tcm``, ``u_chan.g_tcm_vote.tcm_second``,
       ``u_chan.g_sys_vote.sys_first``, ``u_chan.g_sys_vote.sys_second``,
       ``u_cmp.g_triple.copy0_major``, ``u_cmp.g_triple.copy1_major_n``) to
       the inverse of the instance's majority, through ``tb_vote_force``.
   * - Comparator register (3 cores)
     - ``force`` of the vector register of core N in comparator copy k
       (``u_cmp.copy0_a_r``, ``u_cmp.copy0_b_r``,
       ``u_cmp.g_triple.copy0_c_r`` and the inverted ``copy1`` registers)
       to the register of core N + 1, through ``tb_cmp_stuck``.
   * - Core input
     - A value changed in what one core's model takes from the block, after
       the harness has sampled it.

Top-level tests of the checkpoint store's control may hold the nets and
registers in the table below with ``force``. Names are given from the
testbench top (``hwd_tb_top``). The registers of the checkpoint store,
the staged save word and its check copy load only from their next state
(``_nxt``). A stuck flop is modelled by holding the next state at the
stuck value, and an upset by forcing it to the new value for exactly one
clock edge and releasing it. The register takes the value at that edge,
one cycle later than a write of the flop itself, so a skip or a flip is
applied to the next state as read in the cycle of the write. The two word
counts of a copy share one next-state net, which is forced whole with the
other buffer's count unchanged. Verilator can force a next-state net but
not a flop assigned with non-blocking assignments, so these tests also run
in the coverage build.

.. list-table:: Checkpoint store force points
   :header-rows: 1
   :widths: 50 50

   * - Name
     - Fault
   * - ``u_dut.u_ckpt.g_buffer[b].address``
     - address of buffer b's RAM (8 bits), stuck bit
   * - ``u_dut.u_ckpt.cap_count_nxt``, ``u_dut.u_ckpt.cap_count_r``
     - capture count that addresses the RAM, skipped or stuck
   * - ``u_dut.u_ckpt.cap_index_nxt``, ``u_dut.u_ckpt.cap_index_r``
     - capture index folded into the check bits
   * - ``u_dut.u_ckpt.issue_count_nxt``, ``u_dut.u_ckpt.issue_count_r``
     - restore count that addresses the RAM
   * - ``u_dut.u_ckpt.rest_index_nxt``, ``u_dut.u_ckpt.rest_index_r``
     - restore index folded into the decode
   * - ``u_dut.u_ckpt.active_nxt``, ``u_dut.u_ckpt.active_copy_nxt``
       (registers ``active_r``, ``active_copy_r``)
     - active-buffer select, copy 0 (selects the RAM) and copy 1 (folded
       into the code)
   * - ``u_dut.u_ckpt.captured_nxt``, ``u_dut.u_ckpt.captured_copy_nxt``
       (registers ``captured_r``, ``captured_copy_r``)
     - captured flag, copy 0 and copy 1
   * - ``u_dut.u_ckpt.words_nxt``, ``u_dut.u_ckpt.words_copy_nxt``
       (registers ``words_r``, ``words_copy_r``)
     - word counts of both buffers (``[buffer]``), copy 0 and copy 1
   * - ``u_dut.u_chan.u_stage.save_own_check``
     - check bits formed from the staged word (core 0's copy in lock mode)
   * - ``u_dut.u_chan.u_stage.save_copy_check``
     - check bits formed from the check copy (core 1's copy in lock mode)
   * - ``u_dut.u_chan.u_stage.s1_save_data_nxt``
       (register ``s1_save_data_r``)
     - staged save word, first copy
   * - ``u_dut.u_chan.u_stage.s1_save_copy_nxt``
       (register ``s1_save_copy_r``)
     - save word of the check copy, second copy
   * - ``u_dut.u_chan.u_stage.s1_save_last_r``,
       ``u_dut.u_chan.u_stage.s1_save_last_copy_r``
     - last flag of the staged word and of the check copy
   * - ``u_dut.u_chan.entry_save``
     - source core's save word as selected for the check copy during a
       lock entry, ahead of ``s1_save_copy_r``

The assertions of the design state fault-free behaviour, and several of them
watch the nets that the campaign forces. They are switched off from the
cycle in which a net is first forced. The harness checks and the protocol
monitors stay on.

4. Test Plan
============

The top-level tests are listed in ``dv/tests/cases/top.list`` and the
other ``top_*.list`` files, and summarized in the table below. The harness
option ``--test`` selects the test.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Covers
   * - ``model_selftest``
     - Program, memory and device models without the design: a run with
       latency, backpressure, halts, saves, resets and restores gives the
       same loads and images as the ideal run.
   * - ``smoke``
     - Fault-free lockstep at skews 0 to 3.
   * - ``random``
     - Bursts of every type, narrow accesses, eight reads in flight, core
       and system backpressure, SLVERR and DECERR (SYS_WERR expected).
       ``core_bp_s0`` and ``core_bp_s2`` add core backpressure on R, B and
       the restore stream at skews 0 and 2.
   * - ``split_backpressure``
     - Both cores in split mode to the end of a system-memory program with
       random backpressure on both system ports (more than 3,000 beats on
       each). The loads of each core and the images of both ports are
       compared with the reference run, then lock mode is entered again
       from core 0 and the run is finished as a lockstep run.
   * - ``reset_core``
     - Core-domain reset alone in mid-traffic, APB access in the first cycle
       after it, restart of the program.
   * - ``reset_ref``
     - Reference-domain reset alone in mid-traffic, PSLVERR during it,
       REF_RST and ``o_irq``, configuration reloaded.
   * - ``ref_reset_clkmon``
     - Reference-domain reset of 16 or 20 reference cycles in mid-traffic
       with the clock monitor enabled at its defaults
       (``dv/tests/cases/top_ports_ref.list``). CLKMON_COUNT and FCU_STATUS
       are read in the first cycle after the reset and every 64 cycles for
       three windows. Every window count must be 4,249 to 4,251, the
       default window at the harness's clocks, REF_RST must be the only
       source, and the program must end with the images of the ideal run.
   * - ``core_reset_alarm``
     - Watchdog or clock-monitor alarm with reaction log, then a core-domain
       reset of 16 to 40 cycles that starts 7 cycles after a reference edge.
       For 300 reference cycles after it FCU_STATUS must read 0, STATUS.FAILSTOP
       must stay clear and ``o_irq``, ``o_nmi`` and fail-stop must stay low.
       The program then runs to its end with no source raised.
   * - ``mark_zero``
     - CBUF_HW.BURSTS, CBUF_HW.BEATS or UNDO_HW written with 0 while the
       cores make system and TCM stores. The program must end with the
       images of the ideal run by cycle 12 times the ideal run's cycles plus
       10,000, as it does at a mark of 1.
   * - ``regs``
     - Reset values, read and write patterns, W1S, RO, unmapped and partial
       strobe PSLVERR, both locks, WO1.
   * - ``cmp_transient``
     - Campaign: a transient on a comparator output, recovered.
   * - ``transient``, ``state_flip``
     - An output flip and a state flip, recovered with fault-free images.
   * - ``repeated``
     - Campaign: four transients, fail-stop on the fourth count.
   * - ``rsq_stuck``
     - Campaign: one sequencer copy's reset release stuck at power-up.
   * - ``fence_stuck_open``
     - Campaign: a fence copy stuck open, found by the next self-test.
   * - ``cmp_stuck_equal``
     - Campaign: a comparator alarm stuck at equal, found by the next
       self-test.
   * - ``ext_alarm``
     - Campaign: an external alarm pair stuck at 00 and at 11.
   * - ``fcu_inject``
     - Every source injected through FCU_INJECT with its default reaction.
       A log, interrupt or NMI source is cleared by W1C before the next,
       without a reset.
   * - ``ckpt_mismatch``
     - Mismatch in the save stream during a checkpoint capture.
   * - ``recovery_mismatch``
     - Second mismatch during the restore of a recovery.
   * - ``overlap``
     - Reads overlapping part of held writes under other IDs.
   * - ``ni_full``
     - Non-idempotent access while the commit buffer is at high water.
   * - ``ckpt_double``
     - Uncorrectable checkpoint word (CKPT_UE injected), fail-stop.
   * - ``ckpt_capture_data``, ``ckpt_capture_copy``, ``ckpt_restore_shared``,
       ``ckpt_buffer_single``, ``ckpt_buffer_double``
     - One data bit held inverted on a checkpoint path through a whole
       capture or restore, or flipped in the active buffer, and then a
       recovery (``dv/tests/cases/top_ckpt.list``). The test keeps its own
       copy of the committed checkpoint and checks every restore word that
       either core takes. On a capture path the close must not commit,
       CKPT_CAP must be raised and a rollback must follow. Any other fault
       must raise CKPT_CE or CKPT_UE. A wrong word is accepted only when
       fail-stop follows its handshake within 16 cycles and CKPT_UE is set.
       A run without fail-stop must end with the images of the fault-free
       run, and one on the restore path or with a single flip must raise
       CKPT_CE.
   * - ``ckpt_address_entry``, ``ckpt_address_rollback``
     - An address bit of the buffer given by ``--source`` held at a seeded
       value from the start of a lock entry (from core 0 or core 1), or from
       a recovery, until fail-stop. The entry's capture is clean and must
       commit, and the restore must end in fail-stop with CKPT_UE.
   * - ``ckpt_count``
     - The capture count held for three cycles or advanced by one in the
       middle of a close (``capture:stuck``, ``capture:skip``), followed by a
       recovery, or the restore count treated the same way during a
       recovery (``restore:*``). Fail-stop with CKPT_UE or CKPT_CTL must
       follow.
   * - ``ckpt_control``
     - Copy 0 of the active select inverted (``active_flip``) or held through
       a close (``active_stuck``), the captured flag held through a close
       (``captured_stuck``), and one bit of the active buffer's word count
       inverted (``words_flip``), each followed by a recovery. CKPT_CTL and
       fail-stop must come before the recovery can resume the cores.
   * - ``ckpt_check_close``
     - One check-bit generator of the save stage held at a constant through
       a software close. The close must not commit, CKPT_CAP alone must be
       raised, RECOVERY_COUNT must rise by one, the older buffer must stay
       active, and the loads, the TCM read-back and the system images must
       equal the fault-free run.
   * - ``ckpt_check_entry_flip``, ``ckpt_check_entry_stuck``
     - A generator inverted for one word of a lock entry's capture, or held
       at a constant through the entry. One fault must raise CKPT_CAP, save
       the source core twice, commit once and end with the fault-free
       images. Two must end in fail-stop with nothing committed.
   * - ``ckpt_ue_reaction``
     - Two data bits of one word of the active buffer inverted, with
       CKPT_UE under the reaction code given by ``--filter``, then a
       recovery. Every code must end in fail-stop.
   * - ``ckpt_staged_entry``
     - The staged save word (``data``) or its check copy (``copy``) held with
       one bit inverted from the first save word of a lock entry. Both
       captures must fail, and the entry must end in fail-stop with nothing
       committed.
   * - ``dr01`` to ``dr21``
     - The design-review cases visible at the top (section 4.1).
   * - ``epoch_timer``, ``epoch_cbuf``, ``epoch_undo``, ``epoch_sw``, ``epoch_ni``
     - An epoch close of each cause, counted in CLOSE_COUNT.
   * - ``stall``
     - Stall target on the stall workload.
   * - ``fence``
     - Fence latency at one skew, injections inside and outside self-test
       windows.
   * - ``recovery_time``
     - Recovery time with a full undo log and a full checkpoint.
   * - ``clkmon``
     - Clock monitor enabled, CLKMON_COUNT checked at the nominal period,
       then the period of ``--ref-period``. A fast core (25,000 ps) must end
       in the default fail-stop, a slow core (16,000 ps) in the interrupt
       set in FCU_REACT, and a period inside the window (21,000 ps) in no
       fault and a finished program.
   * - ``ref_stop``
     - Reference clock stopped in mid-traffic, REF_STOP and fail-stop no
       earlier than 64 core cycles after its last edge and within 128
       cycles of the stop.
   * - ``wdt_early``, ``wdt_late``, ``wdt_missing``, ``wdt_key``
     - Watchdog with a window of 200 to 800 reference cycles and one good
       kick. A kick a quarter of the minimum after it (NMI by default), no
       kick until the window has run out (fail-stop set in FCU_REACT,
       checked within 12 reference cycles of the expected cycle), no kick
       after the enable (interrupt set in FCU_REACT), and a wrong key.
   * - ``reset_block``, ``reset_core_first``, ``reset_ref_first``
     - Each reset alone in mid-traffic, with an APB access started in the
       first cycle after it ends. After a core-domain reset a TCM request is
       also presented in that cycle (at skew 0), and the first TCM transfer
       must come at least 2,048 cycles after the reset. The core-domain
       reset must disarm the watchdog and raise no REF_RST. The reference
       reset must leave the core domain running, raise REF_RST and reload
       the configuration.
   * - ``rollback_held_burst``
     - A gathered store burst held at its address handshake while a close
       at a low burst mark halts the cores, the commit, then a flip right
       after the resume. The restored cores must present the burst again,
       and the images must equal the ideal run.
   * - ``release_overlap``
     - Stores to a 2 KiB span with rotating IDs and write responses after
       120 cycles. No released burst may be presented while an older burst
       of another ID that shares a byte with it waits for its B.
   * - ``debug_mid``, ``debug_close``, ``debug_recovery``, ``debug_split``
     - Debug requests in mid-traffic (core 1's own line raised first and
       ignored in lock mode), during an epoch close, during a recovery, and
       on each core alone in split mode. Each handler runs exactly once, and
       the images equal the ideal run. The split case also expects one
       lock-exit clear window on the lines.
   * - ``held_debug_recovery``, ``held_irq_recovery``
     - ``i_c0_dbg_req_in`` (or interrupt line 5 of core 0) raised and held.
       After its handler has run and the next epoch has committed with the
       flag set, one core 1 output bit is flipped. Handler counts of both
       cores and the images must equal the fault-free run, with exactly one
       recovery.
   * - ``mode_change_flags``
     - ``i_c0_dbg_req_in`` served in lock mode and held, then
       ``i_c1_dbg_req_in`` raised in lock mode and held. After the lock exit
       core 1 runs its handler once and core 0 not again. After a lock
       entry from core 1 neither core runs it, a fall and rise of
       ``i_c0_dbg_req_in`` is ignored, and a fall and rise of
       ``i_c1_dbg_req_in`` runs it once on both cores. Interrupt line 9 of
       core 1 is then taken by both cores and line 5 of core 0 by neither.
   * - ``tcm_next_cycle``
     - At each skew, a TCM write followed in the next cycle by a read or a
       partial write of the same word, on words that differ in each address
       bit, then a random mix on four words. Every read at both cores must
       return the writes accepted before it, merged by their strobes. Core 0
       may see ready low only within S + 2 cycles of its own write (the bank
       slots of a lock-mode write), for single cycles while scrubbing is on,
       or while a close or a self-test holds it.
   * - ``tcm_bank``
     - In split mode both cores present a TCM access in the same cycle, to
       addresses that differ in one bit, and core 1 one cycle after a write
       of core 0. In every cycle with two requests one must be served, unless
       core 0 is within two cycles of its own write, and each core must read
       its own half's data. Addresses stay below word 8,192, the size of a
       half. The refusals are printed per address bit.
   * - ``scrub_write``
     - Scrubbing on, every TCM word written downwards in full and the
       lowest 2,048 upwards with partial strobes, with up to one idle cycle
       between the writes, then read back. Every word must hold the last
       data written, and no fault may be raised.
   * - ``apb_update``
     - Counters read back to back while epochs of 400 cycles close.
       EPOCH_COUNT must lie between the commits seen before and after the
       read, and STALL_CYCLES must never rise faster than the clock. An
       external alarm is then swept over 25 offsets around a W1C of its
       status bit, and each alarm must either stay set or have raised
       ``o_irq`` before the clear.
   * - ``close_collide``
     - Idle cores, CLOSE_REQ written so that the software close would start
       from 6 cycles before to 6 cycles after a timer close. Every commit
       must be counted under at least one cause, and EPOCH_COUNT must equal
       the commits.
   * - ``read_released``
     - Stores and loads on 512 bytes of system memory, epochs of 600 cycles
       and write responses after 120 cycles, so that loads overlap released
       bursts still owed their B. Every load must return the ideal run's
       data, and at least one must overlap a burst whose last beat has not
       yet been sent.
   * - ``mode_requests``
     - CLOSE_REQ written while the exit to split mode is under way, then
       SELFTEST_REQ in split mode and a lock entry from core 0. The exit must
       commit once with no software close counted, no self-test may start
       within 200 cycles of the request, and the lock entry must run one.
   * - ``fence_stuck_closed``, ``select_stuck``, ``inject_stuck``
     - Campaign: one fence copy held closed, one reaction-select bit of the
       fault unit held, and one injection gate held. Each must end in
       fail-stop through the self-test, with no write leaving after it.
   * - ``tcm_data_stuck_full``, ``tcm_data_stuck_partial``,
       ``tcm_check_stuck_full``, ``tcm_check_stuck_partial``
     - Campaign: a bit held stuck in the TCM write data path (core 0's copy)
       or in the check-bit path (core 1's copy), with full and partial
       stores. TCM_UE must be raised and recovered, the release checker must
       stay clean, and the loads, TCM read-back and system images must equal
       the ideal run.
   * - ``tcm_store_count``
     - Four flipped TCM stores of core 1's write data in separate epochs.
       The fault count must step 1, 2, 3 and end in fail-stop at the fourth,
       and TCM_UE must never be raised.
   * - ``recover_in_selftest``
     - An external pair configured to recover raised so that its request
       lands in steps 4 and 12 of a periodic self-test. Each gives one
       recovery, no self-test failure, and fail-safe pins stopped until the
       sequencer reopens the fence.
   * - ``split_sweep``
     - A reaction-select bit held in split mode with a 20,000-cycle
       self-test period. The sweep, which runs in every mode, must end in
       fail-stop.
   * - ``copy_stuck``
     - The select copy line of source 5 in the register block held at its
       configured value from start-up. Only the walk part of the sweep can
       find it, and it must give fail-stop within one self-test period with
       no status bit of its own.
   * - ``walk_failstop``
     - An external pair configured to fail-stop raised with no sweep running
       and, on a second block, about 110 cycles after a sweep is started by
       a SELFTEST_PERIOD of 0, which lands in the walk part. Fail-stop must
       follow the pair after the same number of cycles in both runs.
   * - ``vcb_mix`` (``top.vcb.mix_*``)
     - Stores and loads under eight IDs on a 2 KiB span, with narrow
       multi-beat, INCR, WRAP and FIXED bursts and sparse strobes, against
       a system with all four options of section 1.4 and backpressure.
       Loads and images must equal the ideal run, the port watcher must
       find nothing, and the run must show reads over held and over released writes, narrow bursts of
       several beats both ways and, except with one ID, a system B out of
       order across IDs. The variants add a 700-cycle epoch timer
       (``short``), SLVERR and DECERR accesses with SYS_WERR as the only
       source (``err``), a single ID (``single``) and core backpressure
       (``core_bp``).
   * - ``vcb_high_water`` (``top.vcb.high_water_*``)
     - Burst stores against write responses 150 cycles late and an epoch
       timer of 400,000, so that closes come from the commit buffer.
       Short bursts reach the burst mark, 16-beat bursts the beat mark
       (``beats``), and ``low`` sets CBUF_HW to 12 bursts and 100 beats.
       CLOSE_COUNT 1 must be nonzero, the watcher checks the marks, and the
       images must equal the ideal run.
   * - ``vcb_ni_mix`` (``top.vcb.ni_mix*``)
     - The mix of ``vcb_mix`` with accesses to the non-idempotent device in
       region 0. CLOSE_COUNT 4 must reach the number of device accesses of
       the ideal run. With ``--errors`` the SLVERR target is region 1 as
       well, so unbuffered writes under the IDs of buffered ones answer
       with SLVERR, and SYS_WERR is the only source allowed.
   * - ``vcb_rollback`` (``top.vcb.rollback_*``)
     - One core 1 output bit flipped outside a self-test window while the
       open epoch holds six bursts (``open``), while three released writes
       wait for their B on port 0 (``release``), after a non-idempotent
       access has been answered (``replay``) or while it is still
       outstanding at the device (``ni_live``). RECOVERY_COUNT must be 1,
       with no fail-stop and no source beside CMP0 and CMP1, and loads and
       images must equal the ideal run.
   * - ``vcb_split`` (``top.vcb.split_in_flight*``)
     - Two lock exits requested while the open epoch holds at least four
       bursts, each followed by a lock entry from core 0 with split traffic
       in flight. When the cores resume in split mode every committed write
       must have left and been acknowledged on port 0, and the images must
       equal the ideal run at the end.
   * - ``vmd_regmap``
     - Reset values and unmapped holes, reads and writes with address bits
       1:0 set, every partial strobe, RO and unmapped writes, every
       configuration field at all ones and all zeros, reaction codes, every
       injection bit at once with every reaction at log, W1C of a bit whose
       source is still injected, FCU_FIRST, SELFTEST_REQ, both locks and
       their clear by a core-domain reset. Every access is checked against
       the register model.
   * - ``vmd_react_levels``
     - Every one of the 64 sources injected alone under log, interrupt and
       NMI. FCU_STATUS must hold only its bit, FCU_FIRST its number, and
       ``o_irq`` and ``o_nmi`` must follow the reaction, also when it is
       changed while the bit is set.
       A second source raised, and the first bit then cleared, must leave
       FCU_FIRST unchanged. No recovery and no fail-stop may occur.
   * - ``vmd_react_failstop``
     - Fail-stop codes 4 to 7, each on a source picked by the seed. Each
       must give fail-stop within 40 cycles with ``o_nmi``, stopped pins,
       cores held in reset, STATUS.FAILSTOP and only its status bit, and no
       system address valid 200 cycles later.
   * - ``vmd_react_recover``
     - Four sources set to recover (an external pair, an unused source 22
       to 31, a source 0 to 21 and a comparator) and injected in turn. Each
       must give one recovery with only its status bit, RECOVERY_COUNT and
       FAULT_COUNT one higher, and no ``o_irq`` or ``o_nmi``, and the images
       must equal the ideal run.
   * - ``vmd_fault_count``
     - FAIL_COUNT 1 to 4 and CLEAR_EPOCHS 2 to 4 from the seed. After one
       recovery the count must hold through CLEAR_EPOCHS - 1 software
       closes and read 0 after the next, and recoveries in a row must end in fail-stop at the
       limit with FAULT_COUNT showing it. Each commit must flip
       STATUS.ACTIVE_CKPT and step EPOCH_COUNT, and each recovery must keep
       ACTIVE_CKPT and step SELFTEST_COUNT.
   * - ``vmd_recover_point``
     - A second recover request during a checkpoint capture
       (``capture``), while a recovery holds the cores in reset (``reset``),
       during its restore (``restore``), during its self-test (``rtest``) or
       after its resume (``again``). The first two must give one recovery
       and the others two, as counted in RECOVERY_COUNT and FAULT_COUNT,
       with no SELFTEST source, and the images must equal the ideal run.
   * - ``vmd_split``
     - Lock and split round trips on a system-memory program. ``trips``
       and ``core1`` make two round trips (the second entry from core 1 in
       ``core1``) with no fault and no recovery. A recover request after
       the halt of a lock exit (``exit_recover``), after its commit
       (``exit_release``) or before the commit of a lock entry
       (``entry_recover``) must give fail-stop with RECOVERY_COUNT
       unchanged. After the commit of a lock entry (``after_entry``) it
       must give one recovery, and STATUS.MODE must not read split mode 3
       or more cycles after core 1's hold line has risen.
   * - ``vmd_recover_commit``
     - Three software closes, each with a recover request 0 to S + 7 cycles
       after core 0's last save word, so that it meets the compare of the
       last words, the commit or the resume. Each must give one recovery
       and no fail-stop, and the images must equal the ideal run.
   * - ``vmd_skew_change``
     - SKEW written twice during the run. The measured skew must not change
       until the next recovery and must then equal the new value, and the
       images must equal the ideal run.
   * - ``vmd_undo_full``
     - UNDO_HW at 1023 and TCM-heavy stores, so that the undo log fills and
       holds the writes. The log must never pass 512 entries, a recovery
       with 510 or more entries must succeed with no undo-log close, and
       the images must equal the ideal run.
   * - ``vmd_stress``
     - Epoch timer, self-test period, CBUF_HW and UNDO_HW drawn low from
       the seed, and four recover requests at random cycles. Each must
       recover, RECOVERY_COUNT must be 4 and the images must equal the
       ideal run.
   * - ``vmd_wdt_limits``
     - A watchdog window of 300 to 700 reference cycles. Writes to
       WDT_KICK while disarmed raise nothing, kicks 12 reference cycles
       inside either limit raise nothing, and a kick 12 cycles before the
       minimum and no kick until 12 cycles past the maximum raise WDT. With
       WDT_WINDOW_MIN at 0 an early kick is accepted.
   * - ``vmd_clkmon_limits``
     - CLKMON_COUNT over a 100-cycle window must be within 2 of the
       nominal count c. Limits of c - 2 to c + 2 must raise nothing, and
       limits that exclude c (c - 2 to c - 2, c + 3 to c + 8, c - 8 to
       c - 3) must raise CLKMON and no other source. ``o_irq`` must be low
       once the monitor is disabled and the status cleared.
   * - ``cbuf_aw_fault_failstop``, ``cbuf_aw_fault_recover``
     - ID bit 0 of the first single-beat buffered write address after cycle
       1,500 inverted ahead of the descriptor and its encoder. CBUF_UE must
       be raised, and no B under the wrong ID may reach a core. With the
       default reaction the run must end in fail-stop without a recovery,
       and with CBUF_UE set to recover the images must equal the ideal run.
   * - ``merge_distance``
     - Reads of the words of a held write, 0 to 8 cycles after its last W
       beat, for full, empty, single-byte and alternating strobes, with
       INCR, FIXED, narrow and WRAP bursts meeting the write exactly or in
       part, at skews 0 to 3. Every byte is checked against the merge model.
   * - ``merge_ids``
     - Four held writes to one word under different IDs and a read placed
       between them. The newest write whose last beat came before the read
       must win.
   * - ``merge_error``
     - Held writes in the SLVERR region and at an unmapped address, and
       reads answered OKAY, SLVERR and DECERR beat by beat. Held bytes must
       replace the system's bytes, and each beat must keep the system's
       response.
   * - ``merge_close``
     - A software close 0 to 16 cycles after the last W beat of a held
       write, with the system answering writes after 80 cycles.
   * - ``merge_random``
     - Seeded mixes of overlapping reads and writes with backpressure on R
       and B, latency jitter, interleaved R, random closes, error beats and
       core backpressure.
   * - ``merge_bypass``
     - Several beats into one word merged while another read returns, with
       RREADY dropped in four patterns, aimed at the merge's 2- and 3-cycle
       bypasses.
   * - ``merge_latency``
     - Latency from AR to the last R of a read over 0 to 16 held bursts,
       and R at one beat per cycle. The figures are in section 5.3.
   * - ``tcm_map``
     - Placement of each TCM word in its bank and macros, and zero data
       with the check bits of its own address in every unwritten word.
   * - ``tcm_read_ce``, ``tcm_rmw_ce``
     - A single-bit error in data or check bits read by a core or merged by
       a partial store. The data must be corrected, TCM_CE raised, the read
       word written back with the scrubber off, the merged word stored with
       clean check bits, and no recovery may start.
   * - ``tcm_read_ue``
     - A double-bit error read by both cores. Both must get the error flag,
       TCM_RD must start exactly one recovery, and the word must stay bad
       until a full store.
   * - ``tcm_scrub_ue``, ``tcm_scrub_collide``
     - A double-bit error found by the scrubber (TCM_UE, one recovery), a
       fault limit of 2 reached on the next pass, and partial stores timed
       around the scrub read and write-back of 12 words.
   * - ``tcm_merge_ue``, ``tcm_undo``
     - A double-bit error merged by a partial store, with and without an
       undo entry for the word, and single and double errors in the word
       that an undo entry restores.
   * - ``tcm_stick_decoder``, ``tcm_stick_pending``, ``tcm_stick_scrub``
     - Listed in ``dv/tests/cases/top_tcm.list``. A bit of either decoder
       output or of the pending-write register held during two byte stores
       to one word, or of either decoder output in scrub reads. A decoder
       bit must raise TCM_UE, start one recovery and leave the committed
       word, and a pending-write bit must raise TCM_CE and leave both stores
       in a clean word.
   * - ``tcm_request``
     - Core 0's write enable (both ways), one strobe or one address bit
       held wrong inside the controller for one access. TCM_REQ must start
       one recovery, and no free TCM word may change.
   * - ``tcm_read_repair``, ``tcm_repair_recovery``
     - Four words with one flipped bit each, loaded back to back with the
       scrubber off, must read right, raise TCM_CE and be repaired in the
       array. A load of a flipped word written in the open epoch, followed
       at once by a recovery, must leave the committed word.
       that an undo entry restores. The replay must restore the old code
       word unchanged and raise nothing for it.
   * - ``undo_raw``
     - Full stores over 40 committed words, clean or with single or double
       errors in data or check bits, then a recovery. The whole free TCM
       image must equal the old raw code words, with CMP0 alone raised.
   * - ``undo_scrub``
     - 96 words stored in the open epoch take a single-bit error, and a
       recovery starts once the scrubber has written back the first of them.
       The final TCM image must equal the fault-free run's.
   * - ``undo_entry``
     - 16 entries, one of which takes one flipped bit (anywhere in its 94
       bits) or two, then a recovery. One flip must be corrected with TCM_CE
       and every word restored. Two must give UNDO_UE and fail-stop, with
       that entry's word left at the stored data and every other restored.
   * - ``tcm_compare_stuck``
     - The TCM check-bit compare of bank 5 held at agree from a self-test
       window on. The next self-test must fail with SELFTEST alone and end
       in fail-stop.
   * - ``src_levels``
     - Every one of the 64 sources injected through FCU_INJECT under the
       log, interrupt and NMI codes while a lockstep program runs. Each must
       set its FCU_STATUS bit and FCU_FIRST, drive ``o_irq`` or ``o_nmi`` as
       its code gives, clear on W1C and leave the pins toggling, and the
       program must end with the reference image and no recovery.
   * - ``src_recover``
     - 16 sources per row under recover. Each must give one recovery with
       the discard, both cores in reset, the fence closed, the pins stopped,
       the hold lines, a restore and a resume, RECOVERY_COUNT one higher and
       FAULT_COUNT as the fault-count model gives. The program must then end
       with the reference image.
   * - ``src_failstop``
     - Every source under each fail-stop code (4 to 7), and under recover at
       the fault limit, during a lock exit, in split mode and during a lock
       entry, where recover must end in fail-stop. Each must give ``o_nmi``,
       stopped pins, cores held, the fence closed, STATUS.FAILSTOP, no
       recovery counted and no new AW or AR on either system port, also
       after the injection is released and the status cleared. Under the
       codes and at the limit, a quarter of the sources are injected in a
       running program and the rest during the TCM initialization
       (section 4.4).
   * - ``src_window``, ``src_stop_selftest``
     - A recover request and a fail-stop inside the comparator self-test
       window. Neither may set SELFTEST, CMP0 or CMP1.
   * - ``reg_copy_failstop``, ``reg_copy_sweep``
     - One bit of one field of either register copy held inverted. REG must
       raise fail-stop with NMI within a few cycles, and under the interrupt
       reaction every field of both copies is walked.
   * - ``post_model``
     - The TCM image and the register copy model without the design, on
       hand-worked cases: merge, replay, a corrected read that repairs its
       word, a raw uncorrectable entry, and one, two and parity flips of the
       copies.
   * - ``post_read_ce``
     - With the scrubber off, one data bit (``check``: one check bit) of a
       committed word is flipped and the cores read it. Both cores must get
       the corrected data without the error flag, TCM_CE must be set with no
       recovery, and the array word must equal the TCM image, which holds the
       repaired word. A second read must raise nothing.
   * - ``post_writeback_recover``
     - A word committed with A is stored with B, one bit of B is flipped and
       a core read corrects it, so its write-back is queued. A flip of core
       1's AXI write data 0 to 7 cycles after core 1's copy of the read
       starts a recovery each time. The replay must leave A in the array, as the TCM
       image gives, with TCM_CE set, also 200 cycles after the next commit.
       ``scrub`` keeps the scrubber running.
   * - ``post_undo_raw``
     - A full store over a word with a double-bit error, then a recovery from
       an injected CMP0. The replay must restore the raw uncorrectable code
       word with no source beside CMP0 and no fail-stop. The next core read
       must give the error flag and TCM_RD and a second recovery, and a
       committed full store must repair the word.
   * - ``post_reg_flip``
     - One seeded bit of skew, epoch timer, a region limit, a reaction code
       and an injection bit of an unused source, and a watchdog window, with
       LOCK.CFG and LOCK.FCU set or clear, flipped through ``tb_reg_flip``. A
       flip of copy 0, then of copy 1, must each give REG_CE once and nothing
       after a clear. A data and a parity flip in one copy must give REG
       again after every clear, until a write of the field where the lock
       allows one and until the block reset.
   * - ``post_ready_payload``
     - A program with device, non-idempotent and burst accesses, with random
       AW, W and AR payloads on both cores while each valid is low (core 1's
       S cycles after core 0's). In every cycle the block is evaluated again
       with four other random payloads on both cores, and no AWREADY, WREADY
       or ARREADY of either core may change, and no AW or AR to a
       non-idempotent region may be taken in the first cycle of its valid.
       The run must present both non-idempotent and plain addresses with a
       valid and end with the reference image.
   * - ``post_irq_latency``
     - A recovery started by a core 1 output flip, with an interrupt raised
       10 cycles after the discard and held. The cycles from the discard to
       the fall of core 0's hold line are printed and must be within the
       bound of the interface specification (section 5.7), and core 0 must
       enter the handler after the fall and within 4,000 cycles of it.
       ``ni`` starts the recovery after a non-idempotent access was sent, so
       the re-executed epoch repeats it from the replay slot.
   * - ``ports_rearm``
     - Core 0's interrupt line 11 (``--filter irq``) or debug request
       (``debug``) is served and a software close commits its taken flag.
       The line falls until both cores have cleared the flag and rises
       again, and once core 0 has taken it a core 1 output flip rolls back
       to that checkpoint. Each core must see the line low, out of reset
       with its hold high, in at least one cycle, core 0 must serve the
       request again within 6,000 cycles of the resume, and the run must
       end with both cores' counts (2) and the images of the reference run.
       The lines are checked every cycle (``dv/tests/cases/top_ports_chan.list``).
   * - ``ports_alarm_glitch``
     - Three external alarm pairs chosen by the seed, the third with the
       fail-stop reaction. Each pair switches between its code words, then
       is driven 00 and 11 for exactly one core cycle, which must give no
       status bit, no ``o_irq``, no fail-stop and toggling pins. Two and
       three cycles must set the status bit and give the reaction.
   * - ``split_failstop_w``
     - Split mode, core N (``--source``) writing 16-beat bursts with a W beat
       in every cycle. System port N holds WREADY low on beat k of a burst,
       so the port takes beat k+1 behind it, and source 24 with the
       fail-stop reaction is injected. WREADY rises 20 cycles into
       fail-stop. Beat k must leave unchanged, every later beat with zero
       strobes and WLAST at the burst length, and no AW or AR valid may rise
       (``dv/tests/cases/top_ports_split.list``).
   * - ``split_failstop_ar``, ``split_failstop_aw``
     - The same with ARREADY or AWREADY held and a second request taken
       behind the presented one. Only the presented AR may take a
       handshake. Both AWs must leave, and each burst must complete with
       zero strobes on every beat but the one presented at fail-stop.
   * - ``split_failstop_responses``
     - Split mode with BREADY and RREADY of both cores held low until a
       response waits at core 0, then CBUF_UE (fail-stop). No B or R valid
       may be shown to a core while its ``o_cN_rst_n`` is low.
   * - ``failstop_hold_w``
     - Split mode, core N (``--source``) writing one 16-beat burst, and
       system port N holding WREADY low from beat k on. The other core's
       copy of the burst has completed, so its port is idle. Source 24 with
       the fail-stop reaction is injected, and WREADY rises 20 cycles into
       fail-stop. Beat k must stay presented and leave with its strobes,
       every later beat with zero strobes, and the idle port must present
       no valid (``dv/tests/cases/top_failstop_hold.list``).
   * - ``failstop_hold_ar``, ``failstop_hold_aw``
     - The same with two reads or two writes against a held ARREADY or
       AWREADY, the second taken behind the presented one. The presented
       AR must be the only AR handshake and ARVALID must stay low after it.
       Both AWs must leave in order, and every W beat after the first
       fail-stop cycle but one presented then must have zero strobes.
       ``w`` also holds WREADY once a seeded number of beats has left.
   * - ``failstop_ports``
     - Four rounds per seed in lock or split mode (``--filter``), each from
       a block reset, with random stalls on every system channel and late B
       and R beats. Fail-stop comes from a random source and code, mostly
       while a W, AW or AR is stalled or a burst is owed beats. From the
       first cycle of ``o_nmi`` a monitor of both ports checks section 5.8
       of the interface specification: no AW or AR valid rises, only
       addresses presented then or held behind them in split mode leave,
       every burst ends at its length, only the presented W beat keeps its
       strobes, the ports are empty within 208 cycles of the readies
       rising, and the cores see no B or R valid in reset
       (``dv/tests/cases/top_failstop_ports.list``).
   * - ``failstop_reset_split``, ``failstop_reset_lock``
     - Fail-stop with W beats held at both ports (split) or with released
       and non-idempotent writes held (lock, ``ni``), then a core-domain
       reset while a port still presents a W beat. Every port valid and
       ready must be low in the first reset cycle, and a write and a read
       issued in the first cycle after the start-up must leave with their
       own strobes and data. A later split-mode write on each port must
       keep its strobes (``dv/tests/cases/top_failstop_reset.list``).
   * - ``failstop_ref_reset``
     - A reference-domain reset alone during fail-stop, in lock or split
       mode. It must raise REF_RST only, fail-stop must stay until the
       core-domain reset that follows, and the held bursts must drain with
       zero strobes.

The checkpoint store tests of ``tests_ckpt_faults.cpp`` follow the
capture core's save stream into the buffer model of ``ckpt_model.h`` and
check every restore word that either core takes against the active buffer.
A wrong word must be followed by fail-stop within 16 cycles of its
handshake, the core that took it must not be resumed and must make no
access, and no AW or AR valid may rise on a system port after fail-stop.
The tests that write or hold a register act on its next state, so they run
in the coverage build as well.

4.1 Design-review cases
-----------------------

The design-review cases map to top-level tests as shown in the table below.
Cases that only a unit testbench or the stuck-at fault simulation can reach
are named with the run that covers them.

.. list-table:: Design-review coverage at the top
   :header-rows: 1
   :widths: 12 30 58

   * - Case
     - Test
     - Scenario
   * - DR-01
     - ``dr01``
     - Stores, partial stores and loads to four TCM words back to back,
       scrubbing on.
   * - DR-02
     - ``dr02``
     - Mismatch while a write address is stalled at system backpressure of
       80%, with self-tests; protocol monitors on the system port.
   * - DR-03
     - ``dr03``
     - One AXI ID, unbuffered writes to an error device followed by
       buffered writes; every B response checked.
   * - DR-04
     - ``top.dr.dr04_reads_overlap``, ``top.dr.dr04_reads_single_id``
     - Up to eight reads in flight over held writes, under mixed IDs and,
       in its own row, under a single ID.
   * - DR-05
     - ``dr05``
     - TCM stores to 4,000 words, slow memory, mismatch during capture.
   * - DR-06
     - commit-buffer unit testbench
     - Bit flips inside the beat store are not reachable from the top.
   * - DR-07
     - ``dr07``
     - Mismatch on a beat of a non-idempotent write, access count checked.
   * - DR-08
     - ``dr08``
     - Two transients on a program that increments eight TCM counters.
   * - DR-09
     - ``dr09``
     - Lock to split mode with stores gathered before the exit, back to lock
       mode from core 0, and a transient during the lock-entry restore.
       Core 1's split-mode traffic goes to its own memory model, and the
       TCM read reactions are set to log because core 1 reads a TCM half
       that it never wrote.
   * - DR-10
     - ``dr10``
     - Reference-domain reset, then the configured watchdog window runs
       out.
   * - DR-11
     - ``stall``
     - Stall with per-cause close counts.
   * - DR-12, DR-13
     - stuck-at fault simulation
     - Coverage of the comparator and fault-unit trees.
   * - DR-14
     - ``dr14``, ``fence_stuck_open``
     - Pins toggle through self-tests, a stuck-open gate fails the self-test.
   * - DR-15
     - ``fence``
     - Injections inside self-test windows reported in their own row.
   * - DR-18
     - ``dr18``
     - One-cycle flip of core 0's RREADY inside a self-test window while a
       system R beat is presented on port 0 (or, after 60 windows without
       one, while a read is owed). No fault, no recovery, and images and
       loads equal to the fault-free run.
   * - DR-19
     - ``dr19``
     - TCM_UE set to recover through FCU_REACT before LOCK.FCU, then
       injected through FCU_INJECT in split mode. Fail-stop with
       ``o_nmi`` and stopped pins is expected, and RECOVERY_COUNT must not
       change.
   * - DR-21
     - ``dr21``
     - Split mode after the TCM initialization, with one interrupt line
       raised on each core alone, then lock entry from core 1. The harness
       keeps an image of each TCM half from the writes seen at the cores,
       and every later read of a fully written word must return core 1's
       split-mode data. At least one read must tell the halves apart.
   * - DR-22
     - ``held_debug_recovery``, ``held_irq_recovery``
     - A debug request, or an interrupt line, held high across a commit and
       a transient is served once, as in the fault-free run.
   * - DR-30
     - ``mode_change_flags``
     - Lock exit with core 1's own line high since lock mode, then lock
       entry from core 1 with that line still high. The lines of the lock
       source drive lock mode.
   * - TR-02
     - ``ckpt_capture_data``, ``ckpt_capture_copy``, ``ckpt_restore_shared``
     - A data bit held inverted on core 0's or core 1's capture path behind
       the compare tap, or on the restore path shared by both cores, is
       reported, and no core takes a wrong restore word unless fail-stop
       follows.
   * - CK-01 to CK-05
     - ``ckpt_address_*``, ``ckpt_count``, ``ckpt_control``,
       ``ckpt_check_*``, ``ckpt_ue_reaction``, ``ckpt_staged_entry``
     - Single faults of the checkpoint store's addressing, control and
       check bits (``dv/tests/cases/top_ckpt.list``).

4.2 Unit tests of the descriptor check
--------------------------------------

The unit tests are listed in ``dv/tests/cases/unit_*.list``. The commit
buffer tests of a descriptor that goes bad before its early B are given in
the table below. Each runs three cases. Under recover the discard must drop
the waiting B. Under log the B must leave as SLVERR under the right ID at
least 32 cycles after CBUF_UE, followed by the B of a younger write, and the
burst must be released without reaching memory. Under fail-stop neither B
may leave.

.. list-table:: Descriptor check unit tests
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Covers
   * - ``unit.cbuf.desc_aw_fault``
     - Core 0's AW forced ahead of the branch to storage and encoder, on ID
       bit 0 under recover and fail-stop and on address bit 20 under log.
       CBUF_UE must be raised within 4 cycles.
   * - ``unit.cbuf.desc_attr_double_b``
     - A double error in the stored attribute word before the B pointer
       reaches it, on ID bits 0 and 1 under recover and fail-stop and on
       cache bits 0 and 1 under log. CBUF_UE must be raised within 4
       cycles.

4.3 Tests of the triple-core build
----------------------------------

The 3-core tests run on a second harness, built from the same sources with
``CORES`` set to 3, and are listed in ``dv/tests/cases/top3.list`` with the
kind ``top3``. ``make test`` builds every harness of section 8, and the
2-core lists run on the 2-core builds unchanged. The harness reads the core
count from the testbench, drives core 2 from a third program model and
checks every cycle that the TCM requests, the TCM responses, the resets and
the halt requests of cores 1 and 2 equal those of core 0 until a fault is
injected. Expected images come from the fault-free reference run, and
expected counts, masks and actions from the 3-core reference model
(``dv/model/tmr_model.*``).

With three cores the harness records each transfer that the cores make
with the bitwise majority of their three values, because that is what the
block may admit. The reference checkpoint is formed from the save stream of
a core that the sequencer neither masks nor holds in reset, so a forward
recovery is checked against the state of the two remaining cores. Restore
words are checked on the first core that is not retired. The testbench
gives the harness the mask and the held cores from the channel's ports
``i_mask`` and ``i_core_hold``.

A forward recovery is measured from the first cycle in which the driven
outputs of two cores out of reset differ to the cycle in which the resume
reaches the cores. Its bound is 1,500 cycles plus the wait, taken as the
cycles by which the halt exceeded its own 17. The fence is counted as
closed when either open bit is low. The self-test closes both copies for
single cycles to test them and the REOPEN state opens them again, so the
tests of a minority accept a closed fence in the self-test window and in
REOPEN and fail on any other closed cycle, on any cycle without a toggle
of the fail-safe pins and on any discard. The tests are given in the table
below.

.. list-table:: Triple-core tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Covers
   * - ``tmr3_smoke``
     - Fault-free run of three cores, once without and once with core and
       system backpressure. The images must equal the reference run, the
       pins must toggle, RESYNC_COUNT must read 0 and each core must leave
       reset exactly once.
   * - ``tmr3_transient``
     - A one-cycle flip in the core given by ``--source`` on ``axi.ar[20]``,
       ``tcm.wdata[0]`` or ``save.data[17]``, or on a seeded state word
       (``--filter``), outside a self-test window. The forward recovery must
       keep to its bound, with the fence, pin and discard checks above.
       RESYNC_COUNT, CORE_STATUS and the MINOR bit must equal the model's,
       RECOVERY_COUNT must read 0, CMP0 and CMP1 must stay clear, and the
       images must equal the reference run.
   * - ``tmr3_double``
     - ``axi.ar[20]`` in one core and ``axi.ar[21]`` in the next flipped in
       one cycle. The fence must close within 3 cycles, counted as in the
       2-core fence campaign at the admission gate, no forward
       recovery may start, and the rollback must end in the reference
       images without fail-stop.
   * - ``tmr3_forward_step``
     - A flip of ``axi.ar[20]`` in core ``--source`` and a second transient
       in the next core during step ``--filter`` of the forward recovery
       (1 to 11 of interface section 11.4). Step 1 is a flip one cycle
       after the first, steps 2 to 11 start at the sequencer states of the
       path, and step 4 flips a state word, which shows in the capture,
       because outputs are not compared in the self-test window. The
       rollback must follow the commit of the forward recovery from step 7
       on and precede it before. RECOVERY_COUNT, RESYNC_COUNT, CORE_STATUS
       (mask cleared, count kept) and the fault count must equal the model's,
       and the restored words and images must equal the checkpoint that the
       harness expects.
   * - ``tmr3_permanent``
     - TCM write data bit 0 of core ``--source`` stuck at 1. The core must
       be retired at the fourth minority, with CORE_STATUS and
       RESYNC_COUNT from the model, RETIRE bit, interrupt and core reset
       held. Flips in one core of the remaining pair must then roll back
       three times and end in fail-stop at the fourth. The retired core may
       be given no B, R or restore valid.
   * - ``tmr3_vote_force``
     - One bit of the majority instance given by ``--source`` held
       inverted for 400 cycles through ``tb_vote_force``. The bit is seed %
       8 of the instance's vector, or for the system instances write
       address bit 5 (``--filter aw_addr``) or write data bit 3 (``--filter
       w_data``), whose force starts when core 0 presents a write address
       or a write beat. A fault source must be raised, and unless the block is in
       fail-stop the program runs to its end and the images must equal the
       reference run. Assertions are off while the bit is held, because the
       block's own check of the voted request fires on the force.
   * - ``tmr3_cmp_stuck``
     - The vector register of core N in comparator copy k held equal to that
       of core N + 1 (``--source`` 3k + N), through ``tb_cmp_stuck``. The
       next self-test must raise SELFTEST, with no comparator or minority
       source before it. With ``--filter minority`` a flip in core N comes
       first, which the copies name differently. The admission must close
       within 3 cycles, CMP0 or CMP1 must be raised and no forward recovery
       may start.
   * - ``tmr3_selftest_window``
     - SELFTEST_PERIOD set to 256 after start-up. Over eight fault-free
       self-tests SELFTEST_COUNT must rise once per window, and CORE_STATUS,
       RESYNC_COUNT, RECOVERY_COUNT, the fault status and the fault count
       must stay 0, so that no test verdict reaches the sequencer. Then each
       core in turn has one output bit flipped in the last uncompared step
       of a periodic self-test (step 33 of interface section 11.3), which
       must leave no mask and no status, and in the first compared step of
       the next one (step 34). The second flip must mask that core alone
       within 5 cycles, and the forward recovery must start after the
       window and end with CORE_STATUS, RESYNC_COUNT and the fault status of
       the model. In every cycle each window must last 38 cycles, the fence
       may close only in the window and REOPEN, the pins must toggle and the
       interrupt and NMI must stay low. Each core must leave reset once at
       start-up and once per forward recovery, and the images must equal
       the reference run. Step 0 is the first cycle of the comparator's
       test-busy probe, and a flip in step k is driven in that cycle. The
       bit is ``axi.ar[20]``, or ``axi.aw[30]`` or ``save.data[17]`` while
       the valid of each channel before it is high, so that no presented
       payload changes before its ready.
   * - ``tmr3_tcm_decoder``
     - Core ``--source`` (0, 1 or 2) takes a TCM read with two data bits
       inverted and the error flag set, as its own decoder gives an
       uncorrectable word. Such reads are repeated 200 cycles apart, at most
       eight times, until the core's outputs differ. The forward recovery
       checks of ``tmr3_transient`` apply, and TCM_RD must stay clear. The
       load data and write responses at the end are checked on the next
       core, because the load that took the word is not run again by the
       forward recovery.
   * - ``tmr3_capture_minority``
     - Corner case: a flip of ``save.data[17]`` in one core during the
       capture of a software close. The close must go on as the close of the
       forward recovery, with its software count, and the checks of
       ``tmr3_transient`` apply.
   * - ``tmr3_recovery_second``
     - Corner case: a no-majority rollback, and a flip of ``rest_ready`` in
       the third core during its restore. RECOVERY_COUNT and the fault count
       must read 2, as the model gives, with no forward recovery and the
       reference images.
   * - ``overlap``, ``ni_full``, ``ckpt_double``
     - Corner cases: the 2-core tests of section 4 (read overlapping part of
       a held write under another ID, non-idempotent access with the buffer
       full, double-bit error in the checkpoint store) run on three cores.
   * - ``tmr3_split``
     - Lock exit, 2,000 or more cycles of split mode and lock entry from
       core ``--source``. Core 2 must be in reset with halt requested in
       every split-mode cycle, the three cores must run together after the
       entry, and no fault, recovery or forward recovery may occur. From
       core 0 the images must equal the reference run. From core 1 the
       program continues from core 1's split-mode state against port 0's
       memory, so the run must end without fail-stop.
   * - ``tmr3_stall``
     - The stall workload of ``stall`` at the default timer on three cores.
       STALL_CYCLES and the stall seen at core 0 are printed and must each
       be at most 3% of cycles.
   * - ``tmr3_regs``
     - CONFIG reads 3, SKEW reads 0 and ignores a write, CORE_STATUS and
       RESYNC_COUNT read 0 after a fault-free start.
   * - ``tmr3_reset_path``
     - A software close, and ``i_rst_n`` asserted in a cycle in which the
       save request and the reset release of all three cores are high. In
       that same cycle the readies, valids, interrupt and debug lines, halt,
       resume, save request, save ready, restore valid, TCM error and reset
       release of every core must be low (interface sections 3.4 and 11.1).
   * - ``tmr3_lines``
     - An interrupt and a debug request raised on the lock-mode source
       after a fault-free start. For 1,500 cycles the interrupt, debug
       request and hold lines of cores 1 and 2 must equal core 0's in every
       cycle (interface section 11.1), and a raised line must reach core 0.
   * - ``tmr3_decoder_flag``
     - The error output of core 1's own TCM decoder in the channel held
       high through ``tb_chan_force`` for the two cycles after a TCM read
       that the cores take, with assertions off. TCM_RD must be clear 300
       cycles later (interface section 11.8).
   * - ``tmr3_copy_ready``
     - The B ready of port copy ``--source`` (1 or 2) held low through
       ``tb_chan_force``, as the vote of the three copies reads it, with
       assertions off. The program must run to its end with the reference
       images and RESYNC_COUNT 0, and core 0 must take B responses during
       the hold (triple-core architecture, section 9.7).
   * - ``ports_handshake3``
     - Core ``--source`` alone drives one handshake differently for one
       cycle: RREADY high on a last R beat or BREADY high on a B that the
       other cores leave waiting, or ARVALID or AWVALID low in a cycle with
       the ready given. The change is made after the block's outputs of
       the cycle are evaluated, and the core model keeps its own outputs.
       The core must be masked alone with no rollback, MINOR of that core
       must be set without CMP0 or CMP1, RESYNC_COUNT must read 1 and the
       run must end with the reference images
       (``dv/tests/cases/top_ports_chan.list``).
   * - ``ports_retired_modes``
     - Core 1's AR address bit 36 stuck at 1 with FAULT_POLICY.FAIL_COUNT 2,
       so one forward recovery and then the retirement of core 1. A lock
       exit must reach split mode with core 1 in reset and system port 1
       idle, and a lock entry with CTRL.LOCK_SRC 1 must restore cores 0 and
       2 from core 0 and resume them. The run must end with the reference
       images, no rollback and core 1 in reset throughout.
   * - ``retire_split_axi``
     - Core ``--source`` (0 or 1) retired by ARADDR bit 36 inverted on every
       AR, with FAULT_POLICY.FAIL_COUNT 2 and CLEAR_EPOCHS 255, and then a
       lock exit. From t0, 200 cycles after the other core resumes in split
       mode, the retired core holds AWVALID, WVALID and ARVALID high for 800
       cycles, with a one-beat write of WSTRB 0xFF to system memory. Its
       system port must present no AW, W or AR valid, the memory behind that
       port must not change, and the core must stay in reset with no B, R or
       restore valid. The retired core's TCM half must not change, and the
       running core's half only in the words that it writes. A lock entry
       with CTRL.LOCK_SRC naming the retired or the running core
       (``--filter``) must restore the running core and core 2 from the
       running core. The two must then run together, and the run must end
       with the reference images, no rollback, RESYNC_COUNT 1 and the core
       still retired. With core 0 retired the program has no TCM
       operations, because core 1's half holds none of its words in split
       mode. Core 1 then writes and reads eight words of its half in split
       mode, words 5 and 6 among them, in place of the program, and after
       the lock entry the pair must read them back at the same addresses.
   * - ``retire_split_tcm``
     - As ``retire_split_axi``, with a stuck TCM write of word 5 for 400
       cycles and then a stuck read of word 6, which holds one bad data bit,
       with CTRL.SCRUB_EN clear. TCM_CE must stay clear, and the retired
       core may take no TCM ready for its requests.
   * - ``retire_split_random``
     - As ``retire_split_axi``, with the permanent fault drawn from the seed
       (ARADDR, AWADDR, a WDATA bit or, with core 1 retired, a TCM write data
       bit). From t0 to the end of the run each channel of the retired core
       (AW, W, BREADY, AR, RREADY, TCM, coprocessor, save stream, halted and
       restore ready) is idle, stuck at a random payload or random in every
       cycle, chosen again every 32 to 255 cycles. The checks of both tests
       above and the coprocessor port checks of the harness apply
       (``dv/tests/cases/top3_retire_split.list``).

The sequencer unit testbench (``dv/unit/rsq``, ``unit_rsq.list``) runs one
sequencer block with ``CORES`` set to 3. Its test ``retire_copy`` counts
two forward recoveries of core 2 and then gives the third minority to one
sequencer copy alone, once for each copy. The core must be held
(``o_core_hold``) and set aside (``o_mask``), RETIRE2 must be raised, and
the copy compare must raise RSQ within 4 cycles.

The full list ran on the 3-core RTL before the last merge of the 3-core
branch (the per-core input lines, the registered TCM second majority and
the control compare of the system majorities were not yet in it). There the
forward recoveries of the transient tests ended 344 to 682 cycles after the
first mismatching output, against the bound of 1,500 cycles plus the wait.
The 645 cycles of an output flip outside a close matched the budget of
section 9.6 of the triple-core architecture. With the 38-cycle self-test
of the present RTL, ``transient_axi_c0`` and ``transient_state_c1`` took
678 and 667 cycles in the clean-clone run of section 8.2. The longer runs include a
halt that waited up to 50 cycles for accepted transfers. In every run the
fence was closed only in the self-test windows and in REOPEN (one cycle
after each window in the run that printed them), and the fail-safe pins
toggled in every cycle. The stall workload gave STALL_CYCLES of 7,326 in
343,201 cycles (2.13%) and 2.13% seen at core 0. The results on the merged
RTL are given in section 9, and the failing tests are listed in the known
issues.

4.4 Program lengths
-------------------

Most top tests run the seeded program of section 1.3 to its end, and its
length sets their run time. Each run also pays a fixed part: the TCM
initialization of the block after reset (2,048 cycles), the footprint
writes before the first operation and the read-back after the last. With
the default footprint of 512 words the writes and the read-back are 1,152
TCM operations, against 4,224 with 2,048 words. The smaller footprint
ends a program about 5,500 cycles earlier (the median over the tests of
section 8.3 that print their end cycle in both runs), and every test of
those runs that keeps 2,048 words ended in the same cycle as before.

A test whose purpose is met in a shorter program sets ``--cycles`` in its
list row, and the table below gives what each such test needs and the
length that its rows run. The fence and recovery-time tests of section 6
keep the lengths that their targets define, ``stall`` and ``tmr3_stall`` run
the 60,000 operations of section 6, and tests not in the table keep their
defaults.

.. list-table:: Shortened programs
   :header-rows: 1
   :widths: 30 55 15

   * - Test
     - What the purpose needs
     - Operations
   * - ``smoke``
     - The footprint writes, both interrupt lines, several epoch closes
       and the read-back, at each skew.
     - 5,000
   * - ``random``
     - The burst, narrow, error and backpressure mix of the row over
       several epochs, and with ``--errors`` released error writes that
       raise SYS_WERR.
     - 4,000
   * - ``reset_core``, ``reset_ref``
     - The reset falls 2,000 to 5,000 cycles (``reset_ref`` 3,000) into
       the run, and the program runs on after it.
     - 3,500
   * - ``transient``, ``cmp_transient``, ``state_flip``, ``ckpt_mismatch``,
       ``recovery_mismatch``, ``dr08``, ``dr07``
     - Each flip falls while the program runs, 3,000 to 6,000 cycles after
       start-up (``dr08`` 1,500 to 3,000 cycles apart, ``dr07`` at the first
       non-idempotent write beat after 2,000 to 4,000 cycles). The rest of
       the program then checks the images after the recovery. The test
       fails when the program has ended before a flip.
     - 3,500 (``dr07`` 6,000)
   * - ``dr09``
     - The split request comes 6,000 to 12,000 cycles after start-up, split
       mode lasts 5,000 cycles, and the flip falls in the lock-entry
       restore. The test fails when the program has ended before the
       request.
     - 12,000
   * - ``dr02``, ``dr05``
     - The flip waits for a stalled system write (``dr02``) after 3,000 to
       6,000 cycles or for a checkpoint capture (``dr05``) after 2,000 to
       4,000 cycles, and the program must still run then. These programs
       go mostly to slow system memory.
     - 3,000, 4,000
   * - ``overlap``, ``dr04``, ``dr04_single_id``, ``dr03``, ``dr01``
     - Overlapping bursts, single-ID order, error and non-idempotent regions
       or back-to-back TCM stores over many epochs. Programs that go mostly
       to system memory take 13 to 20 cycles an operation.
     - 2,500 (``dr03`` 3,000, ``dr01`` 6,000)
   * - ``ni_full``
     - Non-idempotent and commit-buffer closes within the 30,000 cycles of
       its check.
     - 6,000
   * - ``epoch_timer``, ``epoch_cbuf``, ``epoch_undo``
     - The program still runs at the end of the 20,000 cycles in which the
       closes are counted. The test fails when it has ended.
     - 5,000, 2,000, 3,000
   * - ``epoch_sw``, ``epoch_ni``
     - Five software closes 1,500 cycles apart, and one close for every
       non-idempotent access of the program.
     - 5,000
   * - ``dr10``, ``dr14``, ``wdt_early``, ``wdt_missing``, ``wdt_key``,
       ``clkmon`` (slow and in window)
     - Fixed phases of 4,000 to 22,000 cycles, for which the program is
       background traffic.
     - 5,000
   * - ``dr18``
     - A self-test window with a system read in flight on port 0.
     - 10,000
   * - ``reset_block``, ``reset_core_first``, ``reset_ref_first``
     - One reset in mid-traffic with accesses in the first cycle after it,
       then the rest of the program.
     - 3,500
   * - ``debug_mid``, ``debug_close``, ``debug_recovery``, ``debug_split``
     - A debug request 1,500 to 7,000 cycles into the run, in traffic, in
       a close, in a recovery or in split mode. The split program goes to
       system memory alone at about 15 cycles an operation, and the test
       fails when it has ended before either core's handler.
     - 3,500 (``debug_split`` 2,000)
   * - ``tcm_data_stuck_*``, ``tcm_check_stuck_*``
     - A stuck bit from 800 to 1,200 cycles after start-up until its
       recovery, then the rest of the program.
     - 3,500
   * - ``held_debug_recovery``, ``held_irq_recovery``
     - A held request served, the next commit, and a rollback to it.
     - 3,500
   * - ``mode_change_flags``
     - The lock exit and the lock entry from core 1 with held lines end
       about 25,000 cycles into the run, and the program must still run
       then. The test fails when it has ended.
     - 3,500
   * - ``split_backpressure``
     - More than 3,000 beats on each system port in split mode (4,059 at
       4,000 operations).
     - 4,000
   * - ``cbuf_aw_fault_recover``
     - A faulty write address recovered before its B, then the rest of the
       program.
     - 3,500
   * - ``post_irq_latency``
     - A recovery at a sixth of the ideal run's cycles, after a
       non-idempotent access in the ``ni`` rows.
     - 4,000
   * - ``post_ready_payload``
     - Payload probes with non-idempotent and plain valids and a
       non-idempotent close.
     - 1,500
   * - ``ckpt_restore_shared``, ``ckpt_buffer_single``
     - A forced restore word or a flipped buffer word, the recovery and the
       rest of the program.
     - 3,500
   * - ``chan_ready``, ``chan_irq_recovery``, ``chan_irq_repeat``
     - Address handshakes with a region enabled, and a recovery 2,000 to
       6,000 cycles into the run.
     - 2,000 (``chan_irq_*`` 3,000)
   * - ``vcb_rollback``
     - The phase of the row, looked for from 1,500 to 3,000 cycles after
       start-up, in ``replay`` and ``ni_live`` at the next non-idempotent
       access. The test fails when the phase is not reached. The ``open``
       and ``release`` phases were reached 4,200 to 6,800 cycles after
       reset, while the non-idempotent phases need the longer program.
     - 1,200 (``open``, ``release`` 600)
   * - ``vcb_mix``
     - The mix of bursts, IDs, backpressure and error responses of the row,
       with reads over held writes, B out of order across IDs and
       interleaved R beats counted by the port watcher. Rows that set their
       own length keep it.
     - 1,200
   * - ``vcb_split``
     - Two lock exits with bursts held in the open epoch, which end within
       7,000 cycles of start-up, and lock entries with split traffic in
       flight. The second lock exit resumed near cycle 6,600.
     - 1,000
   * - ``vmd_recover_point``
     - A recover request at its point of a recovery or a close, 1,000 to
       3,000 cycles into the run, then 2,000 cycles and the rest of the
       program.
     - 3,000
   * - ``rollback_held_burst``
     - A close that halts core 0 with a gathered burst held, which came
       near cycle 11,000 in the runs of 10,000 operations, the flip after
       the resume and the burst presented again, then the rest of the
       program.
     - 4,000
   * - ``tmr3_smoke``, ``tmr3_transient``, ``tmr3_double``
     - A fault-free run of three cores, or a flip 3,000 to 4,000 cycles
       after start-up and its forward recovery or rollback.
     - 5,000
   * - ``tmr3_vote_force`` (instances 0, 1, 4 and 5)
     - The force from 2,000 cycles after start-up for 400 cycles, 2,000
       cycles more, and the rest of the program, in which every write made
       under the force is released and checked.
     - 2,500
   * - ``tmr3_recovery_second``
     - A recovery with its flip 2,000 to 3,000 cycles after start-up, then
       the rest of the program.
     - 3,000
   * - ``src_levels``
     - The walk of 192 injections, which took 12,961 cycles and ended near
       cycle 16,500. The test fails when the program has ended before it.
     - 6,000

Two tests reset the block less often than once per source. Under a
fail-stop code, ``src_failstop`` injects a source in a running program
only where the code and the source number add up to a multiple of 4, so
each source meets one such fail-stop over the four codes. At the count limit
every fourth source is injected in a running program. The other sources are
injected within eight cycles of the core-domain reset, while the TCM
initializes and the cores are held, and the next reset comes before the
initialization ends. Each source is still checked for its FCU_STATUS bit,
FCU_FIRST, ``o_nmi``, the stopped pins, STATUS.FAILSTOP and an unchanged
RECOVERY_COUNT, because the decode of the code and of the count is per
source. The held cores, the closed fence and the quiet system ports after
the stop are one path for every source, so they are checked in a running
program on 4 of the 16 sources of each row. ``fcu_inject`` clears a source
under the log, interrupt or NMI reaction by W1C, checks that FCU_STATUS,
FCU_FIRST.VALID, ``o_irq`` and ``o_nmi`` have fallen, and injects the next
source without a reset. It resets before the first source and after every
fail-stop or recovery.

The tests in the table below keep a footprint of 2,048 words. Their own
code sets it, except for ``top3.stall``, whose list row gives
``--footprint 2048``. The other program-based tests
run the default, except ``dr05``, which sets 4,000 words of its own.

.. list-table:: Tests that keep the footprint of 2,048 words
   :header-rows: 1
   :widths: 38 62

   * - Test
     - Why it needs the larger footprint
   * - ``stall``, ``fence``, ``tmr3_stall``
     - Targets of section 6, which keep the programs they were measured
       on. The stall workload sends one sixteenth of its TCM accesses to
       the words above the hot set.
   * - ``recovery_time``
     - The footprint writes fill the 512-entry undo log with distinct
       words in the second epoch. A 512-word footprint has only 96 of its
       576 writes left after the first close at 480 entries.
   * - ``model_selftest``
     - The state flips of its model runs fall at cycle 4,000, late in a
       3,000-operation program with 512 words, where 14 of the 16 sampled
       words no longer changed the run and the check failed.
   * - ``vmd_undo_full``
     - The log must reach 510 entries in one epoch, which a 512-word
       footprint gives only when almost every word is stored in it.
   * - ``tcm_map``, ``tcm_read_ce``, ``tcm_read_ue``, ``tcm_scrub_ue``,
       ``tcm_scrub_collide``, ``tcm_rmw_ce``, ``tcm_merge_ue``,
       ``tcm_undo``, ``undo_raw``, ``undo_scrub``, ``undo_entry``,
       ``tcm_compare_stuck``, ``tcm_stick_*``, ``tcm_request``,
       ``tcm_read_repair``, ``tcm_repair_recovery``, ``post_read_ce``,
       ``post_writeback_recover``, ``post_undo_raw``, ``tcm_next_cycle``,
       ``scrub_write``, ``tcm_bank``
     - TCM array, scrub, collision and bank tests, which drive the TCM
       ports after the program ends. Their words (the free words from
       word 0x1100 in most of them) and their bank and row placement were
       chosen against a program that has written words 0 to 2,047, which
       fill rows 0 to 511 of banks 0 to 3.

4.5 Coprocessor port
--------------------

Each core is connected through the block to a coprocessor of its own, as
section 12 of the interface specification gives. The program model drives
the core side of each port, and a coprocessor model per core answers on
the other side. The tests are listed in ``dv/tests/cases/top_cop.list``,
with the 3-core rows of kind ``top3`` in the same file.

The program model issues coprocessor operations only when a test sets
their share of the operation mix (``ProgramConfig::cop_pm``), so every
other test keeps its stimulus. An operation takes its operands from two
registers and uses tag n mod 8 for its n-th request. It waits while that
tag is still outstanding, so a tag is never reused and at most eight
requests are outstanding. A result is written into the state word of its
tag on its handshake, and that word is folded into a register when the tag
is used again. The fold falls at a fixed point of the program, so the
images do not depend on the latency or order of the results, while every
result still reaches them. A core halts only after every result it is owed
has had its handshake, and a request still waiting for its handshake stays
presented through the halt (section 4, item 11). Nine state words at the
top of the scratch area hold the issue count, the tag masks and the eight
result words, so they are saved and restored with the rest of the state.

The coprocessor model computes a fixed function of the operation code and
both operands, given in the table below. Every other code returns the
inverted first operand with the error flag set.

.. list-table:: Operations of the testbench coprocessor
   :header-rows: 1
   :widths: 20 80

   * - Code
     - Result
   * - 0x11
     - src_a + src_b
   * - 0x2a
     - low 64 bits of src_a × src_b
   * - 0xc4
     - src_a xor (src_b rotated left by src_a mod 64)
   * - 0x97
     - not src_a, error flag set (the code the program uses for errors)

The model takes a request with a seeded chance of its ready, answers it
after a seeded latency of 1 to N cycles, returns due results out of order
when a test enables it, and holds a presented result until the block takes
it. Its reset follows ``o_cpN_rst_n`` and restarts its seeded choices, and
every coprocessor takes the same seed, so the coprocessors of a lock-mode
pair behave alike S cycles apart, as the contract of section 12.4 requires.
It records every request and every result, and it fails the test when a
presented request is withdrawn or changed before its handshake outside a
reset. A test can make it silent until its next reset, or invert one bit
of the next result that it presents. The reference run of section 1.5
gives the core a coprocessor with a latency of one cycle.

The harness checks the ports in every cycle as listed below.

.. list-table:: Coprocessor checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Requests
     - Each request that coprocessor N takes is the next one that core N
       made, unchanged and in a later cycle than its handshake with the
       core.
   * - Results
     - Each result that core N takes is the next one that coprocessor N
       returned, unchanged and in a later cycle. It must equal the function
       of the request that the core made with that tag, and the tag must be
       outstanding.
   * - Loss
     - Requests and results in flight are dropped only when core N and its
       coprocessor are reset. At the end of a fault-free run each
       coprocessor's record equals the list of requests of its core, and
       nothing is left in flight.
   * - Resets
     - ``o_cpN_rst_n`` equals ``o_cN_rst_n``. No request is presented to a
       coprocessor in reset, and no result to a core in reset.
   * - Readies and payloads
     - No core gets a request ready while its halt request is high or
       while it is in reset. A payload whose valid is low is 0 on both
       sides. In the 2-core build every output of core 2's and coprocessor
       2's ports stays 0. Assertions in the testbench top hold each
       request to a coprocessor with a stable payload until its handshake.

The ports are connected to the design only when the top module has them.
The Makefile then sets ``HWD_TB_COP``, and the testbench top reports the
connection to the harness, which fails every test in the table below with
a design that lacks the ports. ``cop_model`` runs on the models alone.

.. list-table:: Coprocessor tests
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``top.cop.model``
     - The images of the program do not depend on the coprocessor latency,
       order and backpressure or on halts with save and restore. A flipped
       result word changes the images. A program without coprocessor
       operations makes no request. The checker finds a request passed in
       the cycle of its handshake, a changed and a lost request, a wrong and
       a stray result, and drops what a reset empties.
   * - ``top.cop.lock_s0``, ``top.cop.lock_s3``
     - Fault-free lock mode at skew 0 and 3 with request backpressure,
       result backpressure and results out of order. Images, loads, records
       and the checks of the table above, and at least one reordered
       result.
   * - ``top.cop.split``
     - Split mode after 800 cycles in lock mode, each core with its own
       coprocessor. Loads and both memories match the reference, no fault
       status, nothing left in flight.
   * - ``top.cop.req_flip_c0``, ``top.cop.req_flip_c1``
     - One bit of a request of core 0 or core 1 flipped (operands, tag,
       operation or valid). Admission must stop within S + 3 cycles of the
       flip, one recovery must follow, and the final images must equal
       those of the reference run. The flipped request still reaches the
       core's coprocessor, so a result that answers it is counted and not
       failed.
   * - ``top.cop.result_flip_cp0``, ``top.cop.result_flip_cp1``
     - One bit of the next result of coprocessor 0 or 1 flipped. The given
       vectors differ, so admission must stop within S + 3 cycles of the
       cycle in which the block presents the corrupted result to the core,
       and one recovery and the reference images must follow.
   * - ``top.cop.result_flip_wire``
     - One bit flipped after the block in a result on its way to core 1.
       The epoch timer is set to 2,000 cycles so that the save compare of
       the next close shows the difference at the latest. One recovery,
       reference images.
   * - ``top.cop.owed_recovery``
     - A recovery started while both coprocessors owe results with a
       latency of up to 200 cycles. Both coprocessors must be reset with
       their cores, the operations in flight are lost and none reaches a
       restored core, DRAIN is not raised, one recovery, reference images.
   * - ``top.cop.silent``
     - One coprocessor stops answering while results are owed. The other
       coprocessor's results differ from it, which must give one recovery
       and no DRAIN. The silent one answers again after its reset, and the
       run ends in the reference images.
   * - ``top.cop.halt``
     - Epoch closes requested while core 0 presents a request, until core 0
       has halted three times with a request waiting. That request must
       stay presented unchanged and be taken after the resume.
   * - ``top.cop.failstop``
     - Fail-stop (PORT_CHK injected) while a request waits at coprocessor
       0. Both coprocessors must be reset within 40 cycles and stay so for
       1,500 cycles, with nothing presented on either side.
   * - ``top.cop.mode_change``
     - Split entry requested with results owed, and lock entry with
       results owed by both coprocessors. No core may be reset for the lock
       entry while it is owed a result, and the final images equal the
       reference run.
   * - ``top.cop.reset``
     - Core-domain reset with results owed and a request at coprocessor 0.
       Both cores present a request in the first four cycles after the
       reset, which must get no ready and reach no coprocessor in the first
       24 cycles. The program then runs again from its start to the
       reference images.
   * - ``top3.cop.lock``
     - Fault-free lock mode with three cores and backpressure.
   * - ``top3.cop.minority``
     - One bit of one core's request flipped. A forward recovery alone
       (RESYNC_COUNT 1, RECOVERY_COUNT 0), pins toggling throughout, images
       as in the reference run.
   * - ``top3.cop.no_majority``
     - Two cores' copies of one request flipped in different bits. Admission
       stops within 3 cycles, one rollback (RECOVERY_COUNT 1, RESYNC_COUNT
       0), images as in the reference run.

Cover points of the port are formed from the ports alone in
``hwd_cover_cop`` and bound only when the design has the ports: eight
requests owed, requests lost in a core reset, a request waiting at a halt
request, request and result backpressure at coprocessor 0, a result
waiting at core 0, a request taken by coprocessor 1 and a request
presented with NMI high.

One point is left open by the specification, and no test decides it. A
core whose coprocessor never answers cannot halt (section 4, item 11), and
when both coprocessors of a lock-mode pair stop alike no compare shows it,
so an epoch close then waits without a bound that the specification gives.
``top.cop.silent`` therefore silences one coprocessor only. Section 12.2
stops the presentation of results during a self-test quiesce, which lets a
result valid to a core fall before its handshake, so the testbench does not
hold results to a core stable.

5. Coverage
===========

Line and branch coverage are counted by Verilator, because the simulator
counts none. ``make coverage`` builds the top harness with Verilator's
``--coverage-line --coverage-user``, ``--assert`` and the harness's other
options, and runs top tests on that build, each with its list seed and a
random initial state. It also builds the unit testbenches with
``verilator --binary --timing`` and the same coverage options, runs unit
rows of the lists on these builds and merges all databases with
``verilator_coverage``. A unit row with ``-G`` overrides gets a build of its
own, and a testbench is built only when one of its rows runs. The script is
``dv/scripts/coverage.py``,
and it writes the report, the merged database and an lcov file to
``build/coverage``.

Every test already runs in ``make test``, so ``make coverage`` runs only the
tests marked ``run`` in ``dv/coverage/selection.txt`` and every test that
the file does not list. ``make coverage COV_ALL=1`` runs every row of the
lists instead, and ``dv/scripts/rank_coverage.py`` then rewrites the
selection from the databases of that run. It picks the test that adds the
most points until every line, branch and cover point that the full run hit
is hit, and every point that it counted is counted, and then drops each
picked test whose points the others also give, the longest first. The
figures of the selection are therefore those of the full run on the commit
named in the file's header. The report gives the number of tests run and
marks its figures as those of the selection. A change of the RTL or of a
selected test can leave a point unhit, and the target then fails until the
ranking is made again.

A harness run can build several models in turn. Each model writes its own
database from a ``final`` block (``dv/coverage/hwd_cover_dump.sv``), so no
count is lost when the harness frees a model and builds the next.

5.1 Line and branch coverage
----------------------------

The figures are taken over the files of ``rtl/hwd_dcls.f``. The simulation
models of the SRAM macros and the testbench files are not counted. Counts
of one file are added over every instance, every model and every run. A
line is hit when a procedural block that contains it ran, and a branch is
hit when its arm was taken (both arms of every ``if``, every ``case`` item).
Verilator places no line point on a continuous assignment, so those lines
are not in the figures. Toggle and expression coverage are not measured.

``make coverage`` fails when the line or the branch figure of the total or
of any file is under 90%, when a cover point of section 5.2 was never hit,
when a build fails, when a test that is not a known issue fails, when the
database is empty or when a section of the report is missing. A missing
Verilator fails the target before anything is built.

Every exclusion is listed, with its reason, in
``dv/coverage/exclusions.txt``. An exclusion names a file and the text of
the line it drops, so it follows the line when the file is edited. The
report prints each exclusion with the number of points it removed.

When ``dv/coverage/skip.txt`` exists, the top tests named in it are left
out of the coverage run, and the report lists them. The file gives the
reason for each. Each of them needs a force that Verilator refuses, so the
coverage build leaves that force out. They still run in ``make test``.

The design's assertions run in the coverage builds as well, and a failed
one fails its test there. Verilator 5.052 takes the history of a name that
is declared inside a generate block (the antecedent of ``|=>``, ``$past``,
``$rose``, ``$fell``, ``$stable``) from another block that declares the same
name, so no assertion takes the history of such a name. Port signals indexed
by the loop variable, module-level vectors and hierarchical references are
sampled per instance, and are used in their place.

The tests of ``top3.list`` run on a Verilator build of the 3-core harness,
made with the same options and ``-GCORES=3`` but without the stuck-fault
force points, which no 3-core test uses, and are counted into the same
figures.

The unit testbenches run under Verilator's timing support. The commit
buffer testbench needed one change for it, because Verilator does not take a
function call in an event control. Its device address check is written
inline there.

5.2 Cover points in the design
------------------------------

The cover points of the test plan are ``cover property`` statements in
``dv/tb/hwd_cover.sv``, bound into ``hwd_dcls`` and ``hwd_cbuf_read``. They
are compiled into both harness builds and counted in the Verilator build.
They are read from the merged database, because Verilator counts them there
and its ``get_coverage()`` returns 0. They avoid ``or``, ``within`` and
goto repetition, which Verilator does not check in properties. The cover
points are listed in the table below.

.. list-table:: Cover points bound into the design
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Hit when
   * - ``g_close[c].c_close``
     - CLOSE_COUNT of cause c (timer, commit buffer, undo log, software,
       non-idempotent) rises
   * - ``g_react[r].c_react``
     - a status bit rises for a source whose reaction is r (log, interrupt,
       NMI, recover, fail-stop)
   * - ``c_irq_raised``, ``c_nmi_raised``
     - ``o_irq`` rises, ``o_nmi`` rises outside fail-stop
   * - ``g_skew[s].c_mismatch``
     - a comparator alarm starts at skew s
   * - ``g_skew[s].c_recovery``
     - a recovery starts (discard) at skew s
   * - ``g_skew[s].c_failstop``
     - fail-stop starts at skew s
   * - ``c_mismatch_in_capture``
     - a comparator alarm starts while a checkpoint is captured
   * - ``c_second_mismatch_in_restore``
     - a recover request arrives during the restore of a recovery
   * - ``c_selftest_run``, ``c_selftest_fail``
     - SELFTEST_COUNT rises, the sequencer enters the failed self-test state
   * - ``c_ni_at_high_water``
     - a non-idempotent access waits while the commit buffer is at high
       water
   * - ``c_lock_exit``, ``c_lock_entry_core0``, ``c_lock_entry_core1``
     - split mode is entered, lock mode is entered again from core 0 or
       from core 1
   * - ``c_fault_in_split``
     - fail-stop starts in split mode
   * - ``g_busy[n].c_windows_busy``
     - exactly n of the 8 merge windows of the read path are in use (n is
       0 to 8)
   * - ``c_cop_owed_full``
     - core 0 has 8 coprocessor requests without their result
   * - ``c_cop_lost_at_reset``
     - core 0 is put in reset with coprocessor requests owed
   * - ``c_cop_request_at_halt``
     - core 0 presents a coprocessor request without a ready while its halt
       is requested
   * - ``c_cop_request_backpressure``, ``c_cop_result_backpressure``
     - coprocessor 0 holds its request ready low against a presented
       request, or the block holds the result ready low against a result
   * - ``c_cop_core_result_wait``
     - core 0 holds its result ready low against a presented result
   * - ``c_cop_core1_request``
     - coprocessor 1 takes a request
   * - ``c_cop_owed_in_selftest``
     - the comparator self-test runs while core 0 has coprocessor requests
       owed
   * - ``c_cop_presented_at_nmi``
     - a request is presented to coprocessor 0 while the NMI is high

A request that arrives during the flush of a recovery joins that recovery
(section 9), so ``c_second_mismatch_in_restore`` counts only a request from
the restore on.

5.3 Scenario figures of the tests
---------------------------------

Each test also prints the figures that show its scenario was reached, and
the test fails when the figure is zero. They are listed in the table below.

.. list-table:: Scenario figures
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Observed as
   * - Close of each cause
     - CLOSE_COUNT c nonzero in the ``epoch_*`` tests
   * - Commit buffer at high water with a non-idempotent access
     - CLOSE_COUNT 1 and 4 nonzero in ``ni_full``
   * - Self-tests during a run
     - SELFTEST_COUNT rises by 3 or more in ``dr14``
   * - Halts with save and restore in the models
     - at least 3 per variant in ``model_selftest``
   * - Injection inside a self-test window
     - inside row of ``fence`` nonzero
   * - Save and restore through the whole state
     - state flips change the run in ``model_selftest``

5.4 Results
-----------

The figures below were measured by ``make coverage`` in a clean-clone run of
``.ci/run``, over 360 rows of the lists and every unit testbench built under
Verilator. The 15 rows of ``dv/coverage/skip.txt`` were left out, each for
the reason given there. Lines are 1,110 of 1,113 (99.7%) and branches 882 of
884 (99.8%), and all 42 cover points were hit. The files below 100% are
given in the table below. Which points they miss was not analysed.

.. list-table:: Files under 100%
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``hwd_cbuf_merge.sv``
     - 79 of 80
     - 70 of 70
   * - ``hwd_cmp.sv``
     - 33 of 35
     - 24 of 24
   * - ``hwd_chan.sv``
     - 24 of 24
     - 25 of 26
   * - ``hwd_wdt.sv``
     - 8 of 8
     - 19 of 20

``top.model.selftest`` builds no model of the design and writes no
database, and the report lists it. The harness build took 764 s and the
tests 1,097 s of test time, and the whole target 910 s of wall time.

The run was repeated outside CI after five unit tests rejoined and the top
runs moved into ``make test``. Over 365 rows, with the ten rows of
``dv/coverage/skip.txt`` left out, it gave the same figures and the same
files under 100%.

On the RTL and tests of commit ``54c1ba8``, with the coprocessor port,
``make coverage`` ran 624 of 624 tests of both builds and gave lines 1,381
of 1,382 (99.9%), branches 1,056 of 1,060 (99.6%) and 51 of 51 cover
points. Both coprocessor modules with points are at 100%.

6. Targets
==========

The fence latency is the number of cycles from the cycle in which the
flipped output is driven to the first cycle in which admission is closed
(``u_fence.o_admit`` of either copy low). It is printed beside the cycles to
``u_fence.o_open`` low and to the first fail-safe pin that stops toggling.
The target is S + 3 for every injection outside a self-test window. An
injection is inside a window when the comparator self-test is busy in the
cycle that its vector is registered by the comparators (t + S + 1 for core
0, t + 1 for core 1). Between injections the block is reset, so the
measurement does not depend on recovery.

The stall is measured on the stall workload at the default timer, over
60,000 operations (about 211,000 cycles in ``stall`` and 208,000 in
``tmr3_stall``, each with nine closes by the epoch timer and one by the
commit buffer). It is read from STALL_CYCLES and also counted at core 0,
as every cycle with halt requested, halted, ports quiesced or the
self-test busy. Both must be at most 3% of the cycles. The close count per
cause and the average cycles of one close, which is the cost of one
non-idempotent access, are printed beside it. Almost every epoch of the
workload ends at the timer with one close and holds about five self-test
windows, so the share is about the same in each. Ten epochs gave 2.14%
with two cores and 2.48% with three, where 100,000 operations gave 2.18%
and 2.50%.

The recovery time is measured by ``recovery_time`` at skews 1 and 3. The
footprint writes at the start of the program go to distinct TCM words. The
first epoch closes at the default UNDO_HW and leaves a checkpoint of 256
words. UNDO_HW is then set to 1023, above the 512 entries of the log, so the
second epoch fills the log and its next write is held instead of closing the
epoch. With the log full, bit 0 of core 1's TCM write data is flipped for
one cycle. The recovery time runs from the cycle of the flip to the cycle in
which the resume reaches core 1, S cycles after core 0. The drain is the
number of those cycles in which a read on system port 0 was still owed its
last beat. The undo entries are read from ``u_tcm.o_undo_count`` at the flip,
and the checkpoint words are counted on core 0's restore stream and checked
against STATUS.CKPT_WORDS. UNDO_HW is then set back to 480 and the program
runs to its end, so the images are checked as in the other transient tests.
The test passes when the time less the drain is at most 1,500 cycles, the
log held 512 entries, the checkpoint 256 words, and the images equal those
of the ideal run.

The figures measured by ``make test`` are given in the table below. Both
tests pass.

.. list-table:: Recovery time, full undo log and 2 KiB checkpoint
   :header-rows: 1
   :widths: 28 8 12 10 14 14 14

   * - Test
     - Skew
     - Total (cycles)
     - Drain (cycles)
     - Undo entries
     - Checkpoint words
     - Target
   * - ``top.perf.recovery_s1``
     - 1
     - 821
     - 0
     - 512
     - 256
     - 1,500 + drain
   * - ``top.perf.recovery_s3``
     - 3
     - 825
     - 0
     - 512
     - 256
     - 1,500 + drain

No system read is outstanding at the flip, because the footprint writes come
before any system access, so the drain is zero and the whole budget of 1,500
cycles applies. At skew 1 the discard follows the flip by 5 cycles, the core
resets are released 524 cycles after the flip, which matches a replay of 512
entries at one per cycle, the 256 restore words take 256 cycles, and the
self-test and resume take 20 cycles more. Each run prints these points.

The specification sets no bound on the latency of a read that meets held
writes. ``top.merge.latency_s1`` measures it from AR at the core to the last
R, with the system answering reads after 40 cycles, and the table below
gives its figures (``make test``). At skew 3 each figure is 2 cycles longer.
Merges into one read are made one after another, and each further 16-beat
burst adds about 19 cycles.

.. list-table:: Latency of reads over held writes, skew 1 (cycles)
   :header-rows: 1
   :widths: 30 40 30

   * - Read
     - Held writes
     - Latency
   * - 16 beats
     - none
     - 66
   * - 16 beats
     - 1, 2, 4, 8, 16 bursts of 16 beats
     - 66, 69, 107, 183, 335
   * - 1 beat
     - 1, 8, 32 single-beat writes
     - 51, 51, 144
   * - 8 reads in flight
     - 4 bursts each
     - 66 to 557, mean 262

7. Assumptions
==============

Where the specification leaves a choice, the harness takes the readings
listed below.

1. A write to CTRL while LOCK.CFG is set ends with PSLVERR only when it
   changes SCRUB_EN. Writes that leave SCRUB_EN unchanged are accepted.
2. A read of an unmapped address ends with PSLVERR, and its data is not
   checked. The key written to WDT_KICK is not read back.
3. SKEW written in the first APB access after the core-domain reset is taken
   at the start-up restart, because the start-up holds the cores in reset for
   16 cycles. The harness measures the skew from the release of the two core
   resets and fails a test whose skew differs.
4. A restore stream of fewer than 256 words, as from the empty checkpoint
   after reset, leaves a core in its reset state.
5. A resume pulse leaves the halted state whatever the level of the halt
   request. A halt request still high then halts the core again.
6. The release checker takes the epoch of a write from the commits counted
   before core 0's AW handshake, because a core cannot halt with a write
   accepted and incomplete.
7. A zero-strobe beat on the system port is accepted only after fail-stop or
   a mismatch.
8. ``ckpt_double`` injects CKPT_UE through FCU_INJECT. A double-bit error
   in the checkpoint buffer itself is made by ``ckpt_buffer_double``.
9. In the core-domain reset test the memory and device models are restored
   to their initial contents with the block, so that the rerun program reads
   what the ideal run read.
10. The harness restarts its count of restore words whenever core 0 is put
    in reset, because a recovery that starts during a restore streams the
    checkpoint again from its first word.
11. A non-idempotent read waits until every write to its device has been
    acknowledged, as a core does for device ordering, so that the access
    count of the device follows program order in every run.
12. The program never loads a word of the SLVERR or DECERR regions that it
    stores to. A load of a word whose store is still held returns the held
    bytes, and after the release the error target's data, so the result
    would depend on the epoch boundaries.
13. W beats on system port 0 may run ahead of their AW in lock mode as well,
    as AXI4 allows. The bursts must still follow the AW order.
14. One transient fault adds one to the fault count. A flip of core 1's TCM
    address raises CMP0, CMP1 and TCM_RD together, and the test expects a
    single recovery for it, because the requirements count recoveries to
    tell transient faults from permanent ones.
15. The core domain sees the end of a reference reset a few reference
    cycles late, so the tests wait 100 core cycles after the power-up before
    they write a reference-domain register. An access in the first cycle
    after a reference reset or a block reset may end with PSLVERR, and one
    without it must return the configured or the reset value.
16. The harness presents its own TCM request after a core-domain reset only
    at skew 0. The skew in force changes at the start-up restart, and a
    request that core 1 drives on other cycles than core 0 is a mismatch.
17. Released bursts overlap when they address a common byte. Bursts that
    share only an 8-byte word may be sent while the older one waits for its
    B.
18. The debug handler writes constants, so its effect on the images does not
    depend on when it runs, and a request raised in a close or a recovery
    has the same effect as the one in the ideal run.

8. Running
==========

``make test`` runs every list in ``dv/tests/cases`` on the simulator, the
top tests on the simulator's harnesses. ``make tb`` builds the harnesses
alone, and ``make run-tests`` runs named tests on them. A single test is run
by its options, for example:

.. code-block:: sh

   build/tb/Vhwd_tb_top --test smoke --seed 1 --skew 2

The options are listed in the table below.

.. list-table:: Harness options
   :header-rows: 1
   :widths: 25 75

   * - Option
     - Meaning
   * - ``--test NAME``
     - test to run
   * - ``--seed N``
     - program, memory and backpressure seed
   * - ``--skew S``
     - skew written to SKEW, 0 to 3
   * - ``--cycles N``
     - program length in operations (20,000 by default, 60,000 for
       ``stall`` and ``tmr3_stall``), set in the rows of section 4.4
   * - ``--footprint N``
     - TCM words of the program below the interrupt words (512 by
       default), for the tests that do not set their own (section 4.4)
   * - ``--backpressure P``
     - chance that a system channel is not ready in a cycle
   * - ``--core-backpressure P``
     - chance that the program model drops RREADY, BREADY and its restore
       ready in a cycle
   * - ``--errors``
     - add accesses to the SLVERR and DECERR regions
   * - ``--injections N``
     - number of flips in ``transient`` and ``fence``
   * - ``--source N``
     - a single source in ``fcu_inject``
   * - ``--filter F``
     - ``recover`` or ``other``: the sources of ``fcu_inject`` whose
       default reaction is, or is not, recover
   * - ``--tcm-only``
     - workload without system accesses
   * - ``--watchdog N``
     - cycles without progress that fail a test
   * - ``--ref-period PS``
     - reference clock period in ps (20,000 by default), the period after
       the change in ``clkmon``
   * - ``--verbose``
     - print every injection

Unit testbenches start from a random state as the top harness does. Each
unit list has a ``dut`` row that names the modules under test of its
testbench, and the runner starts those modules and everything below them in
random two-state values drawn from the test seed. The testbench itself
keeps four states. A unit whose testbench has no ``dut`` row, or names a
module that is not in its sources, is not run and counts as failed. The
simulator options are in ``tools/``.

Coverage is measured by ``make coverage`` (section 5). The simulator builds
no coverage counters, so that target runs the ranked selection of the same
rows with the same seeds again on Verilator builds, with the top tests of
``dv/coverage/skip.txt`` left out.

Tests start longest first, by the processor seconds of each test in
``dv/tests/cases/times.tsv``, and a test with no entry starts before all
others. ``make test RUNNER_ARGS=--record-times`` writes the times of the run
back to that file and drops the tests that are no longer listed. It now
holds the simulator's figures of every test in the 2-core clean-clone run
of ``3857e55`` (section 8.2), written with the runner's own writer from the
times that the run printed.
Proof tasks are ordered the same way by ``dv/formal/times.tsv``, which
``make formal-times`` rewrites from the last ``make formal``.

Each row of a list holds a test name, a kind and the test's arguments, and
``#`` starts a comment. A ``dut`` row names the modules under test of a unit
testbench instead. The kind selects where the row runs, as the table below
gives. ``make tb`` builds the three harnesses one after the other, and
``TB_CORES`` limits it to the builds named (2, 2s or 3).

.. list-table:: Kinds of a list row
   :header-rows: 1
   :widths: 12 14 74

   * - Kind
     - Build
     - Runs on
   * - ``unit``
     - none
     - the unit testbench in the folder given as the first argument
   * - ``top``
     - ``build/tb``
     - 2-core harness
   * - ``tops``
     - ``build/tbs``
     - 2-core harness with the stuck-fault force points (``TB_CORES`` 2s)
   * - ``top3``
     - ``build/tb3``
     - 3-core harness

The stuck-fault force points are compiled only under
``HWD_TB_STUCK_POINTS``. They are the forces on the comparator alarms
(``u_cmp.o_alarm``), the fence copies (``u_fence.o_open``) and the sequencer
resets (``o_core_rst_n``), on the TCM write data (``u_tcm.issue_wdata``,
``u_tcm.copy_wdata``), on ID bit 0 of a commit-buffer write address, and on
the admission, select, injection and select-copy nets of the self-test stuck
faults (``+tb_stuck_admit``, ``+tb_stuck_select``, ``+tb_stuck_inject``,
``+tb_stuck_copy``). Their presence alone slows every top test in the
simulator, whether the test applies a force or not. Because the design reads
these output nets itself, a force on another net would be a different fault,
so the points cannot be moved. Only the 17 rows whose tests use them have
the kind ``tops``: ``cmp_transient``, ``rsq_stuck``, ``fence_stuck_open``,
``cmp_stuck_equal``, ``fence_stuck_closed``, ``select_stuck``,
``inject_stuck``, the four ``tcm_*_stuck_*`` tests, ``split_sweep``,
``copy_stuck`` and both ``cbuf_aw_fault`` tests. No row of ``top3.list``
uses the points, so the 3-core harness is built without them.

The figures below were measured by ``make run-tests`` with ``JOBS=2``, each
test first on a harness with the points and then on one without. The 2-core
harness with the points was built from the commit before the split, and the
3-core one with ``HWD_TB_STUCK_POINTS`` added by hand. The load average was
about 2 at the end of both 40-test runs, which is the runner's own two jobs.
Two runs of the same test on the same harness differed by up to 20%, as the
first row shows.

.. list-table:: Processor time with and without the stuck-fault points
   :header-rows: 1
   :widths: 46 18 18 18

   * - Tests
     - With
     - Without
     - Saved
   * - ``top.vmd.split_core1_s2``
     - 22.5 s, 24.4 s
     - 14.0 s, 16.8 s
     - 34.3%
   * - 40 longest 2-core top tests of ``times.tsv``
     - 1,367 s
     - 935 s
     - 31.6%
   * - ``top3.smoke``
     - 19.0 s
     - 12.3 s
     - 35.3%
   * - ``top3.forward_step2``
     - 24.7 s
     - 15.3 s
     - 38.1%

If the 2-core top rows outside ``tops``, 4,201 s in ``times.tsv``, save the
same share as the 40 longest, ``make test`` saves about 1,330 s of
processor time. That is an estimate, because the whole target was not run.
The stuck-point harness adds its own build, which took 19 s of processor
time (15 s of wall time) in ``make tb TB_CORES=2s`` after the 2-core harness
had filled the compiler cache of a new build folder. The 2-core harness
itself took 218 s there.

A ``tops`` row run on a harness without the points fails at once. The
harness asks the testbench whether the points are built before it applies a
force or takes a stuck-point plusarg, and ends the test with a FAIL line
when they are not. The testbench also stops such a run with ``$fatal``.
``make coverage`` defines ``HWD_TB_STUCK_POINTS`` in its 2-core harness
build and runs the ``tops`` rows there, and a mutant whose test
is a ``tops`` row builds the stuck-point harness in its copy.

8.1 Planted test bugs
---------------------

One-line faults drawn by ``dv/mutants/draw.py`` are kept in
``dv/mutants/table.tsv`` with their old text, new text and the test that
must catch each. They are deliberate test bugs, applied only to a copy of
the RTL by ``make mutants``, which runs the rows of the units listed in
``dv/mutants/enabled_units.txt``. A build error or a wall-clock time-out
never counts as a kill, and a run that stalls ends at the harness's cycle
watchdog. The four draws made so far are given in the table below, and the
table's header names the file list and seed file of each.

.. list-table:: Mutant draws
   :header-rows: 1
   :widths: 14 52 34

   * - Rows
     - Drawn from
     - Result
   * - M01 to M31
     - Every unit of ``rtl/hwd_dcls.f``, seed file ``dv/mutants/seed``.
       M31 replaced a row whose line was removed by a change of the commit
       buffer.
     - 28 killed, 2 waived as proved equivalent (M23, M31)
   * - M32 to M41
     - The 3-core logic of ``dv/mutants/tmr_units.f`` outside the
       sequencer, seed file ``dv/mutants/seed_tmr``, 5 control and 5 data
       rows
     - 10 killed
   * - M42 to M45
     - The 3-core logic of the sequencer, ``dv/mutants/tmr_seq.f``, seed
       file ``dv/mutants/seed_tmr_seq``, 2 control and 2 data rows, drawn
       after the sequencer's trigger split was merged
     - 3 killed by ``unit.rsq.forward``, M45 by ``top3.smoke``
   * - M46 to M49
     - The 3-core self-test logic of the comparator,
       ``dv/mutants/tmr_selftest.f``, seed file
       ``dv/mutants/seed_tmr_selftest``, 2 control and 2 data rows, drawn
       after the self-test was lengthened to 38 steps
     - 3 killed by ``unit.cmp.tmr_selftest_pass``, M48 by
       ``unit.cmp.tmr_selftest_word_hidden``

The 3-core file list names each unit that the 3-core build added or
changed, with the line ranges of the bodies of its ``CORES == 3`` branches
and of the single lines that the 3-core build added or changed, so only
lines that this build runs are drawn. The generate conditions are left
out, because they are settled at elaboration, and so is ``hwd_split``,
whose ``NUM_CORES`` arrays are those of the 2-core build. The sequencer
files ``rtl/hwd_rsq_seq*.sv`` were left out of that list while the sequencer
was being split, and were drawn on their own once the split was merged.
Their list holds the core unit ``hwd_rsq_seq_core``, which is built only
with three cores, and the lines of ``hwd_rsq_seq_step`` that run the
forward recovery. The self-test list holds the lines of ``rtl/hwd_cmp.sv``
that the 38-step 3-core self-test added or changed: the split thirds, the
row and vote selects, the split reach of the test loads, the verdict
controls with their test mask, the flip of the alarm word and the minority
check. Its schedule rows, generate conditions, declarations, comments and
assertions are left out, and so is the reach of the 2-core build. Before
the second draw the script was changed to drop an XNOR term whole, because
it left a stray ``~`` that does not build. The first draw is unchanged by
this.

For each 3-core row the cheapest test that drives its line was named
first. M32 survived ``unit.rsq.retire``, M36 survived ``top3.regs``, and M40
survived ``top3.tcm_decoder_c1``, which gives the uncorrectable word at the
core's input and not through the channel's decoder. M33, M34 and M38 were
not run against an existing test, because none drives their difference
(the block reset falling while core 2's save request and reset release are
high, or one port copy that differs from the other two). The tests of
section 4.3 were written for these rows from the specification:
``unit.rsq.retire_copy`` (M32), ``top3.reset_path`` (M33, M38),
``top3.copy_ready_c1`` (M34), ``top3.lines`` (M36) and
``top3.decoder_flag_c1`` (M40). M35 was killed first by
``top3.corner.overlap_other_id`` and is now run with the shorter
``top3.lines``. M37 is run with ``unit.cmp.tmr_verdict_table``, which
passes on the simulator and fails only in the coverage build (known
issues). M42 to M44 were killed by ``unit.rsq.forward``. M45, which
resets the pending forward recovery of the core unit to 1, survived every
test of ``unit_rsq.list`` and ``top3.smoke`` as it then stood, because the
start-up runs one forward recovery with no minority, which changes no
count. ``top3.smoke`` now also checks that each core leaves reset exactly
once in a fault-free run, as only a minority starts a forward recovery, and
kills M45 with that check.

M46, which loads the verdict controls of the self-test only in reset, and
M47, which inverts the minority check, make the self-test of
``unit.cmp.tmr_selftest_pass`` fail on a healthy design. M49 flips the
alarm word of every test load, the live loads of steps 34 to 37 included,
and is killed in the same test by the assertion ``a_triple_equal_passes``
of ``hwd_cmp``. M48 counts a word miss only when both copies miss. It
survived all 47 tests of ``unit_cmp.list`` as they then stood, because the
fence check of the self-test also catches a wrong word wherever that word
decides the fence. ``unit.cmp.tmr_selftest_word_hidden`` was written for it
from sections 5.2 and 11.3 of the specification. It holds the word of each
copy at code in the checked steps of the two-name loads (31 to 33), where
the other copy's word keeps the fence closed, so only the word check of
that copy can fail the test. M48 was not run against the tests of
``top3.list``.

The rows M32 to M41 took 396 s of processor time and 1,515 s of wall time
in one run of ``python3 dv/mutants/run.py --jobs 2`` with their ids (the
script that ``make mutants`` runs), pinned to five cores of the shared
machine at load averages of 23 to 46, with M40 still named against
``top3.tcm_decoder_c1``. The figure includes the build of the 3-core harness
in an unchanged copy (about 200 s in a build of its own), which fills the
compiler cache for the seven mutants of 3-core tests, each of which builds
that harness again. M40 alone, then named against ``top3.decoder_flag_c1``, took 51 s in a
later run on a warm compiler cache. M42 to M45 took 36 s in one such run.
M46 to M49, which need no harness build, took 19 s of processor time and
7 s of wall time in one run with ``--jobs 2`` on four cores at a load
average of about 8. With the 807 s of
the 30 earlier rows, ``make mutants`` is estimated at about 1,240 s of
processor time, or about 620 s on two cores, over its share of 540 s,
before M46 to M49. The whole target has not been run with the new rows.

Each mutant of a top test builds the simulator's harness of its test (2
cores, 2 cores with the stuck-fault points, or 3 cores) in its own copy.
The copies share a compiler cache. The first mutant of a top test builds
its harness with every job while the mutants of unit tests run beside it,
and fills the cache with the testbench objects that the harnesses compile. The other mutants of top tests start after
that build. An unchanged copy was built for this before, which cost two
harness builds that no mutant used.

A row is run against the cheapest test found to kill it, because a
mutant's cost is mostly its harness build and its test. A unit test needs
no harness build. The rows below were moved to such tests after each was
run against the new test in a mutant copy and killed. Their old tests are
kept in this section's history and are not run by ``make mutants``.

.. list-table:: Rows moved to cheaper tests
   :header-rows: 1
   :widths: 10 30 30 30

   * - Row
     - Old test
     - New test
     - Failure seen
   * - M05
     - ``top.camp.output_transient``
     - ``unit.rsq.retire``
     - sequencer not running
   * - M12
     - ``top.lock.smoke_s1``
     - ``top.regs2.repair_skew_1_locked``
     - assertion ``a_delay`` of ``hwd_chan_skew``
   * - M19
     - ``top.fcu.inject_other``
     - ``unit.cbuf.read_partial_overlap``
     - check error raised with no fault injected
   * - M20
     - ``top.camp.output_transient``
     - ``unit.rsq.forward``
     - 133 replays where none are expected
   * - M28
     - ``top.lock.smoke_s0``
     - ``unit.cbuf.desc_single_flips``
     - single descriptor flip failed at the port

The other rows of top tests were run against the short top tests of their
own harness (under 4 s each), and none of those killed them, so they keep
their tests. M14 survived ``unit_rsq.list``,
``top.selftest2.recover_in_selftest`` and ``top.src.stop_selftest``. M18
survived ``top.vmd.split_exit_recover``, ``top.vmd.split_exit_release``,
``top.vmd.split_entry_recover``, ``top.dr.dr19_split_recover`` and
``top.collide.tcm_bank_split``. M45 survived the first six tests of
``unit_rsq.list`` again. M07, M11 and M21 survived
``top.camp.rsq_stuck_high``, ``top.camp.rsq_stuck_low``,
``top.regs2.repair_gate_0_locked``, ``top.corner.ckpt_double_bit`` and
``top.undo.compare_stuck_s2``. M07 was then killed by
``top.vmd.split_exit_recover``, but only after 12.5 s of processor time,
so it keeps ``top.lock.smoke_s1``. M11 and M21 also survived
``top.vmd.split_exit_recover``, ``top.camp.fence_stuck_open``,
``top.regs.map`` and ``top.camp.inject_stuck``. M34 survived
``top3.regs``, ``top3.corner.ckpt_double_bit``, ``top3.reset_path``,
``top3.lines``, ``top3.cmp_stuck_minority_c1`` and ``top3.vote_sys_first``.

With these rows and the lead build, one run of ``make mutants JOBS=3``
pinned to one core of the shared machine took 596 s of processor time and
1,245 s of wall time. Its compiler cache had been filled by earlier runs,
so the figure leaves out the first compile of the testbench sources. 42
rows were killed and M23 and M31 survived as waived. The whole target was
not run on one core before these changes.

The shortened rows of section 4.4 were also run against planted faults,
each in a copy of the RTL built into its own simulator harness. The table
below gives each fault and the shortened rows that it failed. M10, M14,
M18, M20, M21 and M28 are rows of ``dv/mutants/table.tsv``, and the close
cause was planted for this check alone.

.. list-table:: Shortened rows against planted faults
   :header-rows: 1
   :widths: 34 66

   * - Fault
     - Rows that failed
   * - M28, port check source stuck
     - ``smoke_s0``, ``random_bp1``, ``dr01``, ``ni_buffer_full``,
       ``epoch.software``, ``epoch.non_idempotent``, ``core_in_window``,
       ``dr18``, ``block_first_cycle``, ``core_domain``,
       ``ready_payload_s0``, ``ready_first_cycle_s0``, ``vcb.mix_s0``
   * - M20, replay always requested
     - ``output_transient``, ``dr05``, ``tcm_data_full``,
       ``dr22_held_irq_recovery``, ``aw_fault_recover``,
       ``irq_latency_s1``, ``restore_shared_s0``,
       ``irq_after_recovery_s1``, ``rollback_open``,
       ``recover_capture_s0``, ``during_recovery``
   * - M21, core port taken without the core's ready
     - ``core_bp_s0`` (``irq_after_repeat_s1``, without core
       backpressure, passed)
   * - M18, split-mode slice
     - ``split.backpressure``, ``split_in_flight`` (``dr30_mode_change_flags``
       passed)
   * - M14, self-test busy flag
     - ``dr14_pins_selftest``
   * - M10, merge issue
     - ``dr04_reads_overlap``, ``vcb.mix_s0``
   * - Commit-buffer close counted under the undo log
     - ``epoch.cbuf_high_water``

M28, M20 and M10 stop the start-up of the block in most of their rows, so
those rows fail before their own event. ``mode_change_flags``, ``dr09``
and the 3-core rows were not run against a planted fault.

8.2 CI run time
---------------

``.ci/run`` runs the checks one after another, prints the wall time and the
processor time of each, and fails a check that runs past its share of the
7,200-s limit of one CI run (the table in ``README.md``).

The clean-clone runs of ``.ci/run`` in the table below were made with an
empty HOME and pinned to their cores with ``taskset``, so ``nproc`` and the
job count followed the core count. The two 2-core runs were made under
``taskset -c 0,1`` on the 6-core machine. During the run of ``6476dce``
other work used cores 2 to 5 at low priority, and during the run of
``4c5ffca`` a 4-core run of ``f53bce4`` used them. The 8-core run is the
earlier one of commit ``1ca53a5`` on a quiet machine. Each figure is the
wall time that ``.ci/run`` prints, with the processor time of the check in
parentheses.

.. list-table:: Clean-clone runs of ``.ci/run``
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Check
     - 2 cores, ``6476dce``
     - 2 cores, ``4c5ffca``
     - 4 cores, ``f53bce4``
     - 8 cores, ``1ca53a5``
   * - ``lint``
     - 79 s (134 s)
     - 136 s (136 s)
     - 146 s (146 s)
     - 112 s (112 s)
   * - ``test``
     - 3,078 s (6,041 s)
     - 3,505 s (6,921 s)
     - 1,774 s (7,001 s)
     - 1,092 s (7,332 s)
   * - ``elab``
     - 4 s (4 s)
     - 4 s (4 s)
     - 4 s (4 s)
     - 4 s (4 s)
   * - ``mutants``
     - 319 s (618 s)
     - 473 s (922 s)
     - 287 s (994 s)
     - 151 s (807 s)
   * - ``coverage``
     - 1,533 s (2,989 s)
     - 1,860 s (3,636 s)
     - 913 s (3,456 s)
     - 759 s (3,775 s)
   * - ``formal``
     - 622 s (1,228 s)
     - 523 s (1,039 s)
     - 269 s (1,054 s)
     - 214 s (1,251 s)
   * - ``stuckat``
     - 123 s (161 s)
     - 137 s (177 s)
     - 121 s (189 s)
     - 246 s (1,239 s)
   * - Whole run
     - 95 min 59 s
     - 110 min 40 s
     - 58 min 36 s
     - 43 min 0 s

In the run of ``6476dce`` every check passed except ``make coverage`` and
``make formal``. Its proofs all passed, but took 622 s against the share of
600 s then in force, with about twice the processor time of each task in
``dv/formal/times.tsv``, because other work on cores 2 to 5 shared the
memory system, and the formal share was then raised to 850 s. The other
checks ran within their shares. There, the 71 tests that run the 3-core
self-test (the 66 of ``top3.list`` and five comparator unit tests) stopped
on the assertion ``a_flip_in_test`` of ``hwd_cmp``, which failed for copy 1
in the Verilator build alone. The assertion was rewritten in ``753e5d5``,
and with it all 66 tests of ``top3.list`` and the six 3-core self-test
unit tests passed in the coverage build (``make coverage`` with those tests
named). Even so the run gave lines 99.9% (1,366 of 1,367), branches 99.6%
(1,040 of 1,044) and 42 of 42 cover points. The later commits add four
mutant rows killed by unit tests, one unit test, the region decode per core
of the 3-core build and documents, which the run did not include.

The run of ``6476dce`` misses the 90 minutes aimed at on two cores, which is
the second measured miss after the 110 minutes 40 seconds of ``4c5ffca``.
The 30 minutes aimed at on eight cores were not measured, because the
machine has six cores. Both are listed in ``doc/known_issues.rst``.

Two later clean-clone runs were made in the same way. Commit ``fbccb28``
ran on 4 cores (``taskset -c 0-3``) while other work shared cores 4 and 5,
and every check passed in 2,865 s: lint 59 s (139 s), test 1,621 s
(6,302 s), elab 3 s, mutants 194 s (732 s), coverage 652 s (2,440 s),
formal 232 s (914 s) and stuck-at 102 s (151 s). Its build folder reached
3.8 GB. Commit ``54c1ba8``, which adds the coprocessor port, ran on 3 cores
(``taskset -c 0-2``) while a layout and other checks used the other three:
lint 104 s (190 s), test 2,386 s (7,010 s), elab 4 s, mutants 374 s
(1,055 s), coverage 1,266 s (3,685 s), formal 353 s (1,048 s) and stuck-at
130 s (184 s), every check passing, 76 min 59 s in all. Its top tests
took 7% more processor time than in the run of ``fbccb28`` and its
comparator unit tests about twice as much, because the compared vector
grew from 380 to 591 bits, and the 23 new tests add 202 s. Scaled by
processor time from the 2-core run of ``6476dce``, a 2-core run would take
about 113 minutes, with ``make test``, ``make coverage`` and ``make
mutants`` at or past their shares (``doc/known_issues.rst``). That was not
measured.

Commit ``3857e55``, which builds the top tests that use the testbench's
stuck-fault force points into a harness of their own and splits the
comparator trees' node arrays in the coverage builds, ran on 2 cores
(``taskset -c 0,1``) with the other four cores idle for most of the run:
lint 159 s (222 s), test 2,390 s (4,711 s), elab 3 s (4 s), mutants 455 s
(882 s), coverage 1,818 s (3,545 s), formal 790 s (1561 s) and stuck-at
134 s (174 s), 95 min 50 s in all. Every check passed its own test, and two ran past the shares then in force, lint by 39 s (share 120 s) and mutants by 5 s (share 450 s), so that run ended as failed. The new shares in ``README.md`` hold every measured time. Against the estimate of 113
minutes for ``54c1ba8``, ``make test`` took 33% less processor time and
``make coverage`` 4% less than there on 3 cores. The shares of the
CI limit in ``README.md`` were then set from this run. The later commits
change documents, comments, the shares and ``dv/tests/cases/times.tsv``,
and leave the stuck-point define out of the unit coverage builds, which do
not read it.

Almost all of the time of a top test is the simulator's evaluation of the
design at the clock edge. A harness built with a timer around each of its
evaluation calls gave 92% of the run of ``top.dr.dr04_reads_single_id`` in
the rising-edge evaluation, 6% in the evaluation after the inputs change
and 1% at the reference clock edges. That evaluation was found to cost
about a third more when the testbench's stuck-fault force points are
compiled in, so those points now have a harness of their own (section
8). The changes made for this are the smaller default
program footprint of section 4.4 (11.9% fewer cycles over the tests
measured before and after, section 8.3), the fewer resets and shorter
programs of section 8.4, the fault simulation of the stuck-at measurement
in each fault's own cone (``doc/stuckat.rst``), the compiler cache and
longest-first order of the coverage builds, the comparator unit testbench
whose model step runs in a process of its own (its coverage build took
492 s of processor time before and 183 s after, on one core), ``abc pdr``
for the equivalence runs of the waived mutants, the split of the
comparator trees' node arrays in the coverage builds
(``dv/coverage/split.vlt``, which took the Verilator conversion of the
voting wrapper from 184 s to 21 s, because the data-flow pass no longer
breaks the loop that it saw through each array), the mutant rows moved to
cheaper tests that kill them (section 8.1), and the four linter runs of
``make lint`` as parallel jobs. Options that were tried and not kept are
given in the ``Makefile`` beside the coverage builds. The largest parts
left are the 272 block resets of the ``src_failstop`` rows that still start
a program, each followed by the TCM initialization of 2,048 cycles, the 66
tests of ``top3.list``, and the two Verilator builds of the top harness
(402 s and 488 s of processor time on one core), which are now most of
``make coverage``.

``make coverage`` now runs the ranked selection of section 5 instead of
every test. The runs in the table below were made by ``make coverage`` with
``JOBS=3``, each in a fresh build folder, on the 8-core machine while other
work kept its load average at 4 to 13. That machine has no compiler cache,
which ``.ci/run`` installs, so the second harness build compiled the
testbench objects again. The full run is ``make coverage COV_ALL=1`` on the
RTL and tests of ``8007d4b``, and the selection of 27 tests was ranked from
it. Both passed, and every file had the same line and
branch counts in both, as did the 51 cover points. The 3-core harness build
differs by the load alone, as its command did not change.

.. list-table:: Processor time of ``make coverage``
   :header-rows: 1
   :widths: 40 30 30

   * - Part
     - Every test
     - Ranked selection
   * - Harness builds, 2 and 3 cores
     - 212 s, 254 s
     - 207 s, 303 s
   * - Unit testbench builds
     - 483 s (13 builds)
     - 141 s (4 builds)
   * - Tests
     - 1,029 s (624 tests)
     - 34 s (27 tests)
   * - Whole target
     - 2,003 s (478 s of wall time)
     - 687 s (290 s of wall time)

The selection saved 1,316 s of processor time, two thirds of the target.
Scaled by the ratio of the 2-core clean-clone run of ``3857e55`` to the
full run here (3,545 s against 2,003 s), it would take about 1,220 s of
processor time there, or about 610 s on two cores, and its share of
1,000 s was set from that estimate. It has not been run on two cores.

The 3-core harness of ``make coverage`` is now built without the
stuck-fault force points. Built with one job each, side by side, it took
278 s of processor time without them and 307 s with them, and its two
selected tests took 8.6 s and 9.2 s. A second run of the selection with
this build gave the same counts as the full run in every file and the same
51 cover points, in 768 s of processor time at a higher load, where the
harness builds alone took 247 s and 343 s.

Make listed the tasks of every proof job with ``sby --dumptasks`` each time
it read the ``Makefile``, which took 1.1 s of processor time. Only the
formal goals list them now, and any other make run reads the ``Makefile``
in 0.02 s. ``make mutants`` starts 75 make runs in its copies (two for each
of the 21 rows of top tests, one for each of the 33 rows of unit tests), so
this saves it about 85 s. ``make mutants`` with ``JOBS=3`` then killed 52
rows, and the two others are the waived ones. Without the compiler cache it
took 2,523 s of processor time, which is no measure of the CI run.

The proof jobs were checked for tasks that prove a property twice or deeper
than ``doc/formal.rst`` states. Every depth is the one stated there. The
only overlap found is the cover of ``c_limit_failstop``, which
``cut_limit`` reaches with copy 1 free and ``cover_limit`` with copy 1 tied
to copy 0. The tied environment only adds an assumption, so its trace is
also one of the free environment, but the task is kept because it takes
12 s and is listed in that document. The longest top tests of
``times.tsv`` were not shortened.

Commit ``b31d976``, which holds the mends of the port faults of
``doc/design_review.rst`` section 1.9 with their 52 new tests and the
ranked coverage selection, was run from two clean clones at once on an
8-core machine, with an empty HOME: one pinned to cores 0 and 1, the other
to cores 2 to 7. The table below gives the wall time of each check with its
processor time in parentheses. Every check passed in both runs. This
machine is not the one of the runs above, and its top tests took about half
the processor time per simulated cycle, so the figures are not a measure of
the cuts alone. The coverage check ran 26 of 676 tests.

.. list-table:: Clean-clone runs of ``b31d976``
   :header-rows: 1
   :widths: 40 30 30

   * - Check
     - 2 cores
     - 6 cores
   * - ``lint``
     - 74 s (111 s)
     - 59 s (112 s)
   * - ``test``
     - 1,203 s (2,356 s)
     - 432 s (2,470 s)
   * - ``elab``
     - 1 s (1 s)
     - 1 s (1 s)
   * - ``mutants``
     - 188 s (366 s)
     - 67 s (367 s)
   * - ``coverage``
     - 296 s (575 s)
     - 128 s (599 s)
   * - ``formal``
     - 339 s (673 s)
     - 145 s (722 s)
   * - ``stuckat``
     - 66 s (82 s)
     - 54 s (82 s)
   * - Whole run
     - 36 min 7 s
     - 14 min 46 s

The final commit ``b677029``, which moves the shared set-up of the top
tests into ``test_common.h``, was run from a clean clone on all eight
cores of the same machine, with an empty HOME. Every check passed in
12 min 24 s and 4,327 s of processor time: lint 62 s, test 327 s
(2,467 s), elab 2 s, mutants 63 s (447 s), coverage 104 s (574 s), formal
121 s (616 s) and stuck-at 65 s (112 s).

Commit ``a7d0463``, which adds the split-port fail-stop tests, was run from
a clean clone on all eight cores with an empty HOME. Every check passed in
23 min 3 s and 8,753 s of processor time: lint 95 s (200 s), test 731 s
(5,579 s, 723 tests), elab 2 s, mutants 106 s (766 s), coverage 171 s
(982 s), formal 204 s (1,075 s) and stuck-at 74 s (149 s). Lint, which
simulates nothing, took 1.8 times the processor time of the run of
``b677029``, and the tests about 2.3 times, of which the 47 new tests add
about 200 s, so most of the rise comes from the machine. A 2-core run of
this commit was started beside a 6-core run and stopped during ``make
test``, so no 2-core figure was measured for it. Scaled from the 8-core
processor times, ``make test`` would need about 2,800 s on 2 cores, within
its share of 3,600 s, and the whole run about 80 minutes.

Commit ``59d007b``, which changes only documents after ``a7d0463``, was
then run from a clean clone on 2 cores (``taskset -c 6,7``) with an empty
HOME, while layouts and other builds used the other six cores. Every check
passed in 74 min 1 s: lint 183 s (270 s), test 2,656 s (5,126 s, 723
tests), elab 3 s (3 s), mutants 395 s (765 s), coverage 489 s (950 s),
formal 572 s (1,134 s) and stuck-at 137 s (182 s). Each check stayed within
its share, and the whole run within the 90 minutes aimed at on two cores.

Commit ``d1ce121``, which adds the retired-core request gates, the tests of
``top3_retire_split.list`` and ``top_failstop_hold.list`` and the mended
loop assertions, and takes the 20 split-mode fail-stop tests of port 1 back
into the coverage run, was run from a clean clone on all eight cores with
an empty HOME. Every check passed in 23 min 22 s and 8,136 s of processor
time: lint 92 s (169 s), test 611 s (4,638 s, 750 tests), elab 2 s,
mutants 95 s (673 s, 52 killed and 2 waived), coverage 204 s (1,111 s,
100 of 750 tests), formal 293 s (1,358 s) and stuck-at 105 s (185 s). No
2-core run was made of this commit.

8.3 Run time of the top tests
-----------------------------

The top tests of both builds were run on the simulator's harness by ``make
run-tests`` with ``JOBS=3`` and the footprint of section 4.4. The figures
before the change come from ``make test`` with ``JOBS=6`` on the unchanged
lists, run on the same machine earlier the same day and stopped after 254
of the 448 top tests. Other work shared the machine during both runs, and
it changed the processor time of one simulated cycle. Over the tests that
print their end cycle in both runs, the median was 0.64 ms before and
0.55 ms after for the 2-core build, and 0.76 ms and 0.81 ms for the 3-core
build.

Every top test passed except two, which were changed and run again on the
final harness, where they passed. ``top3.transient_state_c0`` failed
because the harness took one core's save stream as the committed
checkpoint, while the block captures the bitwise majority of the three. The
harness now takes the majority in lock mode, and the row runs the default
footprint and passes. The state flips of
``top.model.selftest`` fell too late in its shorter program to change the
run, so its program keeps 2,048 words as well. The nine ``top.faults.reg_*`` rows,
which were given the default footprint after the harness was built, were
run in the same way. These rows count with their second run. The sums per
list are given in the table below, over every test of the run after the
change and over the tests measured in both runs.

.. list-table:: Processor time of the top tests, ``make run-tests``
   :header-rows: 1
   :widths: 24 10 18 12 18 18

   * - List
     - Tests
     - After, every test
     - In both runs
     - Before
     - After
   * - ``top.list``
     - 266
     - 4,036 s
     - 118
     - 2,920 s
     - 2,262 s
   * - ``top3.list``
     - 60
     - 1,157 s
     - 59
     - 1,362 s
     - 1,156 s
   * - ``top_chan.list``
     - 6
     - 115 s
     - 6
     - 152 s
     - 115 s
   * - ``top_ckpt.list``
     - 31
     - 248 s
     - 29
     - 183 s
     - 157 s
   * - ``top_post.list``
     - 25
     - 187 s
     - 17
     - 244 s
     - 169 s
   * - ``top_regs.list``
     - 36
     - 45 s
     - 3
     - 4 s
     - 4 s
   * - ``top_tcm.list``
     - 14
     - 118 s
     - 14
     - 138 s
     - 118 s
   * - ``top_undo.list``
     - 10
     - 74 s
     - 8
     - 98 s
     - 72 s
   * - All lists
     - 448
     - 5,980 s
     - 254
     - 5,102 s
     - 4,053 s

The simulated cycles do not depend on the load. Over the 191 tests that
print their end cycle in both runs they fell by 11.9%, from 6,469,400 to
5,701,293 cycles, by 12.4% in ``top.list`` and by 15.5% in ``top3.list``.
The tests of ``top_tcm.list`` and ``top_undo.list`` keep 2,048 words and
end in the same cycles as before. The tests measured in both runs took 21%
less processor time (5,102 s against 4,053 s), a figure that also contains
the change of load.

8.4 Fewer simulated cycles
--------------------------

The rows in the table below were changed as section 4.4 gives: fewer block
resets in ``src_failstop`` and ``fcu_inject``, 60,000 operations in
``stall``, and shorter programs in the other rows. Each changed row was run
on the simulator's harness with its list seed under ``taskset -c 0,1`` and
two jobs, once by the test runner on the harness and lists of the commit
before the change and once by ``make run-tests`` after it, and every run
passed. The processor time before the change is given from ``times.tsv``
of the 2-core clean-clone run of section 8.2, and after it from the new
run, whose figures were written to ``times.tsv``. The machine was loaded
by other work during the new runs, which raises the processor time of a
cycle, so the cycle counts are the firmer figure. A cycle count is the last
cycle of the run (the measured span in ``stall``), summed over the rows
that print it.

.. list-table:: Changed rows, ``make run-tests``
   :header-rows: 1
   :widths: 34 8 14 14 15 15

   * - Tests
     - Rows
     - Cycles before
     - Cycles after
     - Processor time before
     - Processor time after
   * - ``top.perf.stall``
     - 1
     - 350,413
     - 211,137
     - 198 s
     - 112 s
   * - ``top.src.failstop*``, ``top.src.count_limit_*``
     - 20
     - 838,408
     - 262,308
     - 401 s
     - 145 s
   * - ``top.src.levels``
     - 1
     - 47,167
     - 25,492
     - 42 s
     - 17 s
   * - ``top.fcu.inject_other``, ``top.fcu.inject_recover``
     - 2
     -
     -
     - 79 s
     - 38 s
   * - ``top.corner.rollback_held_burst``, ``top.debug.split_mode``
     - 2
     - 128,273
     - 57,808
     - 75 s
     - 37 s
   * - ``top.vcb.rollback_open*``, ``top.vcb.rollback_release*``
     - 7
     - 240,854
     - 137,204
     - 146 s
     - 80 s
   * - ``top.vcb.split_in_flight*``
     - 2
     - 70,822
     - 36,256
     - 41 s
     - 24 s
   * - ``top3.vote_tcm_*``, ``top3.vote_cmp_*``,
       ``top3.corner.recovery_second``
     - 5
     - 144,431
     - 76,726
     - 81 s
     - 64 s
   * - All
     - 40
     - 1,820,368
     - 806,931
     - 1,063 s
     - 516 s

The cover points of ``hwd_cover.sv`` were compared on Verilator builds of
the harness made with the command of ``make coverage`` (two jobs), each row
run with its list seed and the arguments before and after the change, and
with the test code of each commit where that changed. These rows hit the
same cover points after the change as before: ``top.src.failstop4_0``,
``top.src.failstop7_2``, ``top.src.count_limit_0``,
``top.src.count_limit_3``, ``top.src.levels``,
``top.corner.rollback_held_burst``, ``top.debug.split_mode``, the seven
``vcb_rollback`` and two ``vcb_split`` rows of the table, the four
``top3.vote_*`` rows and ``top3.corner.recovery_second``.
``top.fcu.inject_other`` hit two more. The four failstop and limit rows,
``split_mode`` and the ``vcb_split`` rows also hit the same line and branch
points, while the other sampled rows left up to 14 line and branch points of
their full runs unhit, such as traffic branches of the commit buffer and RAM
rows. These were not looked for in the other tests. The other 16 failstop
and limit rows were not run on that build. ``top.perf.stall`` was not run on
it either, because a run of that length takes longer there, and its 60,000
operations were chosen so that it closes by the timer and by the commit
buffer as the run of 100,000 operations did. The stall measured 2.14%
(STALL_CYCLES, 2.13% seen at core 0) in 211,137 cycles.

Several shortenings were taken back, because the shortened run no longer hit
a cover point that the full run hit: the 3-core transient, double,
forward-step, decoder and ``capture_minority`` rows (the timer or the
commit-buffer close, seen in ``forward_step1``, ``transient_axi_c0``,
``tcm_decoder_c1`` and ``capture_minority``, the other rows of those tests
with them), the source recovery rows (the timer close in ``recover_0``) and
the capture-fault rows of ``top_ckpt.list`` (the commit-buffer close in
``capture_data_s1``). ``top3.stall`` now prints its close causes as
``top.perf.stall`` does, and runs 60,000 operations, which gave nine timer
closes and one commit-buffer close and 2.48% (STALL_CYCLES, 2.47% seen at
core 0) in 208,049 cycles, where 100,000 operations gave 2.50%. It was not
run on the coverage build. With these taken back, the cut in
``make test`` is about 550 s of processor time, well short of the 1,500 s
that was aimed at.

9. Results
==========

The full lists were run by ``make test`` on the complete top, built from
``rtl/hwd_dcls.f``, with random initial register values. On the 2-core
build all 494 unit and top-level tests passed. On the 3-core build the 65
tests of ``top3.list`` ran in full on the RTL before the last merge of the
3-core branch, where 55 passed, nine failed on faults since corrected or
still listed, and ``top3.stall`` reached the runner's wall-clock limit on
a loaded machine. On the merged RTL 53 tests ran. Of the 47 run on the
final merge, 45 passed, and ``top3.vote_sys_second_data`` and
``top3.permanent_c0`` fail as the known issues give. Eight more passed on
the merge before the last change to a retired core's line. ``top3.smoke``,
``top3.split_c1``, ``top3.stall``, ``top3.corner.ni_buffer_full`` and
``top3.corner.overlap_other_id`` were not run on the merged RTL. The measured targets of the 2-core build are
given in the table below.

.. list-table:: Measured targets
   :header-rows: 1
   :widths: 40 20 40

   * - Item
     - Target
     - Measured
   * - Fence latency (admission closed), skew 0, 1, 2, 3
     - S + 3
     - 3, 4, 5, 6 cycles for every injection outside a window
   * - ``u_fence.o_open`` low, skew 0 to 3
     -
     - S + 4 cycles
   * - First fail-safe pin stopped, skew 0 to 3
     -
     - S + 5 cycles
   * - Injections inside a self-test window
     - no effect
     - 3 per skew, none with a reaction
   * - Stall, stall workload, default timer
     - at most 3%
     - 2.14% (STALL_CYCLES, 2.13% seen at core 0), 10 closes in 211,137
       cycles (``make run-tests``, section 8.4)
   * - Cost of one non-idempotent access
     -
     - one close, about 450 cycles

The clock monitor, watchdog, single-domain reset, held-burst rollback,
release ordering and debug request tests were run by ``make run-tests`` with
their list seeds on the top with the debug request lines. The read of
WDT_CTRL started in the first cycle after a core-domain reset alone first
ended with PSLVERR, although the reference domain was not in reset. The
register block now holds such an access with PREADY low until the reference
state is known, and ``top.reset.core_first_cycle`` passes. The clock monitor counted
4,250 core cycles per window at the nominal period and 5,312, 3,400 and
4,462 at 25,000, 16,000 and 21,000 ps. The stopped reference clock led to
fail-stop 65 core cycles after its last edge.

The tests ``core_bp_s0``, ``core_bp_s2``, ``split.backpressure``, ``dr18``,
``dr19`` and ``dr21`` pass with their list seeds. In ``dr18`` the flip falls
inside the window with an R beat presented on port 0, and in ``dr21`` 174
of the checked TCM reads tell the halves apart.

The 31 tests of ``top_ckpt.list`` were run by ``make run-tests`` with
their list seeds on the 2-core build after the checkpoint store took its
folded buffer and index, its duplicated control and its capture-fault
handling, and all passed. The 25 tests of the store's faults were also run
on the RTL before that change, where 24 failed. ``top.ckpt.ue_failstop_s1``
passed there, because that RTL already stopped at once on CKPT_UE under the
fail-stop code. The first run of ``top.ckpt.capture_skip_s2`` on the new
store hung the close, because the word that met the end of the buffer was
dropped, and the store now fails such a capture. These tests were not run
in ``make coverage`` or on the 3-core build.

The first runs on the complete top failed on the causes in the table
below, and each was fixed in the design or settled in the specification.

.. list-table:: Findings of the first top-level runs
   :header-rows: 1
   :widths: 35 65

   * - Tests
     - Cause and fix
   * - ``smoke_s3`` and eleven others
     - The assertion ``a_delay`` of ``hwd_chan_skew`` checked taps that were
       not yet filled after power-up or a skew change. The assertion now
       waits for a filled line.
   * - ``ni_buffer_full``, ``dr03``, ``dr07``, ``epoch_ni``
     - A non-idempotent read left on system port 0 with ID 8. The replay
       slot now sends it through a merge window.
   * - ``regs.map``
     - A read of an unmapped address ended without PSLVERR. It now ends
       with PSLVERR.
   * - ``output_transient``
     - One flip of core 1's TCM address raised two recover events and
       counted twice. A recover request that arrives while a recovery holds
       the cores in reset now joins that recovery.

When the unit testbenches first started their modules under test from a
random state, three commit buffer unit tests failed for some seeds. They
are listed in the table below. Each then passed from the four-state start
and from an all-zero start, and failed from an all-one start. With all
submodules of
``hwd_cbuf`` random and its top level in four states they passed. The
cause was not identified. On the present RTL each of the three passes with its
list seed in ``make test`` and with eight further seeds, run by
``make run-tests`` from a list of its own (24 of 24 passed).

.. list-table:: Unit tests that failed from a random start
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Failure
   * - ``unit.cbuf.ni_aw_at_discard``
     - AW credit of the dropped address not returned (``make test`` and
       ``make coverage``)
   * - ``unit.cbuf.ni_write_cut``
     - Cut device write went out (``make test`` and ``make coverage``)
   * - ``unit.cbuf.r_at_discard``
     - Read credit of the dropped read not returned (``make test``)
