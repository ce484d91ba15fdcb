5. TCM controller and checkpoint engine
=======================================

The TCM holds 16,384 words of 64 bits, each stored with 8 check bits of a
Hsiao SECDED code that also covers the word address. The words sit in 8
single-port banks of 2,048 x 72 bits, each built from two ``fakeram7_2048x39``
macros. The controller (``hwd_tcm``) serves two one-cycle core ports, scrubs
the array in idle bank cycles and keeps an undo log of the old code word of
the first write to each word in an epoch. The checkpoint engine (``hwd_ckpt``)
keeps two buffers of 256 words with SECDED for the cores' saved state.

5.1 SECDED code
---------------

The encoder (``hwd_secded_enc``) and decoder (``hwd_secded_dec``) are shared
by the TCM, the undo log, the checkpoint buffers and the per-core decoders in
the channel. The check bits are the exclusive OR of the columns of every set
data bit and every set address bit. The address bits are not stored, so a word
read at an address other than the one it was written at gives a non-zero
syndrome. A unit that folds in no address uses one address bit tied to 0.

The columns of the parity-check matrix are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Bit
     - Column (8 bits, check bit k is bit k of the column)
   * - Data 0 to 55
     - The 8-bit values of weight 3, in ascending numeric order
   * - Data 56 to 63
     - ``8'h1f`` rotated left by 0 to 7 places
   * - Address 0 and up
     - The other 8-bit values of weight 5, in ascending numeric order
   * - Check k
     - Bit k alone

Every row then covers 26 data bits. Up to 48 address bits can be folded in.
The decoder classifies the syndrome as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Syndrome
     - Result
   * - Zero
     - Clean
   * - Equal to a data column
     - That data bit is inverted, ``o_single`` is asserted
   * - Weight 1
     - A check bit is in error, the data is unchanged, ``o_single`` is asserted
   * - Any other value
     - ``o_double`` is asserted, the data is not changed

Any other value includes an address column, a weight-5 or weight-7 value that
is not a data column, and every even-weight value. A single wrong address bit
or any even number of wrong bits is therefore always reported as
uncorrectable. Three or more wrong bits can be miscorrected, as with any
SECDED code.

5.2 TCM organization
--------------------

Word address bit 13 (byte address bit 16) selects the half, and word address
bits 1 and 0 select one of four banks within the half. Bits 12 to 2 give the
row in the bank. Check bits are stored for the physical word address, which
is the core address with bit 13 replaced by the half.

The half used by each port is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Mode
     - Port
     - Half
   * - Lock, ``i_half_swap`` = 0
     - 0
     - Address bit 13
   * - Lock, ``i_half_swap`` = 1
     - 0
     - Address bit 13 inverted
   * - Split
     - 0
     - Half 0, address bit 13 is ignored
   * - Split
     - 1
     - Half 1, address bit 13 is ignored

Port 1 is never ready in lock mode. In split mode the two ports use different
banks, so they never conflict.

5.3 Port timing
---------------

A request is taken in the cycle in which ``req`` and ``o_ready`` are both
high. For a read, ``o_code`` carries the stored word in the next cycle with
``valid`` set. The code word is ``{check[7:0], data[63:0]}`` as stored, not
decoded, except that the check bits are adjusted to the address that the core
presented, so that the core's own decoder can check them against its
registered address. A word written in split mode therefore reads clean in
lock mode after a mode change, and the reverse.

A write is issued to its bank S cycles after it is taken, where S is the skew
``i_skew`` in lock mode and 0 in split mode. Lock-mode writes wait in a queue
of up to three entries until core 1 presents its copy of the same request
(see 5.4). Every write reads the old word when it issues, merges the byte
strobes into the corrected old data and writes the result two cycles later.
A write taken in cycle t therefore uses its bank in cycles t + S and t + S +
2. The bank's pending-write register holds the merged word as a code word, its
data bits from the data path and its check bits from the check path, from the
end of cycle t + S + 1 until the write. A read or write of the same word that
reaches the bank in cycle t + S + 1 uses it in place of the array, and decodes
it like a word from the array. A write that is dropped in its merge cycle (see
5.4) is not forwarded, and the later access reads the array, which still holds
the old word. With S = 0 a load in the cycle after a store returns the stored
data, and a byte store in the cycle after a store merges into it. With S > 0 a
load of a word with a queued write is held until the write has issued, so it
is taken S cycles after the store at the earliest and also sees the stored
data. A store is not held because of a queued store to the same word, because
the queue keeps their order.

