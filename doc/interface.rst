Chambeshi-FA interface specification
====================================

Chambeshi-FA sits between one packet processor and an 8-plane cell fabric. Packets
from the host are cut into 256-byte cells, queued per destination adapter and class,
and sent against credit granted by the destination. Each flow is spread evenly over
the live planes. At the destination the cells are put back in order per source and
class, rebuilt into packets and scheduled out to 16 egress ports.

This note specifies what is seen at the ports and registers. Unit notes in the same
folder describe the internals. The names of types and constants are those of the
package ``chb_pkg``.

Clock and reset
---------------

The block has one clock, ``clk_i``, at 575 MHz, and one active-low asynchronous
reset, ``rst_ni``, whose release must be synchronous to ``clk_i``. There is one reset
domain, the APB port included. The reset synchronizer ``chb_rst_sync``
(``rtl/chb_rst_sync.sv``) is delivered for the integrator to make ``rst_ni``, and
nothing in the block instantiates it. Its output falls with its input and rises at the
second rising edge of ``clk_i`` that sees the input high (parameter ``Stages``, 2).

Reset clears every control state. RAM contents are not reset and every table is
covered by valid bits or counters. After reset is released the block runs an init
phase until the status bit ``init_done`` is set. During reset and init:

* ``host_rx_ready_o`` is low, so no host packet is accepted.
* ``host_tx_valid_o`` is low.
* The links send idle cells once out of reset, and everything received is discarded
  without being counted.
* The APB port answers from the first cycle after reset is released. Configuration
  may be written during init.

When one adapter of a system is reset, the other adapters lose the cells in flight to
and from it, and pair resync (below) brings the credit and sequence state of each pair
back. After reset every pair of this adapter with another is unsynchronized. Data
cells of an unsynchronized pair are dropped and counted, and no report or grant is
exchanged with it. ``STATUS.pairs_synced`` is set once every pair below
``adapter_count`` has resynced, which takes at least the quiet time
(``RESYNC.quiet``) after reset, so a system reset as a whole carries traffic from
then on.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - reset, active low
   * - ``adapter_id_i``
     - in
     - 8
     - this adapter's number, a strap held stable while out of reset
   * - ``host_rx_valid_i``, ``host_rx_ready_o``
     - in, out
     - 1, 1
     - host receive beat handshake
   * - ``host_rx_data_i``
     - in
     - 1,024
     - host receive data
   * - ``host_rx_seg_i``
     - in
     - 2 x ``host_rx_seg_t``
     - per-segment control and sideband
   * - ``host_tx_valid_o``, ``host_tx_ready_i``
     - out, in
     - 1, 1
     - host transmit beat handshake
   * - ``host_tx_data_o``
     - out
     - 1,024
     - host transmit data
   * - ``host_tx_seg_o``
     - out
     - 2 x ``host_tx_seg_t``
     - per-segment control and sideband
   * - ``host_tx_pause_i``
     - in
     - 16
     - pause per egress port
   * - ``link_tx_valid_o``, ``link_tx_start_o``
     - out
     - 8, 8
     - beat valid and first beat of a cell, per link
   * - ``link_tx_data_o``
     - out
     - 8 x 128
     - transmit beat per link
   * - ``link_tx_ready_i``
     - in
     - 8
     - PCS ready per link
   * - ``link_rx_valid_i``, ``link_rx_start_i``
     - in
     - 8, 8
     - receive beat valid and first beat of a cell
   * - ``link_rx_data_i``
     - in
     - 8 x 128
     - receive beat per link
   * - ``link_up_i``
     - in
     - 8
     - PCS link up per link
   * - ``link_xoff_i``
     - in
     - 8 x 8
     - xoff per link and class from the fabric element
   * - ``psel_i`` .. ``pslverr_o``
     - 
     - 
     - APB4 slave, 16-bit address, 32-bit data
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, active high

Link and class counts in the table are those of the full build. The pnr build has
the same ports. The proof build has 4 links and 2 classes.

