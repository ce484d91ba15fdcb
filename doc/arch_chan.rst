2. Channel Port Unit
====================

The channel port unit (``hwd_chan``) is the block's face toward both cores.
In lock mode it serves core 0 directly and replays every input of core 0 to
core 1 through a skew delay line of S stages (S = 0 to 3, ``i_skew``). It
delays core 0's output vector by the same S stages for the comparators,
forwards each transfer that core 0 made once its compare verdict is known,
and issues readies to core 0 only against credits held for the consumers.
In split mode it connects each core to its own system port and TCM port,
without skew and without compare.

The unit contains the modules listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``hwd_chan``
     - Mode selection, core input vectors, skew lines, output staging,
       interrupts, debug requests and sequencer controls
   * - ``hwd_chan_port``
     - Core 0 readies, credit counters, W after AW, non-idempotent hold,
       B, R and restore presentation, TCM gating, quiet detection
   * - ``hwd_chan_stage``
     - Forward pipeline from the compare stage to the consumers, check bits
       and admission
   * - ``hwd_chan_skew``
     - Delay line of ``MAX_SKEW`` registers with a tap multiplexer
   * - ``hwd_chan_credit``
     - Credit counter of one consumer
   * - ``hwd_chan_present``
     - One-entry presentation register for a beat to core 0
   * - ``hwd_chan_tcm``
     - Read address register and SECDED decoder of one core
   * - ``hwd_chan_rest``
     - Restore word SECDED decoder of one core
   * - ``hwd_chan_vote``
     - Bitwise two-of-three majority, used only with three cores
   * - ``hwd_chan_outstanding``
     - Outstanding AXI read and write count of one core
   * - ``hwd_chan_record``
     - Request lines seen low since the last commit (section 2.9)
   * - ``hwd_region``
     - Non-idempotent region decode of one address
   * - ``hwd_chan_cop``
     - Request and result buffers of one core's coprocessor port
       (section 2.12)

2.1 Lock-mode timing
--------------------

Every value that the unit presents to core 0 on cycle t is packed into one
``core_in_t`` vector (AXI responses and readies, TCM ready and code word,
interrupts, debug request, request hold, halt request, resume, reset, save
request, save ready and the restore stream) and reaches core 1 on cycle
t + S. Each core decodes its TCM read data and its restore words with its
own decoders, so a fault in one decoder shows as a mismatch. Core 1's requests never reach the system. Of core 1's TCM
request only the address, write data and strobes reach the TCM, where they
give the check bits of core 0's writes.

Core 0's outputs, together with the readies and valids that the unit gave
core 0 (``core_given_t``), pass through a second skew line and leave as
``o_cmp_a`` beside core 1's live vector ``o_cmp_b``. The events of one
transfer that core 0 makes on cycle t are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Event
   * - t
     - Core 0 handshake (valid and ready both high)
   * - t + S
     - Core 1 makes the same handshake. ``o_cmp_a`` and ``o_cmp_b`` carry
       the transfer.
   * - t + S + 1
     - Core 0's copy and core 1's copy are registered
   * - t + S + 2
     - Check bits and parity from core 1's copy are registered. Save words
       also get check bits from core 0's copy (section 2.10).
   * - t + S + 3
     - The transfer leaves on ``o_fwd_aw``, ``o_fwd_w``, ``o_fwd_ar`` or
       ``o_save`` if ``i_admit[0]`` and ``i_admit[1]`` are both high, and
       is dropped otherwise

Forwarded payloads are core 0's copy. Write data carries the eight Hsiao
check bits of core 1's data with core 1's strobes folded in as address
bits, save words carry those of core 1's data with its last flag folded in
(section 2.10), and AW and AR carry an even parity bit over core 1's
``axi_ax_t``. The ``ni`` flag marks the one non-idempotent access that a
grant let through.

In block reset every stage of both skew lines loads its input instead of
zero. When reset ends, the lines therefore hold the reset-state outputs of
the cores, and the comparators see no difference while core 1 is still in
reset.

2.2 Readies and credits
-----------------------