``o_ready`` is low in the following cases:

* the bank that the request addresses holds a write slot in this cycle,
* the request is a read and a queued write issues to its bank in this cycle,
  or a queued write addresses the same word,
* the request is a lock-mode write whose issue cycle t + S would meet the
  write slot of an earlier access: for S = 0 the bank holds a write slot in
  this cycle, for S = 1 the bank is merging an access, and for S of 2 or 3
  the lock-mode write taken two cycles earlier went to the same bank,
* initialization after reset is running (see 5.5),
* an undo replay is running, from ``i_replay`` until ``o_replay_done``,
* the request is a write and ``i_wr_block`` is high,
* the request is a lock-mode write and the undo log has no entry free beyond
  the writes in flight (see 5.7),
* the port is port 1 and the mode is lock mode.

``o_ready`` depends on the request address and write enable but not on
``req``. ``i_skew`` must not change while a write is queued.

5.4 Write check bits
--------------------

The data bits and the check bits of a write are built on two separate paths.
The data bits come from core 0's request. The check bits come from core 1's
copy of the address, data and strobes (``i_copy``), which is core 1's live TCM
request, the same one that the comparators see, in the cycle in which the
write issues. Each bank registers the copy beside core 0's request. The old
word read from the array, or forwarded as a code word from the pending-write
register, is decoded twice, once with core 0's address for the data path and
once with the copy's address for the check path. The check path merges the
copy's strobed bytes into its own corrected old word and encodes the result
with the copy's address. The two paths share only the code word, so no decoded
word feeds both.

The merged data bits are also encoded on their own. When the two sets of check
bits agree, the copy's check bits are stored. When they differ, the data bits'
own check bits are stored with bits 0 and 1 inverted, which makes the word
uncorrectable. A single differing bit would otherwise give the syndrome of a
single data-bit error, and every decoder would correct the word towards
whichever copy holds the data bits, which may be the wrong one. A stuck data
bit on either path after the compare point, or a stuck output bit of either
decoder in a byte that the store does not write, therefore shows as
uncorrectable at the write and at the next read, merge or scrub of the word. A
word forwarded from the pending-write register carries its final check bits
and is decoded like a word from the array.

The disagreement is not reported at once. It is held until the verdict of
the compare of the issue cycle, which the comparator alarms ``i_alarm``
carry three cycles after the issue. The disagreement of a write issued in
cycle x is reported on ``o_src_ue`` in cycle x + 4 only if both alarms hold
a code word in cycle x + 3. Disagreeing paths behind a clean compare mean a
fault inside the block. When either alarm flags, the report is dropped. The
two cores' requests differed in that case, as for a transient in core 1's
write data, and the recovery that the mismatch starts restores the word from
the undo log, so the transient counts once. ``i_alarm`` is taken after the
self-test mask, and no write issues inside a self-test window, because the
core ports are quiesced first.

In split mode there is no copy. The bank registers each port's own request a
second time, and the check bits are merged and encoded from that register. A
stuck bit in the bank's data path or check path is still found, but a fault
ahead of the port, which both registers share, is not. Scrub write-backs take
their check bits from the same encoder, fed with the scrubbed address and no
strobes.

The second decoder, merge and encoder run beside the first in the merge
cycle, and the compare of the two encoder outputs and the select sit between
the encoders and the pending-write register.

The write enable, strobes and address that reach a bank come from core 0's
request after the compare point, so each is checked against core 1's copy.
Core 1 hands over its copy of a request S cycles after core 0, on the same
ready delayed by the skew line, so the controller keeps the accept of core 0
for S cycles and takes the copy as a write in the issue cycle when it was
accepted and has ``we`` set. The two write enables are registered and compared
in the merge cycle. The bank compares its registered address and strobes with
the copy's in the same cycle. A difference in any of them drops the write, so
the array keeps the old word and nothing is forwarded. The difference is
reported on ``o_src_req`` under the same compare verdict as a path
disagreement, in cycle x + 4 for a write issued in cycle x. A store taken as a
load by core 0's request has no write to drop, and the report alone starts the
recovery that executes it again. The write enables are compared in lock mode
only. In split mode the bank compares its two registers of the port's own
request.

