7. Split-Lock Controller
========================

The split-lock controller (``hwd_split``) owns the two system ports. In lock
mode system port 0 carries the commit buffer's port and port 1 drives no
valid and no ready. In split mode port N carries core N's AXI4 requests from
the channel (``o_split_req[N]``) and returns the system's responses to it,
through a registered output stage per port. The mode itself, and the
sequences that change it, belong to the sequencer (section 6.2), whose
``o_split`` drives ``i_split``.

The unit contains the modules listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``hwd_split``
     - Port routing, fail-stop gating, owed write bursts, idle status
   * - ``hwd_split_slice``
     - Two-entry register slice of one AXI4 channel

7.1 Ports
---------

The ports of ``hwd_split`` are listed in the following table. All are
synchronous to ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 25 8 17 50

   * - Port
     - Dir
     - Type
     - Function
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - core clock and synchronous active-low reset
   * - ``i_split``
     - in
     - logic
     - 1 selects split mode
   * - ``i_failstop``
     - in
     - logic
     - fail-stop from the fault unit (either copy)
   * - ``i_failstop_next``
     - in
     - logic
     - fail-stop in the next cycle (``o_failstop_next`` of the fault unit)
   * - ``i_core_rst_n[N]``
     - in
     - logic
     - core N held in reset when low, as given to the core in split mode
   * - ``i_cbuf_req``, ``o_cbuf_rsp``
     - in, out
     - ``axi_req_t``, ``axi_rsp_t``
     - commit buffer's system port, connected to port 0 in lock mode
   * - ``i_split_req[N]``, ``o_split_rsp[N]``
     - in, out
     - ``axi_req_t``, ``axi_rsp_t``
     - core N's AXI4 port from the channel, used in split mode
   * - ``o_sys_req[N]``, ``i_sys_rsp[N]``
     - out, in
     - ``axi_req_t``, ``axi_rsp_t``
     - system port N
   * - ``o_idle``
     - out
     - logic
     - every output stage of both ports is empty and no admitted write
       burst is waiting for W beats

7.2 Routing
-----------

The connection of each port in the two modes is given in the following
table. ``i_split`` is taken directly as the multiplexer select, so the mode
must change only while both ports are idle (section 7.5).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Signal
     - Lock mode
     - Split mode
   * - ``o_sys_req[0]``
     - ``i_cbuf_req``
     - output stage of port 0
   * - ``o_sys_req[1]``
     - 0
     - output stage of port 1
   * - ``o_cbuf_rsp``
     - ``i_sys_rsp[0]``
     - 0
   * - ``o_split_rsp[N]``
     - ignored by the channel
     - output stage of port N

In lock mode the output stages see no responses, so they stay empty.

7.3 Output stages
-----------------

Every AXI4 channel of a split-mode port (AW, W and AR toward the system, B
and R toward the core) passes through one ``hwd_split_slice``. A slice holds
an output register and a skid register. Its ready toward the source is the
empty skid register, so no combinational path runs from a system input to a
core output or back. One beat per cycle passes while the destination is
ready, and each direction adds one cycle of latency. A presented valid
stays, with its payload unchanged, until its handshake.

A W beat is admitted from the core only for a write burst whose AW has
already been admitted. The port keeps the lengths of up to 8 such bursts,
which is the core's outstanding write limit, and a beat count within the
current burst. AWREADY toward the core is low while the queue is full.
AXI4 allows this order because AWREADY never waits for WVALID. Toward the
system the W and AW stages run independently, so a W beat can leave ahead
of its AW while the system holds AWREADY low. W is not held back for its
AW, because a subordinate may wait for WVALID before it asserts AWREADY.

7.4 Fail-stop
-------------

While ``i_failstop`` or ``i_failstop_next`` is high, AWREADY, WREADY and
ARREADY toward both cores are low, so nothing new is admitted. Admission
stops in the cycle before fail-stop because an output stage presents a
request one cycle after it takes it. A request taken in that cycle would
otherwise rise on the system port in the first fail-stop cycle. A request
presented in an output register is sent, because a presented valid is never
withdrawn. For every write burst whose AW was admitted, the port generates
the missing W beats itself with zero strobes and zero data, ending with
WLAST at the burst's length, so the system never waits for write data. B and R beats
from the system are taken at once and dropped, because no core will take
them before block reset.

The skid registers can hold a request taken before fail-stop. An AR there
is dropped (``i_drop_skid`` of the AR slice), so the port sends no read
that it had not presented. An AW there is sent after the presented one,
because W beats of its burst can have left ahead of it. A W beat there
leaves with zero strobes. A strobe-cut register is set in fail-stop once
the W output register is empty or its beat has its handshake, and from
then on every W beat on the port has its strobes forced to zero. Only the
beat presented in the first fail-stop cycle keeps its strobes.

The B and R slices of a port empty while their core is held in reset
(``i_core_rst_n``), and their valids toward the core are gated by that
reset in the same cycle. A response that waited for a core's BREADY or
RREADY when fail-stop put the core into reset is therefore dropped, as is
one that the system returns later. ``hwd_dcls`` forms ``i_core_rst_n`` from
the sequencer's core reset and, in the 3-core build, the retired flags,
as the channel does for the cores in split mode.

The commit buffer's port applies its own fail-stop rule in lock mode.
``hwd_dcls`` holds the buffer's admission inputs low while the fault unit's
``o_failstop_next`` is high, so the buffer also issues no request in the
cycle before fail-stop.

7.5 Mode changes
----------------

The sequencer changes ``i_split`` only while both cores are halted with no
outstanding transaction. Lock exit switches after the released writes of
the last epoch have drained, and lock entry switches with both cores in
reset. The controller asserts the following conditions at the end of
``hwd_split``:

* ``i_split`` changes only while ``o_idle`` is high and the commit buffer
  presents no AW, W or AR valid,
* ``i_split`` falls only when the channel presented no split-mode valid in
  the cycle before,
* in split mode the commit buffer presents no valid, and in lock mode port 1
  drives no valid and no ready,
* on each system port in split mode a valid stays, with a stable payload,
  until its handshake,
* in fail-stop and in the cycle before it no AW, AR or core W beat is
  admitted, no AW or AR valid rises toward the system in fail-stop, and
  every W beat admitted in fail-stop has zero strobes,
* in fail-stop a W beat on a system port has nonzero strobes only if it was
  presented without a handshake in the cycle before, and in split mode no
  AR follows an AR handshake made in fail-stop,
* a core held in reset is shown no B or R valid,
* a W beat is admitted only while a burst is owed beats, WLAST matches the
  AW length, and the length queue never overflows.

7.6 Reset and timing
--------------------

The valid bits of the slices, the owed queue pointers, the beat counts and
the strobe-cut registers are reset by ``i_rst_n``. Payload registers are not reset. Every ready that
a slice gives is low while ``i_rst_n`` is low, and ``i_split`` is low after
reset, so neither system port presents or accepts a transfer in reset. The
longest paths are the length compare of the owed queue and the routing
multiplexer in front of the system outputs.