The unit keeps one credit counter for each consumer, which starts at the
value given in ``hwd_pkg`` (8 for AW, 16 for W, 8 for AR). A handshake with
core 0 takes a credit. A one-cycle pulse on ``i_aw_credit``, ``i_w_credit``
or ``i_ar_credit`` returns one, and so does a transfer that is dropped at
t + S + 3 because it was not admitted. The credit flag that gates each
ready is registered. The readies given to core 0 in lock mode are listed in
the following table, where "enabled" means that ``i_rst_n`` and the core 0
reset are high and ``i_quiesce`` is low.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Ready
     - Condition
   * - AWREADY
     - enabled, ``i_halt_req`` low, AW credit, ``i_aw_hold`` low, fewer than
       15 write bursts whose W beats are incomplete, and no non-idempotent
       hold (section 2.5)
   * - WREADY
     - enabled, W credit, and at least one burst whose AW was accepted and
       whose last beat was not
   * - ARREADY
     - enabled, ``i_halt_req`` low, AR credit, and no non-idempotent hold
       (section 2.5)
   * - TCM ready
     - enabled, ``i_tcm_ready[0]``, and for a write ``i_fence_open``
   * - save ready
     - ``i_rst_n``, the core 0 reset and ``i_save_enable``

A core may present W beats before their AW. A beat is accepted only from
the cycle after the AW of its burst, which AXI4 allows because AWREADY
never waits for WVALID. The save ready does not depend on ``i_quiesce``,
because the sequencer keeps the ports quiesced through the capture, and the
capture window never overlaps a self-test.

No ready depends on the address, ID or data that core 0 presents in the
same cycle. AWREADY and ARREADY are also low while ``i_halt_req`` is high.
A core may halt with an address still waiting, and a handshake after its
halt would execute an instruction that the saved state does not contain.

2.3 Presented beats and quiesce
-------------------------------

B responses, R beats and restore words reach core 0 through one-entry
presentation registers. A register takes a new beat (``o_b_ready``,
``o_r_ready``, ``o_rest_ready``) while it is empty or while core 0 takes
the beat it holds, so one beat per cycle can pass. A presented beat stays,
with a stable payload, until core 0 takes it. No new beat is taken while
``i_quiesce`` is high, and B and R are taken in lock mode only. While core 0
is held in reset the registers are emptied, so that a restarted core never
sees a beat of the discarded epoch.

``o_quiet`` is high while ``i_quiesce`` is high, no B, R or restore beat is
presented, and at least S + 4 cycles have passed since the last core 0
handshake of any kind, coprocessor handshakes included. The verdict of that handshake is then out of the
alarm register before the self-test takes over the comparator inputs.

2.4 TCM
-------

``o_tcm_req[0]`` carries core 0's request in both modes, with ``req``
forced low while the ready is not enabled as in section 2.2. The read
address of each core is registered when its own read is accepted. The code
word of ``i_tcm_code`` is taken as ``{check, data}`` (check bits in 71:64)
and decoded with that address, because the check bits also cover the word
address. An uncorrectable word sets the error flag toward that core in the
same cycle and turns ``o_src_tcm_rd`` non-code (0, 0) in the next cycle. A
corrected word is passed on without a flag.

2.5 Non-idempotent accesses
---------------------------

Core 0's presented AW and AR addresses are decoded against the eight
inclusive ranges ``i_region_base`` to ``i_region_limit`` (4 KiB grain),
each enabled by its bit of ``i_region_en``. The hit of each channel is
registered, together with whether any region is enabled and whether the
request waited in that cycle without a handshake. AXI4 keeps the address
of a waiting request stable, so the registered hit still describes it in
the next cycle. While any region is enabled, AWREADY and ARREADY are
therefore given only to a request that waited in the previous cycle, and
every AW and AR takes at least two cycles. With no region enabled the
readies do not wait. A change of the region inputs reaches the readies one
cycle later.

With three cores each core's own pages are decoded by a ``hwd_region`` of
their own, and in lock mode the registered hit of each channel is the
majority of the three hits. The page majority is thus kept off the decode,
whose inputs also carry the hold buffers of the comparator's capture
registers. In split mode the hit is that of core 0 alone.

An access whose registered hit is set is held at its address handshake,
and ``o_ni_pending`` is high while it is held in lock mode. A pulse on
``i_ni_allow`` grants exactly one held access, and ``o_ni_pending`` falls
in the next cycle. When an AR and an AW are both held, the AR takes the
grant and the AW stays pending for the next epoch close. A grant that is
not yet used is cleared while core 0 is in reset.