Byte order
----------

Byte order is little-endian throughout. Byte ``i`` of a bus is bits ``[8*i +: 8]``.
Host lane ``k`` is ``data[128*k +: 128]`` and segment ``s`` is ``data[512*s +: 512]``.

Host receive bus
----------------

A beat carries 128 bytes in 2 segments of 4 lanes of 16 bytes. It moves when
``host_rx_valid_i`` and ``host_rx_ready_o`` are both high. The host must hold a beat
and its sideband stable while ready is low.

* A packet starts on any lane. Its bytes fill the following lanes in order, so every
  lane between a packet's start and its end carries data, and a beat in the middle of
  a packet is full.
* Each segment holds at most one packet start and at most one packet end. When a
  segment holds both, the end comes first (``eop_lane < sop_lane``), so up to two
  packets start in one beat.
* ``sop`` and ``sop_lane`` mark a start, and ``meta`` is valid with it: destination
  adapter, egress port, class, declared length in bytes, multicast flag and group.
* ``eop``, ``eop_lane`` and ``eop_bytes`` mark an end. ``eop_bytes`` is the number of
  valid bytes in the end lane less one. ``err`` with ``eop`` is the host error flag.
* Lanes outside any packet are idle and ignored.

The segmenter takes two packet starts per beat and 128 bytes per cycle for large
packets. Without packing every packet starts a new cell, so small packets are limited
by the ingress cell rate of one cell every 2 cycles and the host sees ready low.

A multicast packet is copied at ingress, and the host sees ready low while the copies
are made. Its group is looked up in the cycle its start is taken from the bus, and the
first copy is taken with the packet at no extra cycle. The lookup waits a cycle when a
group table access had its ``MCG_CMD`` access phase in the cycle before, and when a
multicast start with a length outside 64 to 9,216 bytes comes before it in its beat.
The lookup of a multicast packet taken while the copies of an earlier one are made
waits until they are done, and the packet then goes on a cycle after the last copy, or
two cycles after it when the packet lies in one beat. The other copies are replayed one
after the other, one cycle for each host beat that the packet touches, after a wait of
a cycle behind the packet's last beat, or two cycles when it lies in one beat. Behind
the copies of another multicast packet, a packet that touches ``b`` beats and has ``n``
destinations (``n`` at least 2) therefore holds the bus for ``2 + n * b`` cycles, or
``4 + n`` when ``b`` is 1, so 64-byte packets to 4 destinations, placed two to a beat,
take 9 cycles each on average.

A multicast packet is copied to the destinations of its group as the table stands when
its lookup reads it. The lookup sees every table write whose ``MCG_CMD`` access phase
came in an earlier cycle and none that came later. A group is written one 32-bit word at
a time, so a packet whose lookup falls between the writes of a group's words sees the
words written so far. Every copy of a packet follows the one lookup.

Host errors
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - action
   * - declared length below 64 bytes
     - packet dropped whole at its start, counted as runt
   * - destination not below ``adapter_count``
     - dropped whole at its start, counted as bad destination
   * - refused by admission
     - dropped whole at its start, counted per class as tail drop
   * - multicast group with no destination
     - dropped whole, counted
   * - bytes seen differ from the declared length
     - extra bytes discarded or missing bytes padded, packet marked bad, counted
   * - a new start on a pipeline whose packet has not ended
     - the open packet is completed with pad and marked bad, counted as missing end
   * - host error flag at the end
     - packet marked bad, counted

A packet marked bad is carried to the destination, which discards and counts it.

Host transmit bus
-----------------

The host transmit bus follows the rules of the receive bus, without ``err``. Its
sideband at each start gives the source adapter, egress port, class and length.
``host_tx_ready_i`` may fall at any beat.

A port whose ``host_tx_pause_i`` bit is high starts no new packet later than
``PauseBound`` (64) cycles after the bit rises, not counting cycles in which
``host_tx_ready_i`` is low. A packet that has started is completed unless the block is
reset. ``rst_ni`` clears ``host_tx_valid_o`` at once, also in mid-packet, so the host
must discard a packet left open when ``rst_ni`` falls.

