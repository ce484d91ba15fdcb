4. Epoch Commit Buffer
======================

The commit buffer (``hwd_cbuf``) holds the compared write bursts of the open
epoch until the epoch closes with a clean checkpoint, then writes them to
system port 0 in arrival order. It answers every write with an early B once
the last beat is stored, and it merges held bytes into the data of every read
that overlaps a held or unacknowledged burst. Non-idempotent accesses bypass the
buffer and run unbuffered through a replay slot. The unit is split into an
ingress and top level (``hwd_cbuf``), the descriptor table with the beat ring
writes and early B (``hwd_cbuf_write``), the release engine
(``hwd_cbuf_release``), the read path (``hwd_cbuf_read``) and the
non-idempotent path with its replay slot (``hwd_cbuf_ni``). The read path
holds the merge engine and the held bytes of the windows
(``hwd_cbuf_merge``). The flop FIFO (``hwd_cbuf_fifo``), the descriptor
decoder (``hwd_cbuf_desc_dec``) and the burst geometry functions and
descriptor types (``hwd_cbuf_pkg``) are shared by all of them.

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
     - AW and AR parity, W check bits over data and strobes, all from core
       1's copy
   * - Burst descriptors
     - 64 x 2 x 72 bits, flops
     - SECDED per word, check bits tested against core 1's AW parity
   * - Replay slot
     - 16 x 80 bits, 1R1W RAM, descriptor 2 x 72 bits in flops
     - SECDED per beat over data and strobes (or response), SECDED
       descriptor
   * - Beat ring
     - 512 x 80 bits, 1R1W RAM
     - SECDED per beat over data and strobes, checked at the system port
       and in the merge
   * - Merge windows, held bytes
     - 8 x 16 x 72 bits, 1R1W RAM, byte mask in flops
     - SECDED per word
   * - Merge windows, system data
     - 8 x 16 x 74 bits, 1R1W RAM
     - SECDED per beat over data and response, formed as the data arrives

The check bits of a W beat are formed in the channel from core 1's data,
with core 1's strobes folded in as eight further columns of weight 5 (the
address columns of ``hwd_secded_enc``). The strobes themselves are stored
from core 0's copy. Every decoder of a beat folds in the stored strobes, so
a strobe that differs from core 1's, or flips in storage, gives an even
syndrome and the beat counts as uncorrectable. A strobe error is detected
but never corrected. The replay slot folds the response of a read beat in
the same way, and the system data of a window folds in its response.

Descriptors are used as a ring in arrival order. Five pointers divide it: the
oldest burst not freed, the next burst to release, the first unreleased
burst, the burst taking W beats, and the next free descriptor. The beats of
consecutive bursts take consecutive ring places, so the W ingress writes the
ring through a running pointer.

The pointers that select a wide word in the cycle they are used also run as
one-hot copies beside their binary values. These are the read pointers of
the flop FIFOs, the B pointer, the next burst to release, the head window
of the read path and the window in merge. The head descriptor is selected
through the lower edge of the head mask. Each copy selects its word through
a single AND-OR level, and an assertion ties it to its binary pointer.

The ring read port is shared by the merge engine, which has it first, and
the release engine. The merge engine holds the port through every cycle of
a burst's beats, stalled or not, so the release grant comes from the merge
state register rather than from the held RAM stall. Its address fans out to every macro of the ring, so it
is taken from a register placed at the RAM input, and ring data arrive two
cycles after the request. Both readers keep one beat a cycle across the
extra stage.

4.2 Writes and early B
----------------------

A write address takes a descriptor and ring places for its beats as soon as it
reaches the head of its FIFO. Its beats are written to the ring one a cycle,
and the burst counts as stored when its last beat is written. The early B
leaves in arrival order over all IDs, so AXI per-ID order holds without a
per-ID search. A B that the channel has not yet taken stays stable. While a
non-idempotent write is waiting for its answer, every younger early B is
held, so a buffered write never overtakes an older unbuffered write of the
same ID.

The descriptor check of section 4.6 runs in the cycle after the descriptor
is taken. The last beat of a one-beat burst can be written in that cycle, so
its stored flag and its poison flag are set at the same clock edge, and the
B pointer and the read path never see a burst as stored before its check
has run. A free and a discard in the same cycle clear their stored flags
together.

