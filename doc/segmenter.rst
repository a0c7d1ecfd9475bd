Segmenter
=========

The segmenter takes packets from the host receive bus, checks them, asks the VOQ
manager to admit each one and cuts it into data cells for its VOQ. Every packet is
preceded by an 8-byte in-cell header. With packing, packets of one VOQ follow each
other back to back in the VOQ's open cell. Cells are cut through: a cell leaves as
soon as it is closed, with its payload CRC-32C already computed.

Pipeline
--------

A host beat goes through these stages in order:

* an input buffer of two beats, which lets ``host_ready_o`` come from a register and
  stores with each beat its pieces (``chb_seg_pieces``), beside the multicast group
  lookup (``chb_seg_lookup`` and ``chb_seg_mcast``), which starts from the beat taken off
  the host bus;
* parse (``chb_seg_parse``), which takes the pieces of the beat in order (the end of the
  open packet and up to two new packets), drops packets that fail their checks, cuts
  bytes beyond the declared length, adds pad, and replays multicast copies;
* request (``chb_seg_request``), which holds two groups, so that parse sees a ready
  from a count, and sends each new packet's admission request with the number of cells
  it will open;
* a register and a queue of eight groups in a RAM (``chb_seg_queue``), where work waits
  for its admission answers;
* allocation (``chb_seg_alloc``), which takes each start's admission answer, finds the
  entry of its VOQ in the pool of open cells or takes a new one, closes the cell of an
  entry it takes over, and closes cells on their timers (``chb_seg_timers``);
* planning (``chb_seg_plan``), which takes groups through a queue of two, so that
  allocation sees a ready from a register, and works out the fill each op finds and
  leaves in the open cell of its entry, where it spills into a new cell, fills its cell
  or closes it at the packet's end, whether a start still opens the cells it asked for,
  and by how much the beat is turned to put the op's bytes at their offset;
* a queue of two groups, so that planning sees a ready from a count;
* placement (``chb_seg_place``), which takes the planned ops in order while buffers,
  close credit and return room last, takes buffers from a free list (``chb_seg_free``),
  closes cells, and gives back admitted cells it will not use (``chb_seg_ret``);
* cell storage (``chb_seg_cellbuf``), where the beat is turned for each op in the cycle
  of placement, the bytes are written into lane RAMs, and closed cells wait to be read
  out;
* the CRC stage (``chb_seg_crc``) and an output queue of two cells.

The pieces of a beat are worked out as it enters the input buffer, which takes a cycle
anyway, so parse does not wait for them. A piece holds its first byte, its byte count,
how it ends (at an end, at a new start or past the beat) and the end's error flag. A
new packet's piece also holds its checks (runt and destination) and its byte counts
against the declared length: the bytes taken, whether its last declared byte is in the
piece, and the declared bytes still missing after it. The input side tracks whether a
packet is open between beats, as parse takes them. Only the first piece of a beat can
continue a packet, so parse takes only that piece's counts from its own state, which
holds the declared bytes still missing.

Each cycle one group of up to three pieces moves between stages, so the unit takes two
packet starts and 128 bytes per cycle. ``chb_seg_pool`` holds allocation, planning,
placement, the queues between them and the timers, and shares the close credit between
allocation and placement. A flush is taken into a register at the port, and the request
stage, allocation, planning and placement all see it in the next cycle.

Planning keeps its own fill of every entry and updates it for a whole group at once,
as if every op of the group went on. Placement never reorders or skips an op, it only
holds it back, and both stages apply a flush in the same cycle, so placement reaches
the same fills later. Each op's spill, full and
close points and a start's cell count are compares of the fill with values of the op
alone. An op finds the fill that the op before it on its entry leaves, which is that
op's own fill, none, its sum or its wrap. Up to two ops back, each of these is a fill
read from the entries plus sizes of the ops alone, so every op is fitted to each fill
it can find side by side, and the fit is picked once the ops before it are decided.
Planning reads the fills of the entries of both groups waiting and picks the head's
after the read.
Placement keeps the buffers, the running totals of the open cells and the packet in
progress, and stops a group at the first op whose buffers, closes or return do not
fit. Its writes, bad marks and closes enter the cell buffer's first stage without a
register of their own.