Fabric links
------------

Each link carries a 128-bit beat per cycle in each direction. A cell is 16 beats.
``link_tx_start_o`` marks beat 0. A transmit beat moves when ``link_tx_valid_o`` and
``link_tx_ready_i`` are both high. Receive beats may have bubbles, and a receive beat
with ``link_rx_start_i`` begins a cell.

A transmitter sends a cell every 16 beats: a data cell, a control cell, a keepalive
at the configured interval, or an idle cell when nothing waits. Control cells are
owed 1 cell slot in ``ctrl_share`` (16 by default) when they wait, and data takes
every slot that control leaves unused. A control cell that goes in a slot no data cell
could use does not count against the share. The control-cell engine builds at most one
cell, or two for more than 14 messages, per destination in ``CTRL.spacing * 16`` cycles
(352 at reset), unless more than 16 destinations are in their spacing at once, and it
places each cell on a link whose next slot is owed to control when there is one (credit
note, section Transmit).

No data cell of a class whose xoff bit is high on a link starts on that link later
than ``XoffBound`` (64) cycles after the bit rises.

Receive checks
~~~~~~~~~~~~~~

Every received cell is checked before it is used. A cell that fails is dropped and
counted on its link by exactly one cause, in this order of precedence:

#. framing: a start that is not 16 beats after the previous start, or a beat without
   start after 16 beats (the partial cell is dropped);
#. header CRC-16;
#. type not one of idle, data, control, fabric and keepalive;
#. plane field not equal to the link number;
#. for data and control cells, destination not equal to ``adapter_id_i``;
#. for data and control cells, source not below ``adapter_count``;
#. payload CRC-32C.

Each link receiver holds two data cells and two control cells, in separate slots, while
they are checked and until they are taken. A good data or control cell that finds both
slots of its kind taken is dropped and counted as a receive overrun. No good cell is
overrun while every data and control cell is taken by its 16th cycle after its checks
end (link note, section Receive buffer). The control-cell engine always takes control
cells within that time, and the reassembler takes data cells within it at the links'
cell rate (reassembler note, section Receive rate). Every error other than an overrun is also reported
to plane health, because an overrun says nothing about the plane.

Control cells of all links share one control receive queue of 8 cells, which takes one
cell a cycle from the links. A control cell that finds it full is dropped and counted as
a control overrun (counter 43), and the credit loop recovers its messages by refresh and
credit sync. The engine takes full cells of 14 messages, at most 8 of them grants, at one
per 16 cycles, which is twice the guaranteed control share of eight links, and it takes
a burst of one such cell from every link at once without overrun (credit note, section
Receive rates).

Cell format
-----------

Beat 0 is the 128-bit header, ``cell_hdr_t``, with its most significant field on
bit 127. Beats 1 to 15 carry cell bytes 16 to 255. Payload byte ``p`` is cell byte
``16 + p``, for ``p`` from 0 to 235, and cell bytes 252 to 255 carry the CRC-32C of
the payload, least significant byte first.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - field
     - bits
     - meaning
   * - ``ctype``
     - 3
     - 0 idle, 1 data, 2 control, 3 fabric, 4 keepalive; others illegal
   * - ``dest``
     - 8
     - destination adapter
   * - ``src``
     - 8
     - source adapter
   * - ``cls``
     - 3
     - class
   * - ``seq``
     - 14
     - data cells: sequence number per source, destination and class
   * - ``plane``
     - 3
     - link number the cell was sent on
   * - ``first_offset``
     - 8
     - data cells: payload offset of the first in-cell header, 255 if none
   * - ``fill``
     - 8
     - data cells: payload bytes used, 1 to 236
   * - ``cont_bad``
     - 1
     - data cells: the packet continuing from the flow's previous cell is bad
   * - ``msg_count``
     - 4
     - control cells: messages carried, 1 to 14
   * - ``credit_cum``
     - 32
     - data cells: the flow's packet bytes charged so far, this cell included,
       modulo 2^32
   * - ``no_evidence``
     - 1
     - data cells: sent by a link within one gap timeout of handing back a data cell,
       so the destination's loss inference takes no evidence from it (resequencer note,
       section Gap recovery); zero in other cells
   * - ``reserved``
     - 19
     - zero when sent, ignored when received
   * - ``hcrc``
     - 16
     - CRC-16 of bits 127 to 16

