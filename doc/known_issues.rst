1. Known issues
===============

Every test that is known to fail is listed here with its reason, together
with every missed target, every feature not yet built and every weakness
found by a probe or by reasoning.

1.1 Failing tests
-----------------

The following table gives each failing test by name and the reason it fails.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - (none)
     - Every test in ``dv/tests/cases/*.list`` passed in the last ``make test``.

1.2 Missed targets
------------------

The targets that are not met, or not yet measured, are listed in the table
below with the best figure and the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Best figure
     - Status
   * - At least 99% of single stuck-at faults in the comparators, fence gates
       and alarm trees detected within one self-test period
     - 82.47% (``make stuckat``)
     - Missed after two rounds of design changes. The comparator tree reaches
       99.41% and the fault unit's reaction trees 99.51%. The fault unit's
       reaction-configuration logic, fixed during a self-test, and the
       fence's closed-copy faults keep the rest below target. The causes are
       listed in the stuck-at report.
   * - 425 MHz core clock at the ASAP7 slow corner
     - see the README (``make synth``)
     - Synthesis reports negative setup slack before buffer repair on the
       commit buffer's ring read address, which drives 48 macros. Its own
       layout estimate, with buffering, meets the clock. The path has not
       yet been pipelined, and ``make pnr`` has not been run.
   * - 90% line and branch coverage
     - not measured
     - ``make coverage`` is not yet enabled and fails when called.
   * - Formal proofs of the commit buffer with a 4-entry buffer
     - depth 14 of 30, undecided
     - The sequencer, comparator and fence proofs pass (``make formal``).
       The commit-buffer job, built with 4 bursts and 16 beats, reached
       depth 14 of its 30-step bounded check with no counterexample and
       then hit its 600-second limit, so it is undecided and ``make formal``
       fails.

1.3 Features not yet complete
-----------------------------

The following parts are built only in part.

* Descriptors in the commit buffer carry parity with detection, not SECDED,
  and the ring pointer and byte range stored with each descriptor are not
  covered.
* A stuck bit in TCM write data between the compare point and the SECDED
  encoder gives both cores the same wrong word. The check of each stored
  code word against core 1's compared copy is not built.
* The replay slot's SECDED has no double-bit injection test.
* The design-review case of a gathered store burst held at the high-water
  mark and then rolled back has no directed test. The program model keeps
  its gather buffer in its saved state, and random tests with recoveries
  run it, but none forces that exact order.
* The Murphi model covers the commit buffer's messages only. The
  cycle-level model of its pipeline was not written, and its three hazards
  were found by the unit testbench instead.

* The release steps after synthesis have not been run: ``make pnr`` (place
  and route at both corners), the equivalence check of the routed netlist
  against the RTL, which is not yet wired to a make target, and the
  gate-level run of the synthesized netlist from unknown values.

1.4 Weaknesses
--------------

* The scrub write-back cancel has no test that can fail without it,
  because the pending-write forwarding already gives the right result.
* Unit testbenches start from unknown values in the simulator, not from a
  random state. The top-level harness starts from a random state.
* The duplicated copies (comparator, fence, fault-unit roots, register
  double storage, sequencer) survive synthesis only through ``keep``
  attributes. A flow that drops them merges the copies silently.
* At the reduced commit-buffer size of 4 bursts and 16 beats the unit test
  ``narrow_wrap`` does not fit, so that size is not covered by it.