The request stage compares the VOQs of each group that can be decided in the next
cycle (the group being decided, the other group waiting and the group coming in) with
its table and the pool, and keeps the matches of the next group in registers. The
table entries that the starts of a cycle take reach the next cycle through a match of
VOQs between the two groups, and pool entries that allocation gave a new VOQ are
masked, so a start still sees the table and the pool as they stand at the start of its
own cycle. Allocation takes its match of entries with the request table and with a
flushed VOQ from the cycle before, and keeps an entry busy for a cycle after it was
pinned or taken, which covers a VOQ that entered the table or an entry in that cycle.
In the request stage and in allocation each op is worked out as if the ops before it
went on, so only the stall runs from op to op. A start behind an earlier start of its
VOQ in the same group counts its cells from the earlier start's fill, with both
remainders in one sum. The group queue fills its output
registers only where they have room without the pop of the cycle, so allocation's pop
only shifts them.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - port
     - dir
     - meaning
   * - ``glb_i.adapter_count``
     - in
     - destinations at or above it are unknown
   * - ``cfg_i.pack_hold``, ``cfg_i.pack_idle``
     - in
     - close timers of the open-cell pool, in cycles (see Packing)
   * - ``init_done_i``
     - in
     - ``host_ready_o`` stays low until it is high
   * - ``host_valid_i``, ``host_ready_o``, ``host_data_i``, ``host_seg_i``
     - in, out
     - host receive bus
   * - ``adm_req_valid_o[i]``, ``adm_req_o[i]``
     - out
     - admission request, ``voq`` and ``cells``; port 1 is used only with port 0
   * - ``adm_rsp_valid_i[i]``, ``adm_rsp_ok_i[i]``
     - in
     - answer to the request on port ``i``, exactly ``AdmLatency`` cycles after it
   * - ``adm_ret_valid_o``, ``adm_ret_o``
     - out
     - admitted cells given back, ``voq`` and ``cells`` (at least 1)
   * - ``cell_valid_o``, ``cell_ready_i``, ``cell_o``
     - out, in
     - cells to the VOQ manager (``icell_t``), each with a ``fill`` of at least 1
   * - ``flush_valid_i``, ``flush_voq_i``
     - in
     - VOQ flushed by the VOQ manager, taken in any cycle
   * - ``credit_idle_i[v]``
     - in
     - VOQ ``v`` holds credit but no complete cell
   * - ``mcg_req_valid_i``, ``mcg_req_i``
     - in
     - group table access, taken in any cycle
   * - ``mcg_rsp_valid_o``, ``mcg_rsp_rdata_o``
     - out
     - read answer, 3 cycles after the read
   * - ``ev_o``
     - out
     - counter increments (``seg_ev_t``), one cycle after their events and two for flush
       cuts

``host_ready_o`` is low in reset, while ``init_done_i`` is low, and when the input
buffer is full. Flushes and group table accesses are taken in every cycle out of reset,
also before ``init_done_i`` rises.

Host receive
------------

The segmenter follows the host receive rules of the interface specification. It decodes
each beat in lane order. An end closes the open packet. A start while a packet is open
closes that packet first as a missing end, and the open packet's bytes are then the full
lanes before the new start. An end or data lanes with no open packet are ignored.

A new packet is checked at its start, in this order:

#. a declared length below 64 or above 9,216 bytes drops it as a runt;
#. a multicast packet whose group has no destination below ``adapter_count`` is
   dropped as an empty group;
#. a unicast destination not below ``adapter_count``, as it stands when the beat enters
   the input buffer, drops it as a bad destination.

A dropped packet leaves no trace but its counter. Its bytes are consumed up to its end.

A packet that passes is completed to exactly its declared length. Bytes beyond it are
discarded, and a packet that ends short is padded with zero bytes. Such a packet is
marked bad, and so is a packet ended by a new start or with ``err`` at its end. The
cause is counted once, as a missing end first, then a host error, then a length
mismatch.

Admission
---------

Each packet that passes its checks sends one request when its start reaches the request
stage. The first start of a cycle uses port 0 and the second port 1. ``cells`` is the
number of new cells the packet will open. Without packing it is
``ceil((len + 8) / 236)``. With packing a packet that lands at fill ``f`` of an open cell
opens ``ceil((f + len + 8) / 236) - 1`` new cells, or ``ceil((len + 8) / 236)`` when
its VOQ has no open cell.