2.6 Status
----------

``o_halted`` is core 0's halted bit at t + S + 3, gated by admission while
``i_fence_open`` is high. While the fence is closed (start-up and recovery)
the bit is passed ungated, because the sequencer waits for halted before it
reopens the fence. In split mode it is the AND of both cores' halted bits.
``o_idle`` is high when core 0 has no AR without its last R beat and no AW
without its B, counted from the handshakes at the core. In split mode core
1 must be idle as well. The counts restart from zero while the core is in
reset. With three cores the lock-mode count follows the voted handshakes
instead (section 2.11).

2.7 Split mode
--------------

With ``i_split`` high each core's AXI requests pass to ``o_split_req[N]``
and the responses from ``i_split_rsp[N]`` pass back unchanged.
``o_tcm_req[1]`` carries core 1's request under the same rules as core 0,
and each core gets its own interrupt lines and debug request
(``i_soc_irq[N]``, ``i_soc_dbg_req[N]``), halt, resume and reset with no
skew. ``o_cmp_b`` repeats ``o_cmp_a`` so that the comparators stay quiet,
and nothing is forwarded on ``o_fwd_aw``, ``o_fwd_w`` or ``o_fwd_ar``. The
mode must change only while both cores are halted and idle.

The save stream in split mode comes from the core selected by
``i_save_src`` (0 for core 0, 1 for core 1), which is the lock-entry
source. Only that core gets the save request and the save ready, and its
stream takes core 0's place in the staged vector, so the words reach
``o_save`` through the normal forward pipeline with a latency of 3 cycles
and check bits over the same data. ``i_save_src`` must be stable while
``i_save_enable`` is high. The restore stream of a lock entry is sent
after the sequencer has returned to lock mode, so it reaches both cores
through the lock-mode path. In lock mode ``i_save_src`` selects the
interrupt and debug request lines that drive both cores (section 2.8).

2.8 Reset
---------

All control state is reset synchronously by ``i_rst_n``, which is the
registered copy of the block's reset input. While it is low every ready
and valid toward the cores is zero, and both cores are held in reset. The
top level gates the same outputs with the reset input itself, which covers
the first cycle of a reset, before the copy has fallen. A core that the sequencer
holds in reset is likewise given no B, R or restore valid.

2.9 Request lines
-----------------

The interrupts and the debug request pass to the cores unmasked. In lock
mode both come from core ``i_save_src`` (``i_soc_irq[i_save_src]``,
``i_soc_dbg_req[i_save_src]``), the source of the last lock entry, because
both cores restored that core's taken flags. ``i_irq_holdoff`` drives the
request hold of both cores (``o_core_irq_hold``), which stops them taking a
request without changing the lines. The lines and the hold enter core 0's
vector before the skew line, so in lock mode core 1 sees them S cycles
later.

After a rollback the cores restore the taken flags of the last checkpoint,
which do not reflect a line that fell after that checkpoint. The record
(``hwd_chan_record``) therefore keeps one bit per interrupt line and one for
the debug request of core ``i_save_src``. A bit is set in each cycle in
which its line is low, and ``i_commit`` restarts the record from that
cycle's lines. While ``i_irq_holdoff`` is high in lock mode, each line with
its bit set is driven low into core 0's vector, and core 1 sees it S cycles
later. Item 9 of the core integration contract then clears the restored
flag, and a request that was raised again is taken once the hold falls.
The record is registered, so the path from a request input to
``o_core_irq`` gains only an AND gate. Because ``i_save_src`` is the entry source from the cycle in
which a lock entry starts, the record after the entry's commit is that of
the new lock-mode source.

In split mode the hold of both cores is low. This includes a recovery that
starts after the commit of a lock entry, in which ``i_irq_holdoff`` rises
while the cores are held in reset and ``i_split`` is still high. From the
cycle in which ``i_split`` falls, core 0's hold follows ``i_irq_holdoff``
and core 1 sees it S cycles later.

While ``i_flag_clear`` is high (the RELEASE step of a lock exit) the core
that is not ``i_save_src`` sees its lines low and its hold high, so it
clears its taken flags before it changes to its own lines in split mode.
This is applied after the skew line. When core 0 clears, core 1 still sees
core 0's lines and hold of S cycles earlier and keeps its flags.