The header CRC uses the polynomial 0x1021 with initial value 0xFFFF, no reflection
and no final inversion, over header bits 127 down to 16, most significant first.
The payload CRC is the standard CRC-32C (Castagnoli, reflected, initial value and
final inversion 0xFFFFFFFF) over the 236 payload bytes in order. Idle and keepalive
cells have a zero payload with its correct CRC.

Data cells
~~~~~~~~~~

A data cell's payload is a slice of its flow's byte stream. Every packet is preceded
by an 8-byte in-cell header, ``ich_t``, stored as a little-endian 64-bit word.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - field
     - bits
     - meaning
   * - ``len``
     - 14 (bits 13:0)
     - packet length in bytes
   * - ``port``
     - 4 (17:14)
     - egress port at the destination
   * - ``cls``
     - 3 (20:18)
     - class
   * - ``bad``
     - 1 (21)
     - packet is bad and must be discarded
   * - ``reserved``
     - 42 (63:22)
     - zero

Packets follow each other back to back, and a packet may continue into the flow's
next cell. An in-cell header never straddles two cells. The bytes before
``first_offset`` (or all ``fill`` bytes when ``first_offset`` is 255) continue the
packet open from the previous cell. After a packet's last byte the next in-cell
header follows if it lies within ``fill``. The charge of a cell is the number of host
packet bytes it carries, that is ``fill`` less 8 for each in-cell header. Pad bytes of
a bad packet count as packet bytes.

Sequence numbers run per flow (source, destination, class) in the order cells are
dequeued. A VOQ flush uses up one sequence number, so the destination sees a gap before
the flow's next cell and discards the packet that the flushed cells belonged to. A flush
that comes while a number used up by an earlier flush of the VOQ is still owed, with no
cell of the flow sent since, uses up none. Between two cells of a flow the sequence
therefore advances by 2 when one or more flushes came between them, and by 1 otherwise.

A data cell whose ``credit_cum`` lies beyond the grant bytes the destination has issued
to its context (``grant count x 2,048 - credit_cum`` negative, modulo 2^32) is dropped
on arrival, before it takes buffer or a cell handle, and counted (counter 44). The
resequencer then treats its sequence number as lost. A forged grant can therefore cost
only the cells of its own flow.

Control cells
~~~~~~~~~~~~~

A control cell carries ``msg_count`` messages of 16 bytes, ``ctrl_msg_t``, at payload
bytes ``16*i``. Unused message slots and payload bytes 224 to 235 are zero. Each
message holds its type in bits 127:124 (``mtype``), its sender in bits 123:116
(``sender``), a class in bits 115:113 (``cls``) and a 113-bit body in bits 112:0. The
body formats are in the package (``report_body_t``, ``grant_body_t``,
``resync_body_t``, ``resync_answer_t``), and their handling is specified in the credit
note (credit.rst). Each body's fields lie from bit 112 down in the order of their tables
there.

A message is malformed, and is dropped and counted while the rest of the cell is used,
when its type is not one of report, grant, resync request and resync answer, its class
is not below the class count, its sender differs from the cell's source, or a field is
out of range.

Fabric cells
~~~~~~~~~~~~

Fabric cells come from the fabric element of a plane. Payload bytes 0 to 31 hold a
reachability bitmap in which bit ``d`` (bit ``d mod 8`` of byte ``d / 8``) is set when
destination ``d`` can be reached over that plane. Fabric cells need not carry a
destination or source.

