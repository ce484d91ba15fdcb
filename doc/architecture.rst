=================================
Hawea-DCLS Architecture
=================================

1. Units
========

The block is built from the units in the table below. Each is a module of
its own in ``rtl/``, split into submodules where it grows past about 600
lines of logic. Shared types, widths and fault-source numbers are in
``hwd_pkg``.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Module
     - Instance
     - Contents
   * - Port packing
     - ``hwd_ports``
     - ``u_ports``
     - pins of cores 0 to 2 and both system ports packed into the bundles of the units, port gates, core 2 outputs tied to 0 with two cores
   * - Channel port unit
     - ``hwd_chan``
     - ``u_chan``
     - core-facing ports, skew lines, output staging, forward pipeline, credits, per-core TCM decoders, region decode
   * - Duplicated comparator
     - ``hwd_cmp``
     - ``u_cmp``
     - two copies with input registers, two-rail trees and alarm registers, self-test
   * - Fence gate
     - ``hwd_fence``
     - ``u_fence``
     - two fence copies, admission, gate probe, fail-safe pins
   * - Epoch commit buffer
     - ``hwd_cbuf``
     - ``u_cbuf``
     - ingress, descriptors and beat ring, early B, release, overlap check and merge, replay slot
   * - TCM controller
     - ``hwd_tcm``
     - ``u_tcm``
     - 8 banks, SECDED, read-modify-write, forwarding, scrubber, undo log and filter
   * - Checkpoint engine
     - ``hwd_ckpt``
     - ``u_ckpt``
     - two 256-word buffers with SECDED, capture, commit, restore
   * - Sequencer
     - ``hwd_rsq``
     - ``u_rsq``
     - two sequencer copies (``u_seq0``, ``u_seq1``), epochs, self-test scheduling, recovery, mode changes, counters
   * - Split-lock controller
     - ``hwd_split``
     - ``u_split``
     - system port routing and output stages per mode
   * - Fault unit
     - ``hwd_fcu``
     - ``u_fcu``
     - 64 dynamic two-rail leaves, one checker tree per reaction, status, injection
   * - Register block
     - ``hwd_regs``
     - ``u_regs``
     - APB4, double-stored safety fields, locks
   * - Watchdog and clock monitor
     - ``hwd_wdt``, ``hwd_clkmon``
     - ``u_wdt``, ``u_clkmon``
     - reference-domain counters and crossings
   * - Triple-core voting (``CORES`` = 3, section 9)
     - generate blocks in the units above (section 9.1)
     - in the instances above
     - third core's ports, majority instances, per-core comparators and
       verdict, masks, forward recovery and retirement

The top (``hwd_dcls``) holds the reset stage, the instances of these units
and the block-level assertions. The core and system port pins pass through
``hwd_ports``, which holds no register and also gates the APB ready and
error outputs. The clock, reset, APB request, alarm and interrupt pins go
to their units directly. Core 2's interrupt and debug request inputs reach
no unit in either build, because the lock-mode request source is core 0 or
core 1. They carry the ``maybe_unused`` attribute, so that the lint still
reports any other unused port in both builds.

The top takes a parameter ``CORES``, 2 by default or 3. The triple-core
configuration adds no unit of its own. It adds a third core's ports, voting
and forward recovery to the units above, and is described in section 9
(``arch_tmr.rst``).

RAMs sit behind ``hwd_ram_sp`` and ``hwd_ram_1r1w``, which tile the ASAP7
``fakeram7`` and ``fakeregfile`` macros. Synchronizers sit behind
``hwd_sync``. The SECDED encoder and decoder (``hwd_secded_enc``,
``hwd_secded_dec``) and the two-rail checker cell (``hwd_tr_cell``) are
shared leaves.

1.1 Lock-mode timing
--------------------

The lockstep path follows one timing convention, which every unit on it
assumes.

* Core 0 makes a handshake on cycle t. Core 1 makes the same handshake on
  t + S, because every input of core 1 is core 0's input delayed by S.
* The channel presents core 0's output vector, delayed by S, beside core
  1's live vector at cycle t + S. The vector is every core output plus the
  readies, valids and coprocessor results that the block gave core 0
  (591 bits).
* Each comparator copy registers both vectors (t + S + 1), reduces the
  pairs (a, not b) through a two-rail tree with one pipeline register
  (t + S + 2) and registers the alarm (t + S + 3).
* The fence admits a transfer only while both fence copies are open and
  both alarm registers hold a code word. Admission is combinational from the
  alarm registers, so the mismatching transfer itself never leaves. The
  fence copies close at t + S + 4.
* The channel forwards each transfer to its consumer at t + S + 3. The
  consumers never stall this path. The channel gives core 0 a ready only
  while it holds a credit, and each consumer returns one credit for each
  entry it frees from its ingress FIFO.
* Write data carries SECDED check bits and addresses carry a parity bit,
  both computed from core 1's copy, and the commit buffer checks them where
  the data leaves the block.

Fault sources travel as two-rail pairs. A code word (the two rails differ)
means no error.

1.2 Fault campaign forcing points
---------------------------------

The testbench holds nets stuck with ``force`` at the points in the table
below. Each is the net that its consumers read.

.. list-table:: Forcing points
   :header-rows: 1

   * - Net
     - Fault
   * - ``u_cmp.o_alarm[k]``
     - comparator copy k stuck at equal or at mismatch
   * - ``u_fence.o_open[k]``
     - fence copy k stuck open
   * - ``u_fence.o_admit[k]``
     - admission of fence copy k stuck closed
   * - ``u_fcu.g_select[i].g_react[r].select``
     - reaction select of source i for reaction r stuck at 0 or 1
   * - ``u_fcu.g_leaf[i].inject``
     - injection gate of source i stuck at 0
   * - ``u_rsq.u_seq0.o_core_rst_n``, ``u_rsq.u_seq1.o_core_rst_n``
     - one sequencer copy's reset release stuck
   * - ``u_tcm.issue_wdata[k]``
     - bit k of the TCM write data (core 0's copy) stuck on its way to the
       banks' data bits
   * - ``u_tcm.copy_wdata[k]``
     - bit k of core 1's TCM write data stuck on its way to the banks'
       check-bit encoders

.. include:: arch_chan.rst

.. include:: arch_cmp.rst

.. include:: arch_cbuf.rst

.. include:: arch_tcm.rst

.. include:: arch_rsq.rst

.. include:: arch_split.rst

.. include:: arch_regs.rst

.. include:: arch_tmr.rst