None of these lines is part of ``core_given_t``, so they are not compared
themselves, and a fault on one core's line shows as a mismatch only once
that core's accesses differ.

2.10 Save and restore streams
-----------------------------

A save word is encoded twice at t + S + 1, once from core 1's copy of the
data and last flag and once from core 0's. The last flag is folded in as
address bit 0. When both sets agree, the word leaves on ``o_save`` with
core 1's check bits. When they differ, the fault lies between the compare
tap and the encoders, and correcting towards either copy could give both
cores a wrong word. The word then leaves with core 0's check bits and bits
0 and 1 inverted, which gives the even syndrome 8'h03, and it decodes as
uncorrectable at every later read. A word that core 0 and core 1 presented
differently is a mismatch and never reaches the checkpoint buffer.

The restore stream arrives on ``i_rest`` as ``rest_code_t`` words, whose
72-bit ``data`` field is a code word with the check bits in 71:64. It passes
core 0's presentation register and the skew line as a code word. After the
skew line each core has its own ``hwd_chan_rest``, which decodes the word
with the core's own last flag as the address bit and drives the corrected
data to ``o_core_rest``. Valid and last pass unchanged. The decoder is
combinational behind the presentation register or a skew stage, as the TCM
read decoder is, so the restore stream keeps its port timing.

A decoder reports only in a cycle in which its core takes the word. The
reports of both decoders are ORed and registered, and they leave as two
two-rail outputs, given in the following table, which the top level joins
with the checkpoint buffer's own reports.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Raised for
   * - ``o_src_rest_ce``
     - A restore word that a core took was corrected by its decoder
   * - ``o_src_rest_ue``
     - A restore word that a core took was uncorrectable in its decoder

A core is given an uncorrectable word as it arrived. Under the default
fail-stop reaction of CKPT_UE the cores are held in reset before they leave
halt. A word with the wrong last flag, from a cut capture or a flipped flag
on the restore path, decodes as uncorrectable.


2.11 Three cores
----------------

With ``CORES`` = 3 the unit serves three cores in lock mode at skew 0. The
skew lines are kept but their tap is fixed at 0, whatever ``i_skew`` holds.
The generate blocks on ``CORES`` add the parts listed in the following table.
With two cores none of them is built, and the unit is as in sections 2.1 to
2.10.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Function
   * - ``g_tcm_vote``
     - TCM first majority (``u_tcm_first``) of the three core output
       vectors, which feeds the port unit in lock mode, and TCM second
       majority (``u_tcm_second``) of the three TCM requests, which leaves as
       ``o_tcm_copy``
   * - ``g_core2_in``
     - Core 2's input vector
   * - ``g_sys_vote``
     - System first majority (``u_sys_first``) and second majority
       (``u_sys_second``) of the three staged vectors
   * - ``g_tcm_err_vote``
     - Majority of the three TCM read error flags for ``o_src_tcm_rd``
   * - ``g_halted_vote``
     - Halted status of the cores that are not masked
   * - ``g_retire``
     - Per-core hold of the core reset
   * - ``g_cop_quiet_any``
     - Coprocessor handshakes of every core for the quiet detect
       (section 2.12)

Every majority instance is a ``hwd_chan_vote`` module, the bitwise function
(a AND b) OR (a AND c) OR (b AND c), so the two instances of a pair share
no gate. The port unit reads the readies' inputs (valids, pages, ready
lines, save valid and restore ready) and the TCM request from the TCM first
majority, so the readies and responses given to the cores depend only on
credit and voted values. In split mode the port unit reads core 0's own
vector as with two cores. ``o_tcm_copy`` is core 1's request with two
cores and the TCM second majority, registered, with three. The TCM
controller takes it as ``i_copy`` for its request check and check bits one
cycle after the request, on its skew-1 path.

In lock mode each of the three cores has its own input line. The port
unit keeps one copy of the B, R and restore presentation registers and of
the AW, W, AR, TCM and save ready gates per core, and every copy reads the
shared credit counters, commit-buffer outputs and voted requests. The
copies load the same beats and pop on the voted readies. The handshakes
towards the commit buffer and the checkpoint engine, and the quiet detect,
take the majority of the three copies. The request lines and sequencer
controls are gated per core. Core 2 takes the flag clear of a lock exit,
because it is never the lock-entry source. In split mode cores 0 and 1
take the lines of section 2.9, and core 2's line is zero except for the
halt request, so the core is held in reset with halt requested and is
given no valid or ready. Each core decodes the TCM read data and the
restore stream in its own decoder.