The compare (``hwd_tcm_check_cmp``, one per bank) is tested in every
comparator self-test, because a compare stuck at agree would hide the next
fault on either path. The comparator sends a pair of check-bit sets with
``i_check_test``, and every bank compares that pair in place of its two
encoder outputs. The verdict of every bank returns on ``o_check_diff``.
The ports are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Port
     - Width
     - Function
   * - ``i_check_test``
     - 1
     - A test pair is presented
   * - ``i_check_a``, ``i_check_b``
     - 8 each
     - The pair, taken in place of the data path's and the copy's check bits
   * - ``o_check_diff``
     - 8
     - One bit per bank, set when the bank found the two sets different

The pair presented in cycle t is registered once in the controller, reaches
the compares in cycle t + 1, and their verdicts are on ``o_check_diff`` in
cycle t + 2. The pairs are sent inside the self-test window, when the cores
are quiesced and no write merges, and the scrubber issues no read while
``i_check_test`` is high, so no merge ever sees a test pair. Outside the
test the pair held at the banks differs in bit 0, so a bank whose test
select is stuck on marks every write uncorrectable and raises TCM_UE
instead of hiding a disagreement.

5.5 Initialization
------------------

After reset the controller writes every word with zero data and valid check
bits for its address, all eight banks in parallel, and clears both banks of
the logged-word filter. This takes 2,048 cycles, during which ``o_ready`` is
low on both ports. A word that no core has written since reset therefore reads
as zero data with correct check bits. The macro cells themselves have no
reset, and their contents before initialization are undefined.

5.6 Scrubber
------------

While ``i_scrub_en`` is high the scrubber reads one word per cycle in
ascending physical address order, in banks that have no core access and no
write slot in that cycle. A full pass takes at least 16,384 cycles. It
pauses while ``i_check_test`` is high (see 5.4).

The write-back of a scrub read in cycle r uses the bank in cycle r + 2, and a
lock-mode write taken before that cycle may already own it. The scrubber
therefore skips a bank in which a write already taken will issue in cycle
r + 2 and reads the same word in a later cycle. The write concerned is given
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - S
     - Write that keeps the scrubber out of its bank in cycle r
   * - 0, 1
     - None, because a write taken in cycle r + 2 or r + 1 sees the write-back
       or the merge of the scrub and is held (see 5.3)
   * - 2
     - The write taken in cycle r
   * - 3
     - The write taken in cycle r - 1, which is in the first queue stage

A write that issues in cycle r itself is a core access, and the scrubber
gives way to it.

A word with a single-bit error is corrected and written back two cycles after
its read. The write-back takes its data bits from the data-path decoder and
its check bits from the check-path decoder. When the two disagree, the write-
back is dropped, the word stays correctable in the array and the disagreement
is reported on ``o_src_ue`` as for a write. A core write to the same word that
issues from one cycle before the scrub read until the write-back cancels the
write-back, and the core write merges into the corrected word. A whole-word
write without a read (the undo replay) to the row in the cycle after the scrub
read cancels it as well. An uncorrectable word is reported and left unchanged.

Every core read is decoded in the controller a second time, in the cycle in
which its code word is returned, with the physical word address. A correctable
word raises ``o_src_ce`` in cycle r + 3 for a read taken in cycle r, and its
address is placed in a write-back queue of two entries per port. An address
that is already queued is not added again, and an address that finds the
port's entries full is dropped and waits for the walk. Queued addresses go to
the scrubber ahead of the walk, one per cycle in the lowest entry first, under
the bank rules of the walk and with ``i_scrub_en`` low as well. The scrubber
reads the word again, so the queue holds no data and a queued write-back can
never write a stale word. This read raises no second ``o_src_ce``. Any write
to a queued word removes its entry: a write issued to its bank, a split-mode
write of port 1 and an undo replay write.

