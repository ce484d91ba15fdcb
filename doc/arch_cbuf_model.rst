4A. Commit Buffer Protocol Model
================================

The ordering and ownership rules of the commit buffer were checked with a
Murphi model of its messages (``dv/murphi/cbuf_msg.m``) before the RTL was
written. The model is run by ``make model`` with rumur, and its C output is
compiled with ``-O2 -mcx16``. A message that a state does not expect is an
assertion failure. Fields that a state does not use are left undefined, so
that they do not multiply the states.

4A.1 Size
---------

The model runs at the sizes in the following table, the smallest at which
requests collide.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Item
     - Size
     - Reason
   * - AXI IDs
     - 2
     - Same-ID and other-ID pairs (symmetric)
   * - Descriptors
     - 3
     - A released, a held and a filling burst at once
   * - Beat ring places
     - 3
     - Two bursts of 2 beats do not fit, so ring space is contended
   * - Memory words
     - 2
     - Bursts of 1 and 2 beats overlap partly
   * - Outstanding reads and windows
     - 2 (symmetric)
     - Two reads of one ID, one overlapping
   * - Outstanding core writes
     - 2
     - A non-idempotent write followed by a buffered write of the same ID
   * - Released writes at the system
     - 2
     - Two overlapping bursts under different IDs in flight
   * - Non-idempotent accesses
     - 1 per epoch, read or write
     - Collected, sent, answered, replayed

4A.2 Behaviour modelled
-----------------------

The core issues writes and reads with IDs, and a non-idempotent access once
the buffer is empty. W beats are taken in address order. The buffer gives the
early B, keeps descriptors and ring places in arrival order, pins the bursts
that a read overlaps and copies them into the read's window oldest first. A
commit releases every held burst. The release engine sends released bursts in
order, at most two outstanding, and holds a burst that overlaps an
unacknowledged burst of another ID. The system completes writes of different
IDs in any order and those of one ID in order, and it serves reads at any
time. A mismatch discards the open epoch, drops the reads in flight and
resets the core, which restarts once the drain is complete and then repeats a
non-idempotent access that was answered.

4A.3 Properties
---------------

The properties checked are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Property
     - Form
   * - Ownership
     - No descriptor or ring place is taken twice or freed twice, ring places
       match the descriptors, nothing is freed before its system B or while
       pinned, and the merge reads only stored bursts
   * - Data
     - Every read returns the value of the youngest burst stored before the
       read's check, or memory
   * - Order
     - B and R reach the core in AXI per-ID order
   * - Release
     - Bursts leave in arrival order and only after their commit, and once
       every burst is acknowledged the memory equals the committed image, so
       nothing discarded was written and overlapping bursts landed in order
   * - Non-idempotent access
     - Sent at most once per epoch
   * - Progress
     - From every state the buffer can drain completely with the core running
       (liveness)

4A.4 Results
------------

The model runs clean on the sizes above. The run is given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - States
     - 1,053,203
   * - Time
     - 37 s on 8 threads

Each check was shown to fail on a model with the matching rule removed. These
counterexamples are directed tests of the unit testbench, as given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Rule removed
     - Counterexample
     - Test
   * - Freeing waits for the pins
     - A read of a released burst whose B arrives before the merge copies it
       returns stale data
     - ``unit.cbuf.pin_before_merge``
   * - Overlapping release waits for the older B
     - Two overlapping released bursts under different IDs land in the wrong
       order
     - ``unit.cbuf.release_order``
   * - A discard clears the pins of dropped reads
     - The merge reads a discarded descriptor
     - ``unit.cbuf.discard_during_merge``

4A.5 Decisions
--------------

The model fixed the following rules of the design.

1. B responses leave in arrival order over all IDs, with the non-idempotent
   write in its place. This is stricter than AXI per-ID order and needs no
   per-ID search.
2. R data leaves in the order of the reads' checks over all IDs. The window of
   each read holds its system data, so the system may answer in any order.
3. Pins are one bit per read and descriptor, not counts. A discard clears
   every pin, because a late unpin of a dropped read would otherwise release
   a descriptor that had been reused.
4. Released bursts are always the oldest, so a discard only moves the youngest
   pointer back to the release boundary.
5. A non-idempotent read answered after a discard is kept in the replay slot,
   and the cores restart only once it is in.
6. A commit needs every burst of the epoch complete, which the halt before the
   close guarantees.

4A.6 What the model leaves out
------------------------------

The model stores the beats of a burst in one step and applies a system write
with its B, because a read in between takes the same bytes from the merge. A
burst writes its length as data, so the two overlapping burst shapes can be
told apart but two bursts of one shape cannot. These three cuts brought the
run from over five minutes to under one. It
has one byte lane per word, so strobes, narrow and wrapping bursts are left to
the testbench. Reads cover the second word only. SECDED, parity, high water,
credits and the fence are not modelled. No cycle-level model of the pipeline
was written. Its hazards were found by the unit testbench instead and fixed
in the RTL: a read must skip bursts completed after it arrived
(``unit.cbuf.later_write_not_merged``), freeing must wait while a compare is
in flight, and back-to-back merges of one word need the mask and data of the
write in flight.