Core 2's staged vector leaves as ``o_cmp_c`` to the comparator beside
``o_cmp_a`` and ``o_cmp_b``, and it is 0 with two cores. The system first
majority of the three staged vectors takes the place of
core 0's staged vector in the forward pipeline (``hwd_chan_stage``), and
the second majority takes the place of core 1's copy. The forwarded
transfers, the non-idempotent path and the capture therefore carry the
first majority, and the check bits and parities of write data, save words,
addresses and IDs come from the second. The control fields of the two
majorities (``fwd_ctrl_t``) are registered side by side in the forward
pipeline and compared in every cycle. The payloads of both majorities
are compared in the cycle after a transfer fires. A difference of either
kind leaves as ``o_fwd_differ`` to the commit buffer's CBUF_UE source. In split mode
core 2's vector is replaced by core 0's staged vector, so both majorities
equal core 0's vector and the save-source swap of section 2.7 still
applies.

In lock mode ``o_halted`` rises once every core whose ``i_mask`` bit is
clear reports halted. In split mode it is the AND of the halted bits of
cores 0 and 1, where a core with ``i_core_hold`` set counts as halted,
because a retired core stays in reset and never reports halted. Core N's
reset output is low while the common reset is low or ``i_core_hold[N]`` is
set, and while the hold is set the core's line is zero except for the halt
request, in both modes. The exit flag clear of a retired core is therefore
not seen at its lines. In split mode the requests of a core with
``i_core_hold`` set are dropped before its system port and its TCM half:
``o_split_req`` of core 0 or 1 is zero, core 1's TCM request is gated, and
the port unit sees a zero view of core 0. A stuck output of a retired core
therefore reaches neither the system nor the TCM.

The outstanding-transaction counts of section 2.6 are kept for cores 0 and
1 only. In lock mode the count takes the handshakes of the system first
majority (AR and AW valid with the AR and AW readies given, R and B valid
given with the R and B readies) and the majority of the three R
presentation copies for the last flag. It counts while the common core
reset is released. A handshake that one core makes differently, or a
retired core 0, therefore does not move the count, and the count agrees
with the transfers that the commit buffer and the capture see. In split
mode the count of core 0 follows core 0's own handshakes, as with two
cores.

The TCM read error of a single core is not a TCM_RD source with three
cores. ``o_src_tcm_rd`` is raised when at least two cores' decoders report
an uncorrectable word in the same cycle. A lock-mode read is compared with
the registered second majority in its data cycle, and a difference sets the
error flag of all three cores in that cycle. The TCM controller makes the
same compare and raises TCM_REQ. The restore reports stay the OR of all
three decoders.

The assertions of the 3-core build check that the forwarded vector and the
copy equal the bitwise majority of the three staged vectors, that the TCM
request given to the port unit in lock mode is the majority of the three
requests, that the check copy is the registered majority, that a held
core's reset is low, that core 2 is held in reset with halt requested in
split mode, and that core 2's responses equal core 0's in lock mode.


2.12 Coprocessor ports
----------------------

Every core has a coprocessor port of its own, served by one ``hwd_chan_cop``
instance per core (``g_cop``). The instance holds a request buffer from
core N to coprocessor N and a result buffer from coprocessor N to core N,
each a ``hwd_cop_buf`` of two entries. The request that core N presents and
its result ready travel in ``core_out_t`` (field ``cop``, 141 bits), and the
request ready and result that the unit presents to core N travel in
``core_given_t`` (field ``cop``, 70 bits), so the compared vector
(``CMP_W``) grows from 380 to 591 bits. The top-level ports are packed into
these bundles by ``hwd_cop_ports``. The modules are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``hwd_chan_cop``
     - Gating of one core's two buffers from the reset, halt request and
       quiesce that the core sees
   * - ``hwd_cop_buf``
     - Two-entry buffer with registered valid and ready on both sides, a
       payload of 0 while its valid is low, and a synchronous flush
   * - ``hwd_cop_ports``
     - Packing of the coprocessor ports of cores 0 to 2 and coprocessors 0
       to 2, gated by the port enable of the reset stage