The request stage works out ``f`` before the packets ahead of it are admitted, so it
assumes they all are. It reads each start's VOQ in its table of packets in flight and
in the pool, both as they stand at the start of the cycle, and a second start of the
same VOQ in one group takes the fill that the first leaves. When a request for a VOQ
is refused, or the VOQ is flushed, the VOQ takes no new request until its earlier
packets have completed at placement. A packet already requested whose count no longer
matches the cells it would open at the fill planning finds is dropped at placement. It
is counted as an admission drop, or as a flush cut when its VOQ was flushed. Only requests for the refused VOQ issued up to ``AdmLatency + 1``
cycles after the refused request, or for the flushed VOQ up to the cycle after the
flush, can be dropped this way.

Every admitted cell is either sent carrying payload or given back to the VOQ manager
exactly once on ``adm_ret_valid_o`` / ``adm_ret_o`` (``voq`` and ``cells``), which
releases its reservation. A cell is given back in these cases:

* all the admitted cells of a packet dropped at placement after admission;
* on a flush, the VOQ's open cell, which is dropped;
* on a flush, the cells that the VOQ's packet in progress has not opened yet.

Returns wait in a queue of four and leave at most one per cycle. Placement gives back
at most one dropped packet per cycle and waits while the queue has no room for it, so
that a flush always finds room. No cell without payload is sent.

A refused packet is dropped whole and counted as an admission drop.

Cells
-----

A cell's payload is a slice of its VOQ's byte stream. The segmenter fills the
``icell_t`` meta as follows.

* ``fill`` is the payload bytes used. Payload bytes at and beyond ``fill`` are zero.
* ``first_offset`` is the offset of the cell's first in-cell header, or 255 if none.
* ``charge`` is ``fill`` less 8 for each in-cell header, pad included.
* ``cont_bad`` marks the packet that continues into the cell as bad.
* ``pcrc`` is the CRC-32C of the 236 payload bytes.

A bad packet is marked in its in-cell header when that header's cell is still open at
the packet's end on the host bus. Otherwise ``cont_bad`` is set in the cell holding its
last byte. With ``h`` the header's offset and ``r`` the smaller of the bytes received
and the declared length, the header's cell is open when ``h + 8 + r`` is below 236, or
equal to 236 with at least the declared length received. A cell holding a packet's last
byte is not closed before that packet's end has been seen.

Without packing a packet starts a new cell at offset 0, and its last cell closes at its
end. A packet never shares a cell with another.

Packing
-------

With packing, the pool holds up to ``PoolEntries`` (32) open cells, one per VOQ. A
packet is appended at its VOQ's fill. A cell closes:

* when it is full;
* at a packet's end when fewer than 8 bytes are left, so an in-cell header never
  straddles two cells;
* when its entry is taken for another VOQ, the least recently used entry first;
* when its VOQ has shown ``credit_idle_i`` for ``pack_hold`` cycles in a row, unless
  ``pack_hold`` is 0;
* when no byte has been added for ``pack_idle`` cycles, or at once when ``pack_idle`` is
  0.

The idle timer cannot be turned off. A VOQ's backlog does not count its open cell, so
the VOQ of a lone packet gets no credit and its cell would never close on the hold timer
alone.

An entry whose VOQ has packets requested or in progress is never taken and never closes
on a timer, because the requested cell counts were worked out from its fill. The request
stage reads the pool's fills, so it pins the entry of every start of the group it is
deciding, whether or not that start is requested in the cycle. Allocation leaves a
pinned entry alone. An entry that allocation takes while its start still waits ahead of
the request stage is no longer that VOQ's when the start is decided, so the start finds
no open cell.

Allocation chooses two candidates a cycle from the state at the start of the cycle:
free entries first, lowest first, then the least recently used entries that are neither
pinned nor busy. A start whose VOQ has no entry takes the next candidate, so at most two
starts a cycle take new entries. A cell closes on its timers only in a cycle in which no
start takes a new entry. Placement then finds the entry ready, with the evicted cell
already closed. A flush empties the VOQ's cell but leaves its entry with the VOQ.

The pool keeps full packing rate while no more than ``PoolEntries`` VOQs receive small
packets at once. Beyond that, cells are closed early to free entries. We measured the
figures below with the VOQ manager taking one cell every 2 cycles and the host sending
back to back, and the unit test checks them.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - 64-byte packets
     - rate
     - checked against
   * - 1 to 32 active VOQs, random order
     - 476 to 484 Gb/s
     - 400 Gb/s
   * - 32 active VOQs in strict turn
     - 445 Gb/s
     - 400 Gb/s
   * - 64 active VOQs, random order
     - 296 to 301 Gb/s
     - 250 Gb/s
   * - 64 active VOQs in strict turn
     - 147 Gb/s (one cell per packet)
     - not checked