The B pointer decodes both words of its descriptor. A descriptor that failed
its check, or whose range or attribute word is uncorrectable, gets no early
B. It raises ``o_src_ue`` when the B pointer reaches it, and its B waits 32
cycles, with every younger B behind it. The wait covers the fail-stop and
recover reactions, which reach the unit 4 cycles after the descriptor is
taken (``top.cbuf_check.aw_fault_failstop`` and
``top.cbuf_check.aw_fault_recover`` in ``make test``). What happens to the
burst then depends on the reaction of CBUF_UE, as given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Reaction of CBUF_UE
     - B of the failed descriptor
     - Burst
   * - Fail-stop (default)
     - Held for good while ``i_failstop`` is high
     - Never released
   * - Recover
     - Dropped by ``i_discard`` with the open epoch
     - Discarded, and written again after the rollback
   * - Log, interrupt or NMI
     - SLVERR under the stored ID, after the wait
     - Released at the commit with zero strobes, raising ``o_src_port``

The SLVERR B is given because a core halts for the epoch close only after
its accepted writes have their B, and it would otherwise never reach the
close. The stored ID is taken as written, without correction, as the
specification requires for a poisoned descriptor.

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
a four-entry FIFO whose head is the W output register. The beats in the two
ring read stages count against its room. The check bits of a beat are tested
in the output register, a beat with an uncorrectable error leaves with zero
strobes and raises ``o_src_port``, and a corrected one raises ``o_src_ce``.
The candidate register takes the descriptor through its decoder, as
described in section 4.6, and keeps core 1's AW parity beside the decoded
AW. Every beat of a burst whose descriptor is uncorrectable or poisoned, or
whose decoded AW fails core 1's parity in the candidate register, leaves
with zero strobes. The burst is still sent, because the core already has
its B. The AW output register tests the address against core 1's parity as
it leaves, and a difference, or an uncorrectable or poisoned descriptor,
raises ``o_src_port``. A system B marks the oldest burst with
its ID acknowledged, and the oldest burst is freed once it is acknowledged and
no read has it pinned. An error response raises ``o_src_werr``.

Under fail-stop the W output register keeps a presented beat unchanged
until its handshake, and the strobes are zeroed from the next beat on. The
replay slot's W output follows the same rule.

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

Each entry of the AR FIFO keeps two counts beside the read. The first is
loaded with the number of write beats queued ahead of the read and counts
down as beats leave the W FIFO. The read is ripe when it reaches zero. From
then on the second counts the bursts stored in the buffer, and it stops at
its largest value (127). Neither count wraps, so a read that waits behind a
stalled system AR stays ripe and keeps its place however many beats and
bursts follow it. Non-idempotent beats leave the W FIFO without a
descriptor, so they count against the first count only.

The merge engine copies the pinned bursts of each read oldest first into the
window's held RAM by read-modify-write, and sets the byte mask. Each burst
takes three cycles before its first beat: the oldest pin is picked, its
descriptor fetched into a register, and the descriptor decoded and checked
against the read. The beats then run in five stages, given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Action
   * - m0
     - Ring request and held RAM read of the slot
   * - m1
     - Held word decoded and registered
   * - m2
     - Ring beat decoded and registered, byte mask of the slot taken, and
       the source of every byte chosen
   * - m3
     - Held word and ring beat merged and encoded, byte mask written
   * - m4
     - Held RAM written from the first bypass register

The held RAM read misses the words written in the four cycles before m3,
so those are taken from four bypass registers, the youngest first. The
address compares against the bypass registers are made in m2, and each byte
then takes one of the ring beat, a bypass register, the held word or zero.
The byte mask is taken in m2 with the mask of the merge in m3 merged in. A
ring beat that fails its check merges no byte and raises ``o_src_ue``. A
burst is unpinned after its last beat has been requested, and the window is
marked merged only once its last merge write has landed. The held RAM and
the system data RAM are read together on the way out, and bytes with the
mask set win. Reads return to the channel in the order of their checks, one
beat a cycle, with ``last`` and the response of the system beat.

The window slot of a word is bits 6 to 3 of its address. A burst covers at
most 16 consecutive words, modulo the wrap for WRAP bursts, so no two words of
one read share a slot. Narrow, INCR, WRAP and FIXED bursts are handled
byte-exactly on both sides.