A buffer keeps a count, a head and a tail pointer, and separate valid and
ready flops that are loaded from the next count. The ready is high while
fewer than two entries are held and the valid while at least one is, so a
buffer passes one transfer per cycle when neither side stalls, and a
transfer taken on cycle t is presented on cycle t + 1 at the earliest. No
input of either side reaches an output of the other side in the same cycle.

The buffers of core N are gated by the conditions that core N sees, which
are the reset ``o_core_rst_n[N]``, the halt request ``core_in[N].halt_req``
and the quiesce ``core_in[N].quiesce``. The quiesce is a field of
``core_in_t``, so in lock mode core 1 sees it S cycles after core 0 through
the skew line, as it sees the reset and the halt request. The gates of each
side are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - High only while
   * - request ready to core N
     - core N out of reset, halt request low, quiesce low, fewer than two
       requests held
   * - request valid to coprocessor N
     - core N out of reset, a request held
   * - result ready to coprocessor N
     - core N out of reset, fewer than two results held
   * - result valid to core N
     - core N out of reset, quiesce low, a result held

While core N is in reset both buffers are flushed and their ready flops
are set, so the first request after the reset is taken at once. A request
already presented to the coprocessor stays presented through a halt or a
quiesce, and a result held when the quiesce starts is presented again when
it ends. The quiet detect of section 2.3 restarts on every request or
result handshake of core 0, and with three cores on that of any core.

In lock mode core 1's buffers receive core 1's own requests, coprocessor
1's ready and results and the gates of S cycles earlier, so they repeat
the cycles of core 0's buffers S cycles later. The events of one request
that core 0 makes on cycle t, with a coprocessor that takes it at once and
returns its result on cycle r, are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Event
   * - t
     - Core 0 request handshake (``i_c0_cop_valid`` and ``o_c0_cop_ready``)
   * - t + 1
     - ``o_cp0_valid`` rises with the request, and coprocessor 0 takes it
   * - t + S
     - Core 1 makes the same handshake. ``o_cmp_a`` and ``o_cmp_b`` carry
       the request and the two request readies.
   * - t + S + 1
     - ``o_cp1_valid`` rises, and coprocessor 1 takes the request
   * - t + S + 3
     - The alarm register holds the verdict of the request compare
   * - r
     - Coprocessor 0 returns the result (``i_cp0_rvalid`` and
       ``o_cp0_rready``)
   * - r + 1
     - ``o_c0_cop_rvalid`` rises with the result, and core 0 takes it
   * - r + S
     - Coprocessor 1 returns its result
   * - r + S + 1
     - Core 1 is given its result. ``o_cmp_a`` carries core 0's result of
       cycle r + 1 and ``o_cmp_b`` core 1's.
   * - r + S + 4
     - The alarm register holds the verdict of the result compare

A difference between the two coprocessors' readies or results therefore
reaches the comparators as a difference of the given vectors, and it is
handled as any other mismatch. Nothing of a coprocessor transfer is
forwarded to the commit buffer, and the fence does not gate the
coprocessor ports.

In split mode core N's buffers still connect core N to coprocessor N, and
core 1's buffers are gated by the conditions of the same cycle as core 0's.
``o_cmp_b`` equals ``o_cmp_a``, so nothing is compared. With three cores
each core's buffers are gated by its own line, which every core reads in
the same cycle, and ``o_cmp_c`` carries core 2's request and result beside
the other two vectors. A difference in one core's coprocessor traffic is
then that core's minority in the vote of the comparator. A retired core,
and core 2 in split mode, is held in reset, so its buffers are empty and
its coprocessor is held in reset too. With two cores the outputs of core
2's and coprocessor 2's ports are tied to 0.

The assertions of ``hwd_cop_buf`` check that the flags follow the count,
that a buffer never overflows or underflows, that the payload follows a
reference queue (order kept), that a presented valid stays with a stable
payload until its handshake unless its side is closed, that a flush
empties the buffer, that nothing is taken or presented while a side is
closed, and that the payload is 0 while the valid is low. Those of
``hwd_chan_cop`` check that no valid or ready leaves while the core is in
reset, that no request is taken during a halt request, that no request is
taken and no result presented during a quiesce, and that both payloads are
0 while their valids are low.
