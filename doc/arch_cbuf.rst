4. Epoch Commit Buffer
======================

The commit buffer (``hwd_cbuf``) holds the compared write bursts of the open
epoch until the epoch closes with a clean checkpoint, then writes them to
system port 0 in arrival order. It answers every write with an early B once
the last beat is stored, and it merges held bytes into the data of every read
that overlaps a held or unacknowledged burst. The unit is split into an
ingress and top level (``hwd_cbuf``), the descriptor table with the beat ring
writes and early B (``hwd_cbuf_write``), the release engine
(``hwd_cbuf_release``) and the read path (``hwd_cbuf_read``). The flop FIFO
(``hwd_cbuf_fifo``) and the burst geometry functions (``hwd_cbuf_pkg``) are
shared by the three.

4.1 Storage
-----------

The storage of the unit is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Store
     - Size
     - Protection
   * - Ingress FIFOs (AW, W, AR)
     - 8, 16, 8 entries, flops
     - AW and AR parity, W check bits, both from core 1's copy
   * - Burst descriptors
     - 64, flops
     - AW parity, checked at the system port
   * - Beat ring
     - 512 x 80 bits, 1R1W RAM
     - SECDED per beat, checked at the system port and in the merge
   * - Merge windows, held bytes
     - 8 x 16 x 72 bits, 1R1W RAM, byte mask in flops
     - SECDED per word
   * - Merge windows, system data
     - 8 x 16 x 74 bits, 1R1W RAM
     - SECDED per beat, formed as the data arrives

Descriptors are used as a ring in arrival order. Five pointers divide it: the
oldest burst not freed, the next burst to release, the first unreleased
burst, the burst taking W beats, and the next free descriptor. The beats of
consecutive bursts take consecutive ring places, so the W ingress writes the
ring through a running pointer.

4.2 Writes and early B
----------------------

A write address takes a descriptor and ring places for its beats as soon as it
reaches the head of its FIFO. Its beats are written to the ring one a cycle,
and the burst counts as stored when its last beat is written. The early B
leaves in arrival order over all IDs, so AXI per-ID order holds without a
per-ID search. A B that the channel has not yet taken stays stable.

4.3 Commit, discard and release
-------------------------------

``i_commit`` moves the release boundary to the youngest burst. Every burst of
the epoch must be complete at that moment, which the halt before the close
guarantees. ``i_discard`` moves the youngest pointer back to the release
boundary, drops the B responses not yet given and flushes the ingress FIFOs
one entry a cycle, each with its credit.

The release engine takes released bursts in arrival order into a candidate
register and sends each with its own ID. Up to 8 writes can wait for their B.
A burst waits while it overlaps a burst still waiting for its B under another
ID, because the interconnect may complete the two in either order. Same-ID
bursts are ordered by the interconnect. The beats are read from the ring into
a four-entry FIFO whose head is the W output register. Its check bits are
tested there, a beat with an uncorrectable error leaves with zero strobes and
raises ``o_src_port``, and a corrected one raises ``o_src_ce``. The AW parity
is tested in the AW output register. A system B marks the oldest burst with
its ID acknowledged, and the oldest burst is freed once it is acknowledged and
no read has it pinned. An error response raises ``o_src_werr``.

4.4 Reads and merge
-------------------

Every read takes a merge window, reserved through the read credit, and goes to
the system at once with the window number as its ID. Returning beats are
written to the window's system data RAM whatever their order. A read is
checked only after every write beat that arrived before it has been stored.
Its overlap check (stage 1) compares its byte range with every stored
descriptor older than the read, and the hits are pinned. Freeing waits while
a compare is in stage 1, so a burst cannot leave between the compare and its
pin. Bursts that complete after the read arrived are left out of the check.

The merge engine copies the pinned bursts of each read oldest first into the
window's held RAM by read-modify-write, with a bypass of the word written in
the cycle before, and sets the byte mask. A burst is unpinned after its last
beat has been read. The held RAM and the system data RAM are read together on
the way out, and bytes with the mask set win. Reads return to the channel in
the order of their checks, one beat a cycle, with ``last`` and the response of
the system beat.

The window slot of a word is bits 6 to 3 of its address. A burst covers at
most 16 consecutive words, modulo the wrap for WRAP bursts, so no two words of
one read share a slot. Narrow, INCR, WRAP and FIXED bursts are handled
byte-exactly on both sides.

4.5 Ports
---------

The ports beyond those of the unit interface table are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Port
     - Direction
     - Use in this unit
   * - ``o_sys.ar.id``
     - out
     - Window number of the read, not the core's ID
   * - ``o_sys.b_ready``, ``o_sys.r_ready``
     - out
     - Always 1, because every burst and every window has room for its answer
   * - ``o_ni_busy``
     - out
     - A burst or read marked non-idempotent is still in the buffer
   * - ``o_src_replay``
     - out
     - Always code, because the replay slot is not built

4.6 Limits of this version
--------------------------

Non-idempotent accesses take the buffered path, and the replay slot is not
built. Descriptors carry AW parity, which is checked only at the system port.
During a recovery the drain drops every read, a non-idempotent one included.

4.7 Results
-----------

The unit testbench measured the figures in the following table.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Path
     - Target
     - Measured
   * - W ingress, 16 bursts of 16 beats
     - 1 beat a cycle
     - 1.00
   * - Release to the system port
     - 1 beat a cycle
     - 1.00
   * - R to the channel, 32 reads of 16 beats
     - 1 beat a cycle
     - 1.00
