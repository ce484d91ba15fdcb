# Hawea-DCLS

Hawea-DCLS is a dual-core lockstep and rollback safety subsystem written in
SystemVerilog. It wraps two external 64-bit cores as one delayed-lockstep
channel with a skew of 0 to 3 cycles, compares every core output in two
independent comparators before it can leave, holds external writes in an
epoch commit buffer until a clean checkpoint, and logs TCM writes for undo.
The target is the ASAP7 flow with a 425 MHz core clock and a 50 MHz
reference clock.

The top takes a parameter `CORES`, 2 by default. With 3 it serves a third
core in lockstep at skew 0, votes every output 2 of 3 and resynchronizes a
minority core by forward recovery (`doc/interface.rst`, section 11). The
3-core build has its own test list, mutant rows, proofs and stuck-at
measurement, and its figures stand beside the 2-core ones below.

```
            core 0                     core 1 (inputs delayed by S)
              |                           |
   +----------v---------------------------v-----------------------------+
   | hwd_chan: AXI/TCM/coprocessor ports, skew lines, staging, credits   |
   +----+-------------+-------------+------------------+-----------------+
        | compared    | vectors     | TCM              | save/restore
        v             v             v                  v
   +---------+   +---------+   +---------------+   +-----------+
   | hwd_cbuf|<--| hwd_cmp |   | hwd_tcm       |   | hwd_ckpt  |
   | commit  |   | 2 copies|   | 128 KiB SECDED|   | 2 x 2 KiB |
   | buffer  |   +----+----+   | undo log      |   +-----------+
   +----+----+        | alarms +---------------+
        |        +----v-----+        +-----------+      +-----------+
        |        | hwd_fence|------->| hwd_rsq   |<---->| hwd_fcu   |
        |        | 2 copies |        | 2 copies  |      | two-rail  |
        v        +----+-----+        +-----------+      +-----------+
  system AXI 0/1      | fail-safe pins       ^                 ^
                      v                      |                 | alarms
                                       hwd_regs (APB4)   hwd_wdt, hwd_clkmon
```

## Features

- Delayed lockstep of two cores, skew 0 to 3 cycles, every output bit
  compared by two comparator copies with two-rail checker trees.
- Duplicated fence gate that closes within skew + 3 cycles of the first
  mismatching output, and a toggling fail-safe pin pair.
- Self-test of both comparators, every fence close term and the TCM
  check-bit compares at every epoch close and every 4,096 cycles, and a
  sweep of the fault unit's reaction select on its own timer in every mode.
- Epoch commit buffer with 64 bursts in 4 KiB, released in AXI ID order
  after a clean checkpoint, with byte-exact merge of held writes into reads,
  SECDED on beats and descriptors, and non-idempotent regions with a replay
  slot.
- 128 KiB TCM with SECDED over data and address, check bits taken from
  core 1's copy of each write, scrubbing and a 512-entry undo log that
  restores each old word as its raw code word. Each write path decodes the
  old word in its own decoder, the pending write is kept as a code word,
  and the write enable, strobes and address that reach a bank are checked
  against core 1's copy. Single-bit errors found by core reads are counted
  and written back.
- Double-buffered 2 x 2 KiB checkpoints with SECDED, captured with check
  bits from core 1's copy and restored as code words that each core's own
  copy decodes. The check bits also cover the buffer and the word index,
  the store's select, flag and word counts are held in two compared copies,
  every word is checked as it is captured, and a restore that meets an
  uncorrectable word ends in fail-stop.
- Duplicated recovery and resynchronization sequencer with a transient and
  permanent fault counter.
- A coprocessor port per core for a floating-point or vector unit. Each
  core reaches its own coprocessor through registered two-entry buffers,
  the coprocessor is reset with its core, and in lock mode both directions
  are compared with the core's other outputs, so a fault in one coprocessor
  is a mismatch (`doc/interface.rst`, section 12).
- Split-lock mode changes at run time.
- Exclusive accesses answered as normal ones in lock mode, where the block
  gives no exclusive support, and passed through unchanged in split mode.
- Fault unit with 64 two-rail sources, per-source reaction and injection.
  External alarm pairs are filtered, so that only two or more consecutive
  non-code cycles are an alarm.