The internal signal ``writeback_busy`` is high from a scrub or queued read
until its write-back slot. The undo replay must not write while it is high,
which holds today because the replay drains for at least three cycles after
the scrubber is blocked (assertion ``a_replay_clear_of_writeback``). Queued
addresses may stay across a replay, because they are read again.

The cancel does not change the stored data. A core write that issues in the
cycle after the scrub read writes one cycle after the write-back, and it has
already merged into the corrected word, so it overwrites the write-back with
the right data. A core write that issues in the cycle before the scrub read
hands its merged word to the scrub read through the pending-write register,
and that word is never correctable, so there is no write-back to cancel. The
cancel frees the bank in the write-back's cycle for another access.

5.7 Undo log
------------

In lock mode the first write to each word in an epoch appends an entry to a
512-entry log held in a single-port RAM. The old word is kept as it was read
from the array or the pending-write register, all 72 bits, with no
correction. The entry is laid out as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Bits
     - Width
     - Content
   * - 63 to 0
     - 64
     - Data bits of the old code word
   * - 71 to 64
     - 8
     - Check bits of the old code word
   * - 85 to 72
     - 14
     - Physical word address
   * - 93 to 86
     - 8
     - Check bits of the entry

The entry's check bits are a SECDED code over the 86 bits below them, built
with the encoder of 5.1: bits 63 to 0 take the data columns and bits 85 to
64 the address columns. Unlike a TCM read, the replay corrects a single
error in any of the 86 bits, address and old check bits included. The
94-bit entry fits the same six ``fakeram7_256x32`` macros as before.

``o_undo_count`` gives the number of entries, and ``o_undo_hw`` is high
while it is at or above ``i_undo_hw``. ``i_commit`` empties the log.
Split-mode writes are not logged.

A logged-word filter holds one bit per TCM word in each of two banks of
256 x 64 bits. Writes set bits in the active bank. After each commit and each
replay the banks swap, and the former active bank is cleared in the
background, one row per cycle over 256 cycles. A bank that was not yet clear
when it became active is not trusted, and every write of that epoch is
logged. Duplicate entries are harmless, because the replay restores the
oldest one last.

The filter lookup and the log entry are made when a write issues to its
bank. Once the free entries are no more than the writes in flight (the write
looked up in the previous cycle and the queued writes, at most S + 1), every
lock-mode write is held with ``o_ready`` low, so the log never overflows. Writes to words already logged are held too,
because the filter result is known only in the cycle after the request. Reads
are not held.

On ``i_replay`` the controller waits until no write is queued, then two
more cycles for writes in flight, and then until the scrubber is idle
(``scrub_idle``). It then reads the log newest first, one entry per cycle,
and writes each old code word back unchanged as a whole word without a
read. A word that was uncorrectable before the epoch is restored
uncorrectable, and the replay raises nothing for it. A word with a
single-bit error is restored with that error, which the scrubber or the
next merge corrects.

``scrub_idle`` is high when the scrubber issues no read in the cycle and no
scrub read, merge or write-back is in flight. A write-back that repairs a
word corrected on a core read counts as a scrub write-back for it. An
address that only waits for such a repair holds no data and may stay
across the replay. ``i_replay`` stops new scrub reads, so ``scrub_idle`` is
high from two cycles after ``i_replay`` and the wait adds no cycle.

``o_replay_done`` is asserted for one cycle within N + 6 cycles of
``i_replay`` for N entries, and up to S cycles later when writes taken just
before ``i_replay`` are still queued. The log is then empty and
the filter banks have swapped, so writes that the cores execute again are
logged again. An entry with a single-bit error in its own code is corrected
and reported on ``o_src_ce``. An entry with a double-bit error in its own
code is not written and is reported on ``o_src_undo``.

5.8 Fault sources
-----------------

Each fault source output is a two-rail pair that is (1, 0) when there is no
error and (0, 0) for one cycle for each cycle in which an error was found. The
sources are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Raised for
   * - ``o_src_ce``
     - A corrected old word in a write, a corrected word in the scrubber, a
       corrected word in a core read, a corrected undo entry
   * - ``o_src_ue``
     - An uncorrectable old word in a write with partial strobes, a write or
       scrub read whose data and check paths disagree after a clean compare
       (see 5.4), an uncorrectable word in the scrubber
   * - ``o_src_undo``
     - An undo entry with a double-bit error in its own code in a replay
   * - ``o_src_req``
     - A write enable, strobe or address of core 0's write that differs from
       core 1's copy after a clean compare (see 5.4)

