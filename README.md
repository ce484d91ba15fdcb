# Hawea-DCLS

Hawea-DCLS is a dual-core lockstep and rollback safety subsystem written in
SystemVerilog. It wraps two external 64-bit cores as one delayed-lockstep
channel with a skew of 0 to 3 cycles, compares every core output in two
independent comparators before it can leave, holds external writes in an
epoch commit buffer until a clean checkpoint, and logs TCM writes for undo.
The target is the ASAP7 flow with a 425 MHz core clock and a 50 MHz
reference clock.

```
            core 0                     core 1 (inputs delayed by S)
              |                           |
   +----------v---------------------------v-----------------------------+
   | hwd_chan: AXI/TCM ports, skew lines, output staging, credits        |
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
- Comparator and fence self-test at every epoch close and every 4,096
  cycles.
- Epoch commit buffer with 64 bursts in 4 KiB, released in AXI ID order
  after a clean checkpoint, with byte-exact merge of held writes into reads
  and non-idempotent regions.
- 128 KiB TCM with SECDED over data and address, scrubbing and a
  512-entry undo log.
- Double-buffered 2 x 2 KiB checkpoints with SECDED.
- Duplicated recovery and resynchronization sequencer with a transient and
  permanent fault counter.
- Fault unit with 64 two-rail sources, per-source reaction and injection.
- APB4 register block with double-stored safety fields and a write-once
  lock, and a reference-clock watchdog and clock monitor.

## Running

The tools and their versions are listed in `tools/README.rst`.

```
make lint      # Verilator and slang on the shipped build
make test      # unit and top-level tests
make elab      # synthesis elaboration check for latches, loops and drivers
make model     # protocol models of the commit buffer
make synth     # full-size synthesis at the slow corner
make stuckat   # stuck-at coverage of the checker trees, fence and fault unit
make formal    # formal proofs (the commit-buffer job is still undecided)
make mutants   # planted test bugs of the enabled units
```

CI runs `bash .ci/run`, which installs what it needs and runs
`make lint test elab` and the mutants of the units that have joined.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, core integration contract, register map, fault sources, ordering rules, targets |
| `doc/architecture.rst` | units and their interfaces |
| `doc/verification.rst` | test plan and how targets are measured |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/known_issues.rst` | failing tests, missed targets and features not yet built |

## Measured results

Each figure below names the make target that measured it. Figures that miss
the specification's target are also listed in `doc/known_issues.rst`.

| Item | Specification's target | Measured | Measured by |
| --- | --- | --- | --- |
| Unit and top-level tests | all pass | 115 passed, 0 failed | `make test` |
| Planted test bugs (30 one-line mutants, `dv/mutants/table.tsv`) | every one killed, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| Outputs fenced after the first mismatching output | skew + 3 cycles | 3, 4, 5, 6 cycles at skews 0 to 3, every injection outside a self-test window | `make test` (`top.perf.fence_s0` to `_s3`) |
| Recovery, full undo log (512 entries), 2 KiB checkpoint | 1,500 cycles plus AXI drain | 821 cycles at skew 1, 825 at skew 3, drain 0 | `make test` (`top.perf.recovery_s1`, `_s3`) |
| Epoch stall at the default timer on the stall workload | at most 3% | 1.85%, one non-idempotent access costs one close of about 377 cycles | `make test` (`top.perf.stall`) |
| Commit-buffer throughput (W ingress, release, R) | one beat per cycle | 1.00, 1.00, 1.00 beats per cycle | `make test` (`unit.cbuf.throughput`) |
| Single stuck-at faults detected in one self-test period | at least 99% | 82.47% (comparator tree 99.41%), missed | `make stuckat` |
| Core clock, ASAP7 slow corner | 425 MHz (2,353 ps) | -1,059 ps before buffer repair on the commit buffer's ring read address; +49 ps by the synthesis layout estimate | `make synth` |
| Reference clock | 50 MHz | +18,064 ps | `make synth` |
| Size | | 131,109 cells, 27,191 registers, 81,149 um2 with 80 SRAM macros | `make synth` |

Formal proofs of the sequencer, comparator and fence pass (`make formal`);
the commit-buffer proof does not yet pass. The layout flow (`make pnr`) and
coverage (`make coverage`) have not been run.