A strict turn over more VOQs than entries evicts every cell before its next packet, so
each packet costs a cell.

Multicast
---------

The group table holds a bitmap of ``NumAdapters`` destinations for each of the 4,096
groups, in one ``chb_ram_1p`` per 32-bit word. A software write to a word of a group
that was never written since reset clears the group's other words, and a group never
written reads as zero, so no valid bit per word is needed. A group is marked as written
when its first write reaches the table. A write looks its group's mark up in its own
cycle and a read in the cycle its answer leaves the table, both from registers, so the
paths from the ports to the table RAMs carry the address alone. A software access is
taken into a register and reaches the table in the next cycle, where it goes ahead of
packet lookups, so a lookup may wait a cycle. A read answers 3 cycles after it is asked on
``mcg_rsp_valid_o``. Accesses may come in every cycle, and a read sees every write asked
before it.

A multicast packet's copies go to its group's destinations below ``adapter_count`` in
ascending order, each with the packet's class, and each is admitted on its own.

Lookups start at the host port (``chb_seg_lookup``). Every start of a beat taken from
the host that is multicast and not a runt (the rule of parse) asks for one lookup, in
start order. The destination list (``chb_seg_expand``) holds the destinations of one
packet, so a lookup is issued only while the list is empty and no lookup is in flight,
and a software access of the same cycle goes first. When no group waits, the first such
start of the beat being taken reads the table in that cycle, with its group straight
from the port. The table's enable and address in that cycle follow the start and
multicast flags alone, because the length check is slow from the port, so the table may
be read for a multicast runt and the answer is then dropped. A good start that follows a
multicast runt in its beat is therefore looked up from the queue, a cycle later. Any
other start waits in a queue of four groups. The queue never overflows, because every
start in it is held in the input buffer, at most two in each of its two beats. Its head
is issued as soon as the list and the table are free.

The answer comes out of the table in the next cycle. It is masked to the destinations
below ``adapter_count`` as it was a cycle earlier, and in the same cycle a tree over the
bitmap finds the lowest destination and whether another follows. That first destination
(or an empty mark when there is none) is written into the list's queue of two. The list
walks the rest of the bitmap one 32-bit word at a time, from the cycle after. In each
cycle it takes the lowest set bit of the current word, and when the word runs out it
moves to the next word that holds a destination, chosen from flags kept since the bitmap
was loaded, so the walk gives one destination every cycle across word boundaries.

Parse takes a multicast start once the start's first destination is in the queue. It
also takes the start a cycle earlier, in the cycle the table answers, when the packet
goes on past that beat. The start's op then leaves parse with its VOQ not yet known, and
in the next cycle the destination is put into the op at parse's output and into the
packet state. An op whose group has no destination is removed there and counted as an
empty group, and a group held at the output keeps the change. A packet that lies in one
beat waits for its destination, because its end decides at once whether copies are
replayed.

A multicast start taken from the host in cycle ``t`` with nothing waiting reads the
table in ``t``, and parse takes it in ``t + 1`` as it would a unicast start, so the
first copy takes no extra cycle. A lookup delayed by a software access or by a multicast
runt ahead of it in its beat is a cycle late. A lookup that waits for the copies of an
earlier packet is issued in the cycle after the last copy's last op, and its start goes
on a cycle after that, or two cycles after for a packet that lies in one beat.

Each replayed copy takes the next destination at its last beat, so copies of a packet
that lies in one beat follow each other every cycle. A copy takes a cycle for each beat
that the packet touches. The first replay reads the buffer from the cycle after the
packet's last beat, and a packet of one beat waits a cycle more, because a beat is
stored a cycle after parse takes it and a read of the word being stored would return
the old word. The first copy goes through as the packet arrives, and the packet is kept
in the replication buffer of one jumbo packet plus one beat. When the packet has ended,
the other copies are replayed from the buffer, one beat per cycle, while the host sees
ready low. The beat that ends the packet stays in parse until the last copy is placed,
so a packet that starts in that beat is not mixed into a copy's VOQ stream and does not
overtake it. That packet may be multicast too, and its lookup then waits until the
copies are done.

A packet's copies follow the group's contents as the lookup reads them. A software
write reaches the table in the cycle after it is asked, so a lookup sees every write
asked before its own cycle. Words of a group are written one at a time, so a lookup
between the writes of one group sees the words written so far.