Flows, contexts and queues
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - object
     - key
     - count in the full build
   * - VOQ (ingress flow)
     - destination, class
     - 2,048
   * - resequencer context
     - source, class
     - 2,048
   * - egress queue
     - egress port, class
     - 128

Packets of one flow to one egress port are delivered in the order they were received
from the host, whatever planes their cells took. Packets of different flows have no
order between them.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - two packets of one beat to one VOQ
     - stored in lane order, the lower lane first
   * - a grant and a flush of the same VOQ in one cycle
     - the flush takes effect first and the grant is then applied, so its credit is
       returned through the next report
   * - an arrival and a release on one resequencer context
     - the arrival is classified against the state after the release
   * - an APB write to a counter in the cycle it counts
     - specified in the register note (registers.rst)

Loss recovery
-------------

The credit loop counts packet bytes cumulatively so that a lost cell never leaks or
double-frees a reservation. A data header carries the flow's bytes charged so far, and
a report carries the bytes used or returned so far and the next send sequence. The
destination releases reservations by the difference between successive cumulative
values, in sequence order, so a skipped cell is covered by the next value it sees.

The following rules hold. The source timeout of the first rule is not built yet:

* A report's next send sequence starts the gap timeout of a context whose last cells
  were lost, so the open packet is discarded and its reservation released even when no
  later cell arrives. Every report that the egress credit scheduler keeps is passed to
  the resequencer. None is kept during the resequencer's init walk, because the link
  receivers take no cell until it has ended. A report from a source at or above
  ``adapter_count``, which can still be on its way when ``adapter_count`` is lowered, is
  dropped, counted as ``report_bad`` and not passed on. A source
  whose reports stop for a configured time has its open packets discarded and its
  reservations released.
* Below the low-buffer watermark (``ECS_LOW_WATER`` free granules beyond every
  reservation) only the context of the oldest open packet is granted, up to that
  packet's remaining bytes plus one cell payload, rounded up to whole grants. The
  watermark resets to 330 granules, the worst-case buffer use of that amount (5 grants
  of 66 granules). With no packet open and no grant reserved, one grant is made whatever
  the watermark. The credit note (credit.rst) defines the oldest open packet.
* When a gap timer starts it records the highest sequence seen. On expiry every sequence
  still missing up to that value is skipped in one cascade, so a source's failed link
  costs one timeout, not one per lost cell.
* A cell must reach its destination within 12,288 sequence numbers of its flow (three
  quarters of the sequence space). A cell delayed longer may be taken for a new one.
* A grant that passes the message checks but counts ahead of the grants its destination
  issued (forged, or corrupted past the CRCs) is applied at the source when its step is
  within ``ctrl.grant_cap``. The destination catches up with the source's next report
  that counts at most ``ctrl.grant_cap`` grants ahead, counts it as ``report_bad`` and
  reserves the grants it never issued, so the flow goes on without a resync (credit
  note, section Reports). A report further ahead is dropped and counted, and it starts
  a resync of that flow's class with its source (credit note, section Class resync).
  The flow is granted nothing from that report until the destination has taken the
  source's applied count, after the source has returned its credit of the class. The
  flow's cells in flight are dropped and counted as ``unsynced`` or as late, and no
  other flow loses a cell.

Pair resync
-----------

An adapter resyncs with every other adapter below ``adapter_count`` after reset, and
with a source that has fallen silent. It first waits ``RESYNC.quiet`` cycles, so that
its own cells and messages still in the fabric are gone, then runs the handshake of the
credit note (credit.rst, section Pair resync) with each peer. The adapter's pair with
itself needs no resync and counts as synchronized from reset. The peer answers with its
counts, and both ends take the other's counts rather than zeroing their own. So no
grant, report or cell sent before the resync can give credit or data that the other
end does not expect. A resequencer context moves to its new next expected sequence
only through the skip cascade, so no stored cell is stranded.