- Interrupt and debug request lines carried to both cores through the skew
  line, with a hold line that ends at the resume after a recovery, or once
  a held non-idempotent access has been repeated. A line that fell since
  the last commit is shown low under that hold, so that a request raised
  again in a discarded epoch is served after the rollback.
- Core readies that depend only on credit and registered state.
- APB4 register block with double-stored safety fields, a parity per copy
  that lets an upset copy be reloaded from the good one, and a write-once
  lock, and a reference-clock watchdog and clock monitor. Each of their
  duplicated counters drives a rail of its own alarm pair, with a
  heartbeat that the core side checks, and every crossing between the two
  clocks has a delay bound in the constraints that the layout check reads.

## Running

The tools and the step each one runs are listed in `tools/README.rst`.

```
make lint       # Verilator, slang and the Verible format check
make test       # unit and top-level tests
make elab       # elaboration check for latches, loops and drivers
make mutants    # planted test bugs, dv/mutants/table.tsv
make coverage   # line, branch and cover-point coverage
make formal     # formal proofs and the mutant equivalence run
make stuckat    # stuck-at coverage of the self-test, CORES=3 for the 3-core build (outside CI)
make model      # protocol models of the commit buffer (outside CI)
make synth      # full-size synthesis at the slow corner (outside CI), CORES=3 for the 3-core build
make pnr        # layout of the whole block (outside CI)
make pnr-check  # reads the layout reports and fails on a missing one (outside CI)
make pnr-latency # port slack of a layout with the core_io latency moved (outside CI)
make eq         # equivalence of the netlist with the RTL (outside CI)
make gls        # netlist from unknown values through reset (outside CI)
make gls-top    # a top-level lockstep test on the netlist (outside CI)
```

CI runs `bash .ci/run`, which installs what it needs and runs `make lint
test elab mutants coverage formal stuckat`. A test or a missed target that
is listed in `doc/known_issues.rst` is reported but does not fail CI.
`make test` runs the top tests of both builds on the simulator, those that
use the testbench's stuck-fault force points on a 2-core harness of their
own, because those points slow every test compiled with them by about a
third (`doc/verification.rst`, section 8). The simulator builds no coverage
counters, so `make coverage` runs tests again on Verilator builds of its
own, one for each build, and merges the counts. It runs only the tests of
the ranked selection in `dv/coverage/selection.txt`, which hit every point
that the full run hits, and every test that the selection does not list
yet. `make coverage COV_ALL=1` runs every test and ranks them again.

One CI run may take 7,200 s, and it must fit on a machine with two cores.
Each check therefore has a share of that limit, given in the table below,
and `.ci/run` fails a check that runs longer than its share, even when the
check itself passed. The shares add up to 6,800 s. They were set from the
clean-clone run of `3857e55` on two cores in `doc/verification.rst`
(section 8.2), with room above each measured time. The coverage share
holds the estimate of that section for the ranked selection, and the test
share leaves room for new tests. The clean-clone run of `b31d976` on two
cores took 2,167 s in all, with every check well within its share. The run ends
with a line for each check and a line `N passed, N failed` that counts the
checks.

| Check | Share of the CI limit |
| --- | --- |
| `make lint` | 240 s |
| `make test` | 3,600 s |
| `make elab` | 20 s |
| `make mutants` | 800 s |
| `make coverage` | 1,000 s |
| `make formal` | 900 s |
| `make stuckat` | 240 s |