Without multicast (``CHB_NO_MULTICAST``) every multicast packet is dropped as an empty
group, and group table reads answer zero.

Flush
-----

A flush of a VOQ takes effect at planning and placement in the cycle after it is
announced. The VOQ's packet in progress at placement has the rest of its bytes dropped
and is counted as a flush cut, and the VOQ's open cell is dropped. Planning empties the
VOQ's cell and drops its own packet in progress of the VOQ, so ops planned after the
flush find the cell empty. A start of the VOQ that was planned before the flush and is
not yet placed was planned into the dropped cell, so placement drops it whole, counts it
as a flush cut and gives its cells back. It was requested before the flush. Packets that had completed in that cell are
counted as flush cuts too. The dropped cell and the cells the packet in progress had
not opened are given back in one return. Cells already closed are sent. Packets of the
VOQ requested before the flush and placed after it go into a new cell, unless their
cell count no longer matches (see Admission). The VOQ manager keeps every reservation
across a flush, so a packet requested in the cycles just before the flush is either
sent whole, in part with the rest given back, or given back whole.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - ``seg_ev_t`` field
     - counts
   * - ``pkts``
     - packet copies whose last byte has left in a cell
   * - ``runt``
     - packets with a declared length outside 64 to 9,216 bytes
   * - ``bad_dest``
     - unicast packets to an unknown destination
   * - ``mc_empty``
     - multicast packets with no destination
   * - ``adm_drop``
     - copies refused, or dropped after a refusal because their count no longer matched
   * - ``len_mismatch``, ``missing_eop``, ``host_err``
     - copies placed and marked bad, by cause
   * - ``flush_cut``
     - copies cut or discarded in the segmenter by a flush

Every accepted packet copy is counted in exactly one of ``pkts``, ``runt``,
``bad_dest``, ``mc_empty``, ``adm_drop`` and ``flush_cut``. Bad copies are also counted
by their cause when placed.

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - measured in the unit test
     - result
   * - start of a 1,500-byte packet in to its first cell out, empty unit, unicast
     - 16 cycles
   * - the same, behind a smaller packet held open in its VOQ's cell
     - 16 cycles
   * - the same, first copy of a multicast packet
     - 16 cycles
   * - 64-byte packets without packing
     - 147 Gb/s, one cell every 2 cycles
   * - 65-byte packets with packing, 8 VOQs
     - 478 Gb/s
   * - 1,500-byte packets, without and with packing
     - 493 and 541 Gb/s
   * - 9,216-byte packets, without and with packing
     - 530 and 546 Gb/s
   * - IMIX (7:4:1 of 64, 576 and 1,500 bytes) with packing
     - 527 to 537 Gb/s

The rates are taken with the host sending back to back and the VOQ manager taking a cell
every other cycle, so every large-packet figure is the cell rate of the VOQ manager. A
range gives the figures of the two simulators, whose random choices differ.

The segmenter's share of the bound from a packet's start to its first cell on a link
is given in the latency budget of the interface specification. It is the stages that a
packet's start and its first cell must pass, counted from the host beat that holds the
start to the cycle its first cell is on ``cell_o``:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - stage
     - cycles
   * - input buffer, parse and the group buffer of the request stage
     - 3
   * - request, the admission answer (``AdmLatency``) and the answer taken in
     - 4
   * - allocation, planning, and placement of the first beat with its rotation
     - 3
   * - placement of the second beat, which every 1,500-byte packet needs to fill its
       first cell
     - 1
   * - write, RAM read and lane select of the cell buffer
     - 3
   * - CRC stage and output queue
     - 2

That is 16 cycles, also for the first copy of a multicast packet, whose group is read
in the cycle its start is taken from the host and whose VOQ is filled in behind parse
(see Multicast).
A packet that lands behind a smaller packet held open in its VOQ's cell by the packing
timers takes no longer, because its start is placed in that cell at once and the cell
closes when the packet fills it. No cell can leave before its packet is admitted, so the
admission round trip is the largest part.

Storage
-------

Cells are built in ``NumEntries + CloseDepth`` buffers of 236 bytes, 48 with packing and
12 without. An entry owns the buffer of its open cell and takes one only for bytes, so
an end that arrives after its packet's bytes filled a cell opens none. A cell that
closes keeps its buffer until it is read out. Up to ``CloseDepth`` closes (16 with
packing, 8 without) wait for read-out, and that credit bounds the closed cells, so a
placement never waits for a buffer. We made the queue 16 deep with packing because many cells can fill within
a few cycles when VOQs are served in turn, and with 8 the 32-VOQ rate in strict turn
fell to 376 Gb/s.