* ``RESYNC.quiet`` must be at least the fabric's round trip and at least twice
  ``RSQ.gap_timeout``. The reset default (4,600 cycles, 8 us) meets this for the
  default gap timeout and a round trip up to the margin of the later handshake.
* A resync attempt that is not answered is started again after a whole quiet time in
  which it sent nothing.
* Answers are awaited from two peers at a time, and the commits to the others wait
  their turn, so no answer is dropped however many peers resync at once.
* A repeated or delayed resync message never resets a pair that has finished its
  resync.
* A data cell of the peer that arrives in the first cycles after the pair has
  resynced may have a sequence number behind the new next expected and is then dropped
  as late.

A source is silent when it holds reservations or an open packet at this adapter and no
control message has come from it for two whole periods of ``SILENT.time`` (0 turns
this off). Its contexts move up to the next send sequence of its last report, and by at
least one sequence number, so its open packets are discarded with a gap. Its
reservations are released and the pair leaves synchronization, so nothing more is
granted to the source. The pair's first hello is owed ``RESYNC.quiet + 1`` cycles after
that, or as long after a later source found silent. Every grant still in the fabric
therefore reaches the source before its serve and is counted in its answer. The hellos of that resync ask the source's serve to take
one sequence number in every class, so the first cell the source sends after the resync
is the one each context expects. ``SILENT.time`` must exceed the report refresh period (``ctrl.refresh``
times ``adapter_count``), since a live source that holds credit, or whose packet is open
here with its rest still queued, reports at least once a period.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - path, on an empty system with credit held
     - bound
   * - start of a 1,500-byte packet in to its first cell on a link
     - 48 cycles
   * - last cell in on a link to end of packet out on the host bus
     - 64 cycles plus the plane skew

The first bound applies to the first copy of a multicast packet and to a packet that
lands in a cell held open for packing. Later copies of a multicast packet are replayed
after the packet has ended, so the bound does not apply to them.

The first bound is shared out over the stages below. Each fixed part is a number of
cycles that every packet takes. The waits depend on the phase of the packet's start
against the 2-cycle slots and the spray's rotation of links, and on the links still
left in the flow's plane round (spray note, section Plane rounds).

.. list-table::
   :header-rows: 1
   :widths: 50 16 34

   * - part of the path
     - fixed
     - wait
   * - segmenter, from the host beat of the start to the first cell taken by the VOQ
       manager (its stages are listed in the segmenter note, section Performance)
     - 15
     -
   * - VOQ manager, cell taken to its VOQ update
     - 3
     - up to 1, for the next slot
   * - request and credit unit, VOQ update to the first dequeue token
     - 3
     -
   * - spray decision, token to dequeue
     - 3
     - up to 14, for the turn of a link left in the flow's round
   * - cell read, stamp and push into the link FIFO
     - 7
     -
   * - link transmit, push to the first beat on the link
     - 2
     - none on an idle link
   * - total
     - 33
     - up to 15 before the link

The link's cell boundaries follow the spray's rotation, so a decision for a link meets
that link's next boundary, and on an idle link a due keepalive or owed control cell
lets the first data cell go ahead (link note, Cell slots). A flow whose round is empty
takes the link of the next slot with no wait. A flow with one link left in its round
waits for that link's turn, which is the worst case, so a unicast packet takes at most
33 + 1 + 14 = 48 cycles. The first copy of a multicast packet takes the same cycles,
unless its lookup waits a cycle for a group table access or a multicast runt in its
beat (Host receive bus). ``make test TESTS=dv/unit/latency`` measures 33 to 48 cycles
over the 176 packets of each of its runs, unicast and multicast, on fresh VOQs and on
VOQs with every count of links left in the round at every slot phase.

Registers
---------

The APB4 port has a 16-bit address and 32-bit data. Accesses take no wait states, and
a read returns the register's value in the setup cycle.
``pslverr_o`` is raised for an unmapped address and for a write to a read-only
register. The register map, the counters and the interrupts are specified in the
register note (registers.rst).