The block is laid out whole by `make pnr`, from `syn/config.mk` and
`syn/hwd_dcls.sdc`, with no reduced sizes and the macros at the fixed
positions of `syn/macro_place.tcl`.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, core integration contract, register map, fault sources, ordering rules, targets |
| `doc/architecture.rst` | units and their interfaces |
| `doc/verification.rst` | test plan, coverage and how targets are measured |
| `doc/formal.rst` | formal proofs and their depths |
| `doc/stuckat.rst` | stuck-at measurement of the self-test |
| `doc/physical.rst` | memories, constraints, layout, equivalence and gate-level runs |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/known_issues.rst` | failing tests, missed targets, unfinished parts and weaknesses |

## Measured results

Each figure below names the make target that measured it. Figures that miss
the specification's target are also listed in `doc/known_issues.rst`.

| Item | Specification's target | Measured | Measured by |
| --- | --- | --- | --- |
| Unit and top-level tests, 2-core build | all pass | 653 of 653 passed (161 unit, 492 top) on commit `d1ce121`, with the 97 3-core tests beside them (750 of 750), in a clean-clone CI run on 8 cores | `make test` |
| Top-level tests, 3-core build | all pass | 97 of 97 passed on commit `d1ce121` | `make test` (`dv/tests/cases/top3.list` and the `top3` rows of the other lists) |
| Planted test bugs (54 one-line mutants, 18 of them in the 3-core logic and 6 in the coprocessor port) | every one killed, at most two waived | 52 killed, 2 waived as proved equivalent (M23, M31), on commit `d475435` | `make mutants`, `make formal`, `dv/mutants/run.py` with the row ids |
| Line and branch coverage of the RTL, both builds merged | at least 90% each, every cover point hit | lines 99.9% (1,417 of 1,418), branches 99.6% (1,094 of 1,098), 51 of 51 cover points hit by all 675 tests of both builds on commit `2804185` (`make coverage COV_ALL=1`); the ranked selection of 26 tests that `make coverage` runs was chosen to hit the same points, and with the 74 tests not yet ranked it gave lines 99.9% (1,423 of 1,424), branches 99.6% (1,110 of 1,114) and 51 of 51 cover points in the CI run of `d1ce121` | `make coverage` |
| Outputs fenced after the first mismatching output | skew + 3 cycles | 3, 4, 5, 6 cycles at skews 0 to 3, every injection outside a self-test window | `make test` (`top.perf.fence_s0` to `_s3`) |
| Recovery, full undo log (512 entries), 2 KiB checkpoint | 1,500 cycles plus AXI drain | 834 cycles at skew 1, 838 at skew 3, drain 0 | `make test` (`top.perf.recovery_s1`, `_s3`) |
| Interrupt hold after a recovery, no access to repeat | 1,500 cycles plus drain (the specification's bound) | 102 cycles at skew 1, 81 at skew 3 | `make test` (`top.chan.irq_after_recovery_s1`, `_s3`) |
| Forward recovery with three cores, from the first mismatching output to the resume | 1,500 cycles plus the wait for transfers accepted before the halt | 678 cycles for an output flip in core 0 and 667 in core 1, with the 38-cycle self-test in the recovery | `make test` (`top3.transient_axi_c0`, `top3.transient_state_c1`) |
| Epoch stall at the default timer on the stall workload | at most 3% | 2.14% (2-core), 2.48% (3-core), each over 60,000 operations and ten epochs | `make test` (`top.perf.stall`, `top3.stall`) |
| Commit-buffer throughput (W ingress, release, R) | one beat per cycle | 1.00, 1.00, 1.00 beats per cycle | `make test` (`unit.cbuf.throughput`) |
| Single stuck-at faults detected in one self-test period, 2-core build | at least 99% | 99.10% of 47,920 with 591 compared bits, met with 46 faults to spare (99.05% of 41,056 at 380 bits before) | `make stuckat` |
| Single stuck-at faults detected in one self-test period, 3-core build | at least 99% | 99.40% of 66,904 in the comparator trees and majority, the verdict stage and the fence of copy 0, with 591 compared bits per core and the 38-cycle 3-core self-test (99.37% of 43,144 at 380 bits before) | `make stuckat CORES=3` |
| Formal proofs | every proof decided | every task passes, the coprocessor buffer's order, gating, hold and throughput by a full proof, and the split ports' fail-stop strobe cut, dropped AR, burst lengths and drain bound by induction; the commit buffer's order properties are proved by induction on a 2-descriptor buffer, and its data and release-bound tasks are bounded at depths 13 to 30, short of the longest release path (about 50 cycles), missed | `make formal` |
| Core clock, RTL of commit `55396bc`, 2-core build, after layout | 425 MHz (2,353 ps), no negative setup or hold slack at WC and BC | setup +163.2 ps (WC), hold +45.3 ps (BC); outputs +183.0 ps setup (WC), +34.3 ps hold (BC); -49.3 ps before buffer repair in synthesis, 199,495 cells | `make synth` (3 threads), `make pnr`, `make pnr-check` |
| Reference clock and crossings, RTL of commit `55396bc`, 2-core build, after layout | 50 MHz, every crossing bounded | setup +13,379.5 ps, hold +76.8 ps; worst crossing slack +2,106.9 ps, no unconstrained crossing endpoint | `make pnr`, `make pnr-check` |
| Layout, RTL of commit `55396bc`, 2-core build | every net routed, no router DRC violation | 295,018 nets routed, none unrouted, 0 DRC violations, 288,663 cells and 56 macros; layout check passed | `make pnr`, `make pnr-check` |
| Equivalence of the netlists with the RTL, RTL of commit `55396bc`, 2-core build | proved | synthesized and routed netlists proved, registers matched freely | `make eq` |
| Gate level, RTL of commit `55396bc`, 2-core build | one top-level test passes, control outputs known after reset | `top.lock.smoke_s1` passes on the synthesized and the routed netlist, and on both every control output is known after reset from unknown values | `make gls-top`, `make gls` |
| Core clock, RTL of commit `55396bc`, 3-core build, after layout | 425 MHz (2,353 ps), no negative setup or hold slack at WC and BC | setup +170.1 ps (WC), hold +50.9 ps (BC); outputs +147.2 ps setup (WC), +41.1 ps hold (BC); -66.1 ps before buffer repair in synthesis, 214,009 cells | `make synth CORES=3` (3 threads), `make pnr CORES=3`, `make pnr-check CORES=3` |
| Reference clock and crossings, RTL of commit `55396bc`, 3-core build, after layout | 50 MHz, every crossing bounded | setup +13,479.1 ps, hold +76.0 ps; worst crossing slack +2,018.1 ps, no unconstrained crossing endpoint | `make pnr CORES=3`, `make pnr-check CORES=3` |
| Layout, RTL of commit `55396bc`, 3-core build | every net routed, no router DRC violation | 306,921 nets routed, none unrouted, 0 DRC violations, 300,514 cells and 56 macros; layout check failed on the `core_io` latency alone (tree at WC 401.6 ps to 477.1 ps, latency 387 ps), missed; read at 401.6 ps, every port slack stays positive (output hold +26.5 ps at BC) | `make pnr CORES=3`, `make pnr-check CORES=3`, `make pnr-latency CORES=3` |
| Equivalence of the netlists with the RTL, RTL of commit `55396bc`, 3-core build | proved | synthesized and routed netlists proved, registers matched freely | `make eq CORES=3` |
| Gate level, RTL of commit `55396bc`, 3-core build | one top-level test passes, control outputs known after reset | `top3.smoke` passes on the synthesized and the routed netlist, and on both every control output is known after reset from unknown values | `make gls-top CORES=3`, `make gls CORES=3` |
| CI run, clean clone, 8 cores | 30 minutes (the requirements' aim) | 23 min 22 s on commit `d1ce121` (empty HOME, 8,136 s of processor time), every check passed, 750 of 750 tests; 23 min 3 s and 8,753 s of processor time on `a7d0463` a day earlier (section 8.2 of `doc/verification.rst`) | `bash .ci/run` |
| CI run, 2 cores | within the 7,200 s limit, 90 minutes aimed at | 74 min 1 s (4,441 s) on commit `59d007b` (clean clone, empty HOME, `taskset -c 6,7`, other work on the other six cores), every check passed, each within its share; not measured for the present commit (section 8.2 of `doc/verification.rst`) | `bash .ci/run` under `taskset -c 6,7` |

Both builds of commit `55396bc` were laid out, proved equal to their
synthesized and routed netlists and run at gate level, in the rows that
name it (`doc/physical.rst` section 1.4.10). Every slack of both builds is
positive at both corners. The 2-core build passes the layout check, and the
3-core build fails it on the `core_io` latency alone, which lies below its
extracted clock tree. The later commits change only assertions, the
testbench and documents. No ECO or metal-change script exists, so none is
kept. The targets still missed and every known weakness
are listed in `doc/known_issues.rst`.

The synthesis slack before buffer repair moves with the thread count and
with small RTL edits (an earlier run of the corrections alone gave
-105.2 ps), and only layout figures are signed off.

`doc/physical.rst` gives the layout settings, the causes of the DRC
violations of earlier layouts and of the reset paths to the outputs, and
the synthesis steps of the commit buffer's merge.