A write with partial strobes over an uncorrectable word stores the merged
data with check bits 0 and 1 inverted, so the word stays uncorrectable and its
next reader sees the error. A write with all strobes set replaces the word
with valid check bits. Reads by the cores are decoded in the channel, which
reports the uncorrectable ones. A write dropped by the request check raises
no ``o_src_ue`` for its old word.

5.9 Checkpoint engine
---------------------

The engine holds two buffers of 256 words of 72 bits. One is active and holds
the last committed checkpoint, and the other takes captures. After reset
buffer 0 is active and holds no words.

``i_cap_start`` opens a capture into the inactive buffer and ``o_cap_open``
stays high until the word with ``last`` is taken. A word that finds the
address count at 256 is not written and fails the capture. Each word arrives with check bits over its data and last flag,
formed by the channel from the check copy. The engine decodes the word as it
arrives, then adds the columns of the buffer number and of the word index to
its check bits before the write. The folded address is given in the next
table. The flag, the buffer number and the index are not stored.

.. list-table:: Address bits folded into a checkpoint word
   :header-rows: 1
   :widths: 25 75

   * - Address bit
     - Value
   * - 0
     - last flag
   * - 1
     - buffer number, from copy 1 of the active select
   * - 2 to 9
     - word index, from the index counter (``cap_index_r`` or
       ``rest_index_r``)

The RAM is addressed by ``cap_count_r`` during a capture and by
``issue_count_r`` during a restore, and is selected by copy 0 of the active
select. The index counters count the same words but are separate registers,
so a stuck RAM address bit, a skipped count or a wrong buffer select gives a
word whose folded address differs from the one it is read with. A single
wrong address bit always decodes as uncorrectable (section 5.1).

The active select, the captured flag and the two word counts are held in
two copies (``active_r`` and ``active_copy_r``, ``captured_r`` and
``captured_copy_r``, ``words_r`` and ``words_copy_r``). At the end of a
capture copy 0 of the word count takes the address count and copy 1 the
index count. The copies are compared in every cycle, and a difference is
registered and raised on ``o_src_ctl`` and ``o_stop`` until reset.

A word that does not decode clean at capture is a capture fault, and it
includes every word whose two check-bit sets differed in the channel,
which the channel marks with an even syndrome. The fault is held until the
last word. The capture then ends with ``o_cap_fail`` in place of
``o_cap_done``, the captured flag stays clear and ``o_src_cap`` is raised for
one cycle. The sequencer decides between a rollback and a repeated capture.

``i_commit`` makes the captured buffer active if a clean capture has
completed since the last ``i_cap_start`` or ``i_abort``, and sets
``o_active_words`` to its word count. ``i_abort`` discards an open or
completed capture and leaves the older buffer active.

``i_rest_start`` streams the active buffer on ``o_rest`` in word order, one
word per cycle while ``i_rest_ready`` is high, with ``last`` on the final word.
``o_rest_done`` is asserted in the cycle of the final handshake. An empty
buffer gives no beat and ``o_rest_done`` is asserted in the cycle after
``i_rest_start``. Each word read is decoded with the buffer number from copy
1 of the select, the index from ``rest_index_r`` and the last flag that copy
1 of the word count gives. The buffer and index columns are then taken out
of its check bits, and the word leaves as a code word (``rest_code_t``) over
data and last flag, to be decoded again in each core's own decoder in the
channel. A data bit in error is corrected in the word that leaves, and the
event is reported on ``o_src_ce``. A check bit in error is reported the same
way but left in place, because check bits formed again from the corrected
data would let a fault in this decoder through unseen. An uncorrectable word
is reported on ``o_src_ue``, leaves as read and raises ``o_stop``. At the
final handshake ``issue_count_r`` and ``rest_index_r`` must both equal the
word count, and a difference also raises ``o_stop``.