4.5 Non-idempotent accesses
---------------------------

A transfer forwarded with ``ni`` set arrives as the first operation of a new
epoch, after the close has released and acknowledged every older write. It
runs unbuffered, and its response is kept in the replay slot
(``hwd_cbuf_ni``). The slot serves one such access per epoch.

The slot keeps the AW or AR in the two-word descriptor code of section 4.6,
with the first byte, last byte and ring fields at zero, and decodes it
wherever it is used. A single error is corrected and raises ``o_src_ce``
when a repeat is compared with the slot and when the access is sent. An
uncorrectable descriptor raises ``o_src_ue`` at those points. A repeat then
counts as a difference, and a write sent with it leaves with zero strobes
and raises ``o_src_port``, as for a failed parity test. The AW is
registered as it is sent.

A write is taken from the head of the AW FIFO by the slot, and its beats are
collected whole. Its AW is sent only after the last beat has arrived, and
only when the release engine is idle. The slot then owns the system write
channels until its B arrives. The beats leave through a four-entry output
queue, one a cycle, with the same SECDED check and zero-strobe rule as
released beats. The B goes to the cores from the slot, and younger early B
responses wait until it has been given.

A read takes a merge window and runs through the read path like any other
read, so it keeps the window number as its system ID and its place in the
R order. Its R beats are also copied into the slot, one cycle after they
arrive, with SECDED formed from a register on the system R input. The
access therefore counts as outstanding (``o_ni_busy``) until the cycle after
its last R beat.

The slot stays valid until the next ``i_commit``, with one exception. The
close that admits the held access again after a recovery commits an empty
epoch, and the slot must survive it. A recovery that finds the slot valid,
or its access outstanding, therefore keeps the slot through the following
commits until the next non-idempotent access has been taken. ``o_ni_wait``
is high while the slot is kept this way, from the cycle after
``i_discard`` to the cycle after the repeat is taken from the FIFO head,
and the sequencer holds the cores' requests off until it falls. An access
still outstanding at the system when ``i_discard`` arrives keeps going, and
its response is stored in the slot but not given to the cores.
``o_drained`` stays low while it is outstanding, so the drain waits for it
within the sequencer's timeout. A write cut short by the discard is
dropped, and nothing of it has reached the system.

The slot beats carry SECDED. A write beat that fails its check when it is
sent leaves with zero strobes and raises ``o_src_port``. A read beat that
fails when the slot answers a repeated read leaves as SLVERR with zero data
and raises ``o_src_ue``. A corrected beat raises ``o_src_ce`` in both cases.

When the cores repeat the access after the rollback, it is answered from
the slot without being sent. A repeated read is taken from the AR FIFO by
the slot instead of the read path, and younger reads wait until its beats
have been returned. The descriptor (every AXI field) is compared with the
slot when the access is taken, and each beat of a repeated write with the
stored beat after correction, so a single-bit error in the slot raises
``o_src_ce`` and is not taken for a difference. Both results are
registered before use. Any difference raises ``o_src_replay``, and the
answer then carries SLVERR. ``o_ni_busy`` is high while an access of this
path is outstanding at the system.

The answer to a differing repeat is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Repeat
     - Answer
   * - Read
     - The len+1 beats of the repeated request, each SLVERR with zero data
   * - Write
     - One B with SLVERR, after every beat of the repeated request

Slot beats past the stored length hold nothing of the access. A repeated
read is answered there as SLVERR without a check, and a repeated write beat
there counts as a difference, so neither raises ``o_src_ce`` or
``o_src_ue``.

4.6 Descriptor protection
-------------------------

Every descriptor is kept as two SECDED words, laid out as given in the
following table. The check bits are formed when the descriptor is taken,
from the AW at the head of its FIFO. The attribute word keeps the AW
parity that the compare stage computed from core 1's copy.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Word
     - Bits
     - Fields
   * - Range
     - 64 + 8
     - Page (address bits 39 to 12), start offset, first and last byte of
       the burst in the page
   * - Attribute
     - 64 + 8
     - Core 1's AW parity, ring place of the first beat, ID, length, size,
       burst, lock, cache, prot, QoS, padding at zero