Up to four closes a cycle enter the queue, two from allocation (evictions and timers)
and two from placement. Both stages work from the credit at the start of the cycle.
Placement may take two closes of it, and allocation only what is left beyond those two.
Without packing, an entry is held from the allocation of its packet's start to the
packet's end at placement, and the four entries bound the starts in flight between
allocation and placement.

The buffers are held in RAMs that take no byte mask, so a cell is split into 15 lanes
of 16 bytes and every write covers whole lanes. Each of the three write slots of a
cycle has its own RAM per lane (45 RAMs of ``NumBufs`` words by 128 bits), because ops
of one cycle can write the same lane index of different buffers. A lane table in flops
records, for each buffer and lane, the slot that wrote the lane last, and read-out
takes every lane from that slot's RAM.

An op rarely starts on a lane boundary. Its first lane keeps the bytes below its start
from a carry register per entry, which holds the last lane the entry wrote, or from an
earlier op of the same entry in the same cycle. Head and spill of one op never share a
lane index, because an op holds at most 136 bytes.

A bad mark that arrives after its header was written is not written into the RAM. The
header's byte position is kept in a list of up to four per buffer (a cell holds at most
four in-cell headers), and the mark is set when the cell is read out. A buffer's list
is cleared by the first write of a new cell.

A read-out reads all lane RAMs at the buffer in one cycle, and the next cycle selects,
masks to ``fill``, sets the marks and hands the cell to the CRC stage.

Verification
------------

The unit test in ``dv/unit/segmenter`` runs in both simulators, at the pnr size, with
one folder per build option (``segmenter``, ``segmenter_nopack``, ``segmenter_nomc``
and ``segmenter_nopack_nomc``). Its host model places packets on lanes with two starts
per beat and random gaps, and its VOQ manager model answers admission after
``AdmLatency`` with refusals and takes cells with random ready. From the packets it
sends, the test rebuilds the byte stream of each VOQ and checks every cell's payload,
``fill``, ``first_offset``, ``charge``, bad marks and CRC, the CRC with a table-driven
CRC-32C of its own. It checks every counter, that no cell is empty, that the cells received and given
back per VOQ never exceed the cells admitted and equal them at the end of every run, and
that a packet lost after a refusal or a flush falls in the window stated above.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - run
     - checks
   * - ``basic``, ``imix``
     - mixed sizes (64, 65, 237, 1,500, 9,216 and others) and IMIX over many VOQs
   * - ``errors``
     - runts, bad destinations, short and long packets, missing ends and host errors,
       each counted at least once
   * - ``admission``
     - refusals, with back-to-back 64-byte packets to few VOQs
   * - ``backpressure``
     - long stalls of the cell output
   * - ``flush``
     - flushes at random and in the middle of long packets
   * - ``flush_race``
     - flushes 0 to 3 cycles after a request of their VOQ and while a packet of the VOQ
       is partly sent, each case seen at least once
   * - ``cut_exact``
     - packets with no end whose bytes and header fill their cells exactly, ending on
       lane 7 of a beat, so the pad goes into a cell of its own
   * - ``reset``
     - resets in mid-traffic and a group table read in the first cycle out of reset
   * - ``packing``
     - the idle and hold timers, an idle time of 0 with hold times of 0, 64 and 4,095,
       the hold timer off, the least recently used eviction, and more active VOQs than
       entries
   * - ``multicast``
     - group table reads and writes, copies with errors, empty groups, multicast
       packets that start in the beat ending another, a group with destinations on
       both sides of every 32-bit word boundary and on both sides of ``adapter_count``,
       lookups that meet runs of table reads, two multicast starts a beat queued
       behind a jumbo packet's copies until the lookup queue is full, and a multicast
       start behind a multicast runt in its beat
   * - ``rate``
     - the rates above
   * - ``latency``
     - the latencies above, each against the segmenter's share

Timing
------

Timing at 575 MHz has not been closed. Synthesis of the whole unit at the slow corner
(the segmenter's run of ``make synth-units``, made alone with two threads) misses the
1,739 ps clock by 0.49 ns (timing note, section Segmenter). Its worst paths run from the
input buffer through parse's pieces of a beat to the store register of the replication
buffer and to parse's output register, because parse works out the pieces in series,
each from the packet state that the piece before it leaves.