Every column of the code has odd weight, so the eight check bits of a word
have the parity of its data bits. The check bits of both words together
therefore have the parity of the first byte, last byte and ring fields
whenever the AW that reached the encoder equals core 1's copy. This is
tested in the cycle after the descriptor is taken, no later than the cycle
in which its last beat is written. A descriptor that fails is poisoned by a
flag beside its words and raises ``o_src_ue``. A poisoned descriptor decodes as
uncorrectable wherever it is used and its words are taken as stored,
because its check bits, not its data, may be the wrong part. A stuck
encoder input therefore gives an uncorrectable burst at its own address
rather than a corrected one at another address.

A descriptor is corrected wherever a single one is read: the B pointer
(ID of the early B), the head (length at the free), the release candidate
and the merge select. A corrected word raises ``o_src_ce`` and an
uncorrectable one ``o_src_ue``. At the B pointer an uncorrectable or
poisoned descriptor is handled as described in section 4.2. The stored word
is not written back, so a single error is corrected again at every use.

The overlap check compares the range words of all descriptors at once and
does not correct them. A range word whose syndrome is not zero, or a
poisoned descriptor, counts as overlapping, so a flipped bit can never hide
a held burst from a read. The
merge select decodes the burst again and unpins it without a copy if the
corrected range misses the read, or if the descriptor is uncorrectable.
The read then lacks the held bytes of that burst, which the fail-stop
reaction of ``o_src_ue`` covers.

4.7 Parameters
--------------

The size parameters of the unit are given in the following table. Both must
be powers of two. The formal proofs use 4 bursts and 16 beats.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Parameter
     - Default
     - Meaning
   * - ``BURSTS``
     - 64
     - Burst descriptors
   * - ``BEATS``
     - 512
     - Places in the beat ring

The high-water marks must stay below both sizes by the room that accepted
writes need (Hawea-DCLS Interface Specification, section 5.4). At 4 bursts
and 16 beats a single epoch can hold no more than 16 beats. A mark of 0
acts as a mark of 1, so that a burst always enters the empty buffer.

4.8 Ports
---------

The ports whose use is particular to this unit are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Port
     - Direction
     - Use in this unit
   * - ``o_sys.ar.id``
     - out
     - Window number of the read (0 to 7), not the core's ID
   * - ``o_sys.aw.lock``, ``o_sys.ar.lock``
     - out
     - Always 0. Exclusive accesses leave as normal ones after the parity
       tests, which still cover the core's AxLOCK.
   * - ``o_sys.b_ready``, ``o_sys.r_ready``
     - out
     - Always 1, because every burst, window and slot has room for its answer
   * - ``o_ni_busy``
     - out
     - A non-idempotent access is outstanding at the system
   * - ``o_ni_wait``
     - out
     - The replay slot keeps an access whose repeat has not been taken
   * - ``o_drained``
     - out
     - No buffered read and no non-idempotent access is outstanding at the system
   * - ``o_src_replay``
     - out
     - A repeated non-idempotent access differs from the slot

4.9 Limits of this version
--------------------------

A strobe error in the beat ring or the replay slot is detected, not
corrected. The beat then leaves with zero strobes, or gives no byte to a
merge. When CBUF_UE is set to log, interrupt or NMI, the SLVERR B of a
failed descriptor carries the stored ID, which is wrong if the fault hit the
ID, and the core that issued the write then waits for its B. The 32-cycle
wait of the B is not tied to the fault unit by any check, so a slower
reaction path would let the B leave first. The parity test catches an odd
number of differing encoder inputs only. The first byte, last byte and ring
fields have no copy from core 1, so a fault in their logic ahead of the
branch to the encoder is not detected. The replay slot descriptor is formed
from core 0's AW or AR, and only core 1's parity is kept beside it. A
recovery drain drops the data of every buffered read, and only a
non-idempotent read keeps its data, in the slot. A second non-idempotent
access in one epoch is compared with the slot, so the sequencer must close
the epoch before each one. After a recovery the cores must repeat the
access, or the next different one raises ``o_src_replay``.

4.10 Results
------------

The unit testbench measured the figures in the following table with
``make test TESTS=unit.cbuf.throughput``, with the ring read address
registered.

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
