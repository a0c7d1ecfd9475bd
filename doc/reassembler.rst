Reassembler
===========

The reassembler owns the egress buffer. It splits every good data cell into pieces at its packet
boundaries, stores the pieces, hands the cell's handle to the resequencer, and later joins the
released cells of each context into whole packets. Complete packets are queued per egress port and
class, and the egress scheduler reads them out as granule chunks. The unit is ``chb_reasm`` with its
submodules ``chb_reasm_*``.

Egress buffer
-------------

The buffer holds ``EgressGranules`` granules of 128 bytes in eight one-port banks. A granule number
carries its bank in the low three bits. Every bank has its own free list, which hands out never-used
granules from a counter and afterwards recycles returned granules through a small RAM, so reset needs
no walk over any table.

Reads come from the packet reader and always get their bank. Writes go to any bank that is not read in
that cycle and has a free granule. The writer takes a cell's granules from the usable banks with the
most free granules. The order is registered from the bank counts of the cycle before, and banks with
equal counts are taken from a start that turns every cycle, so consecutive small packets land in
different banks and can later be read in pairs.

Two free counts leave the unit:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Port
     - Meaning
   * - ``free_granules_o``
     - Free granules less those already promised to a cell in the writer. The writer admits cells
       against it. It returns to ``EgressGranules`` whenever the unit is idle.
   * - ``bank_free_o``
     - ``6 * (least - 8)``, or 0 when the smallest bank count ``least`` is 8 or less. The egress
       credit scheduler grants against it. It reads ``6 * (EgressGranules / 8 - 8)`` when the unit
       is idle.

Both are registered. ``bank_free_o`` trails the bank counts by two cycles.

Cell writer
-----------

The writer takes one cell a cycle from the eight link inputs in round-robin order. It picks among
the links whose cell was already valid in the cycle before, so the ready of a link comes from
registers, and a cell on an idle link is taken a cycle after it is first offered at the earliest.
A link holds its cell until it is taken. Four header
stages find one in-cell header each, the first at ``first_offset`` and every later one right after
the packet before it. One header a stage is what the clock allows, because the place of each header
depends on the length read from the one before. The write stage then admits the cell, writes its
granules and fills its descriptor.

The write stage holds two cells. The header stages move on while it has room, which is known from
registers, so the end of a cell's writes never has to reach their wide registers in the same cycle.

A cell is split into the continuing piece (the bytes before ``first_offset``, or all of ``fill`` when
there is no header) and one piece per packet start, with the in-cell headers removed. Every piece
starts on a granule boundary, so a cell needs at most six granules. The write stage writes as many as
there are usable banks, normally all in one cycle.

Admission happens when the cell reaches the head of the write stage. The cell is dropped if its
granules exceed ``free_granules_o`` (``no_buffer``), otherwise if no handle is free (``no_handle``).
A dropped cell sends nothing to the resequencer, which sees it as lost. An admitted cell is never
stopped half written.

The arrival carries ``ctx = {src, cls}`` and ``seq``, ``plane``, ``no_evidence`` and ``credit_cum``
from the cell header, with the cell's handle.

Grant check ahead of the writer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The link inputs of the writer do not come from the link receive buffers directly. The
top first drops the cells of pairs in resync, and the egress credit scheduler's grant
check (``chb_egress_check``, described with the scheduler in ``doc/credit.rst``) then
offers the writer only cells whose ``credit_cum`` was found within the grant bytes
issued to their context. The verdict is reached from the header while the cell is still
being received, so a passing cell is offered in the cycle its receive slot becomes valid.
A cell beyond its grants is taken from its receive buffer by the check and never reaches
the writer, so it takes no granule and no handle. The writer itself is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - port of ``chb_egress_check``
     - width
     - meaning
   * - ``check_valid_i``, ``check_i``
     - 8, 8 x 45
     - header of a data cell that took a receive slot (tag, context, ``credit_cum``),
       one cycle after its first beat, held until the link's next data cell
   * - ``verdict_valid_o``, ``verdict_o``
     - 8, 3
     - verdict for one link, with the tag of the header it judged
   * - ``cell_valid_i``
     - 8
     - head cells of the link receive buffers, less those of pairs in resync
   * - ``cell_beyond_i``
     - 8
     - head cell has a failing verdict
   * - ``cell_ready_o``
     - 8
     - head cell taken: by the writer through ``cell_ready_i``, or dropped by the check
   * - ``cell_valid_o``
     - 8
     - head cell with a passing verdict, offered to the writer until taken
   * - ``cell_ready_i``
     - 8
     - the writer's ready per link
   * - ``issued_wr_i``, ``issued_ctx_i``, ``issued_i``
     - 1, 11, 21
     - grants issued per context, written by the scheduler's message lane
   * - ``issued_known_i``
     - 2,048
     - contexts whose entry the message lane has written (others count as 0)
   * - ``drop_o``
     - 1
     - one cell dropped (``grant_drop``)

Rebuild
-------

Rebuild takes one resequencer output a cycle. It keeps per context a state in flops and an open
packet record in a RAM (first piece, last piece, bytes received, length, port, class and bad flag).
An operation that follows one on the same context in the next cycle takes the record that was just
written, so releases can cascade at one a cycle.

.. list-table:: Context states
   :header-rows: 1

   * - State
     - Meaning
   * - Idle
     - No packet is open.
   * - Open
     - A packet has started and not all of its bytes have arrived.
   * - Skip
     - A gap was seen. The next continuing bytes are dropped and counted.
   * - Drain
     - The rest of a broken packet is being dropped without further counts.

For ``RsqRelease`` the continuing piece is handled first:

- In Open, the piece is linked behind the open packet. The packet is complete when its received
  bytes equal its length. It is queued, or discarded when its in-cell header or the ``cont_bad`` of
  any cell it continued into marked it bad.
- In Open, a piece that would overrun the length, or a cell with a header while the packet is still
  short, discards the packet as bad.
- In Skip, a nonempty piece is discarded and counted as a gap discard.
- In Drain, the piece is discarded silently.
- In Idle, a nonempty piece has no packet to join and is discarded as bad.

Then every packet start in the cell either completes inside the cell (queued, or discarded when bad
or of length zero) or, for the last start only, becomes the open packet. A header in the cell ends
Skip and Drain. A cell without one leaves Skip for Drain once it has continuing bytes.

``RsqGap`` discards the open packet, if any, counts it as a gap discard and moves to Skip.
``RsqDrop`` returns every piece of the cell and its handle, and counts nothing, because the
resequencer has counted the drop.

A release or drop frees the cell's handle at once. The pieces stay linked through a piece link RAM
indexed by each piece's first granule, which is why a handle can be reused before the packet leaves.

The results of a cell (queued packets and discards) leave two a cycle, in order. Rebuild holds the
results of two cells, and the second result of a cycle may be the first of the next cell. A cell of
three results therefore costs one and a half cycles, not two. With packing, a cell of 64-byte packets
gives 3.3 results on average and four at most, so rebuild keeps up with about 0.6 cells a cycle.
That is a rate, and the cell writer does not depend on it: rebuild takes its input from the intake
queue below.

Intake queue
------------

Resequencer items wait in the intake queue (``chb_reasm_intake``) before rebuild. The queue takes an
item in every cycle that ``rsq_ready_o`` is high and gives rebuild one a cycle from a head of four
flops, which a RAM of ``CellHandles + NumContexts`` entries refills one read a cycle. An item goes
straight to the head when nothing older waits in the RAM, so it reaches rebuild one cycle after it
is taken. ``rsq_ready_o`` is registered and falls only when the queue is one entry short of full.

The queue never fills while no cell is lost:

- Every release or drop item holds its own cell handle until rebuild takes it, so these items never
  exceed ``CellHandles``.
- Gap items hold no handle and follow only lost or late cells. The other ``NumContexts`` entries are
  kept for them. A long run of losses with rebuild far behind could still fill the queue, and
  ``rsq_ready_o`` then falls as it would for a full queue of any depth.

So the resequencer's output queue drains one item a cycle, whatever rebuild's pace and however many
packets its cells hold. A backlog in the intake queue only holds the granules of its cells a little
longer, and the egress credit scheduler grants against the free granules, so credit slows the
sources while rebuild catches up. This argument and the resequencer's share of it have not been
proved formally. The runs ``turn_packed`` and ``reseq_full:cascade`` test them.

Receive rate
------------

The link receive buffers cannot hold the fabric back. Each link has two data slots, so a data cell
must be taken by its 16th cycle of ``cell_valid_i``, or the next data cell but one on that link finds
no slot and is lost as an overrun (see ``doc/link.rst``). The writer takes one cell a cycle in round
robin over the links, so a waiting cell is taken within 8 cycles while nothing holds the writer. The
table lists what can hold it.

.. list-table:: What can hold the writer
   :header-rows: 1
   :widths: 26 18 56

   * - Cause
     - Hold
     - Why
   * - Too few usable banks for a cell
     - none while credit holds
     - See below. A cell is written in the cycle it reaches the head of the write stage.
   * - No free handle or granule count
     - none
     - The cell is dropped and counted, not held.
   * - Discards in rebuild
     - none
     - The chain queue holds every discard that can wait (Discards), so rebuild never waits on
       reclaim.
   * - Rebuild's packet results
     - none
     - Rebuild waits on the packet queues and the discard engines, but the intake queue takes the
       resequencer's items every cycle whatever rebuild does (Intake queue).
   * - The resequencer's arrival port
     - one cycle after every two arrivals
     - The two-entry arrival queue waits on ``arr_ready_i``. The resequencer takes two arrivals for
       each report, due timer, cascade start or flush while both wait. With its output drained one
       item a cycle it never holds arrivals for output space, because its lookup lane stops one item
       before arrivals do (resequencer note, section Timing).

Behind the writer, the header stages, the write stage and the arrival queue hold 8 cells. A cell
checked in cycle ``t`` is taken once at most 8 arrivals have left the resequencer's port, and
the port takes 8 waiting arrivals within 12 cycles whatever its other work does, so the cell
leaves its slot by ``t + 13``. No term of this bound depends on how many packets a cell holds or
on the egress rate that credit allows, so it holds at the links' full cell rate of packed 64-byte
packets, as long as the intake queue has not filled (no cell lost) and credit holds (below).

Usable banks
~~~~~~~~~~~~

A cell needs at most six granules and at most two banks are read in a cycle, so a cell is written
in one cycle whenever every bank has a free granule at the head of its free list. The writer takes
granules from the fullest usable banks, so a bank at the smallest count is written only when fewer
usable banks than the cell needs are fuller. Since two banks at most are busy, we argue that the
smallest count falls by at most one for every six granules written, plus one for the cycle by which
the order trails the counts. The egress credit scheduler grants only while ``bank_free_o`` covers
every grant outstanding and one more, so the granules of every credited cell are covered by six
times the smallest count, and every bank keeps free granules while those cells are written. The
reserve of 8 granules per bank covers the cycles by which ``bank_free_o`` trails the counts and
keeps a head ready in every free list. This argument has not been proved formally. The runs
``crowded`` test it at one crowded fill.

Cells beyond credit (a failed credit loop) can still find fewer usable banks. They are then written
over several cycles, and the writer's turn can pass 16 cycles.

The cost is buffer that credit cannot use. With balanced banks it is a quarter of the buffer plus
8 granules a bank (12,240 of 16,384 granules granted against in the full build). Credit needs about
160 grants of 66 granules (10,560) at the reset cap of one source.

Before this bound, the writer counted banks from a rotating start, the credit scheduler granted
against all free granules, and rebuild waited while a reclaim queue of 8 chains was full. The runs
``crowded`` and ``cut_chains`` fail on that design with turns of 32 and 104 cycles.

Packet queues
-------------

There are ``NumQueues`` queues, indexed ``{port, cls}``. A queue is a linked list of blocks of
eight packet descriptors. Each slot position of a block is its own RAM, so two neighbouring packets of
one queue are always read and written in different RAMs. Every queue owns its tail block and a spare
block linked behind it, which is refilled in the background, so an enqueue normally finds its next
block ready. The head keeps the number of the next block, read one cycle after the head enters a
block.

Up to two packets are queued and two dequeued each cycle. Packets from rebuild first wait in a
four-entry buffer, so rebuild's handshake never waits on the queue state. Two packets of different
queues that need the same slot RAM in one cycle are taken one cycle apart. Each queued packet is
announced on ``pkt_enq_valid_o`` one cycle after it is written, lane 0 first.

``pkt_lanes_max_o`` gives, per queue, the lanes of the longest packet queued since the queue was last
empty (a lane is 16 bytes). It is registered, it is updated in the cycle a packet is written, so it
covers a packet before the packet is announced, and it falls to zero only when the queue is empty.
It is therefore never below the length of any packet that the egress scheduler may still request. The
egress scheduler uses it to bound the work ahead of a request for the pause bound. A queue that never
empties keeps the bound of the longest packet it has held.

Packet reader
-------------

Requests are taken two at a time into a request buffer while ``pkt_req_ready_o`` is high, which it is
while the buffer has room for two more. The reader dequeues their descriptors in request order and
walks each packet's pieces, one piece a cycle, following the piece links. It issues up to two granule
reads a cycle in stream order, the second only if it is in another bank than the first. Every granule
is freed in the cycle it is read.

A chunk carries one granule. ``bytes`` is 128 except for the last granule of a piece, so a packet's
chunks need not be full before its last one. The chunk buffer holds eight chunks, and
``chunk_ready_i`` takes every valid lane at once.

Discards
--------

Discarded granules go back to the free lists through two return ports. Returns of the reader go
first when both want the same bank, and port 0 goes before port 1.

- A discard of one piece (a drained or dropped piece, or an open packet of one piece) goes to the
  piece engine. It frees both granules of the piece in one cycle, so it returns a piece every cycle
  while the banks are free.
- A longer chain (an open packet cut by a gap, a bad packet) goes to the chain engine, which walks the
  piece links and returns one granule a cycle in the cycles the piece engine leaves free.

The piece engine has a queue of 8 discards for each of rebuild's two result lanes, so the pieces
drained behind a long discard are not held up by a walk. The chain engine has one chain queue of
``EgressGranules`` entries in two RAMs of alternate entries, so both lanes can push in one cycle. A
piece whose queue is full goes to the chain queue, and the chain engine frees it like a chain of one
piece. Every waiting discard holds at least one granule that is not yet free, so the chain queue
never fills and rebuild never waits on a discard. A backlog of discards only delays the return of
their granules, which the free counts show. A packet of length zero holds no granule, and the
segmenter never sends one.

The counters are pulsed when an engine finishes a piece or starts a chain, so they can trail the
operation that caused them by a few cycles.

.. list-table:: Counter events (``ev_o``)
   :header-rows: 1

   * - Event
     - Counts
   * - ``no_buffer``
     - Cells dropped because their granules exceeded the free count.
   * - ``no_handle``
     - Cells dropped because no handle was free, while their granules fitted.
   * - ``bad_discard``
     - Complete packets marked bad or of length zero, packets whose pieces do not add up to their
       length, and continuing pieces that arrive with no packet open.
   * - ``gap_discard``
     - Open packets discarded by ``RsqGap``, and the first nonempty continuing piece dropped after a
       gap.

A packet broken across a gap can therefore count twice, once when its open part is discarded and once
when its tail is dropped in Skip.

Reset and boundaries
--------------------

All control state has an asynchronous reset. ``init_done_o`` rises one cycle after reset ends, and no
port is ready before it. Whatever was in the buffer is lost on reset, and ``free_granules_o`` reads
``EgressGranules`` from the first cycle after reset.

The unit expects what the segmenter guarantees:

- An in-cell header never straddles two cells and ``fill`` is at most 236.
- A cell holds at most four packet starts, because packets are at least 64 bytes long. Bytes past a
  fourth complete packet are ignored.
- The egress scheduler never requests more packets of a queue than were announced.

Latency
-------

.. list-table:: Latencies in an idle unit
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - Cell handshake
     - ``arr_valid_o``
     - 6
   * - ``rsq`` handshake of a packet's last cell
     - ``pkt_enq_valid_o``
     - 5
   * - ``pkt_req`` handshake
     - First ``chunk_valid_o``
     - 7

Two figures are over the plan's budget. The cell writer takes six cycles against four, for the four
header stages. The output path takes seven against four, because the request buffer, the descriptor
buffer and the piece buffer each add a cycle. The release path includes one cycle in the intake
queue.

Rates
-----

These figures were measured by the unit testbench at the pnr size. Sustained runs use eight links
that each deliver a cell every 16 cycles (1,500-byte runs deliver back to back), and burst runs read
out queues that were filled while requests were held.

.. list-table:: Measured rates
   :header-rows: 1

   * - Traffic
     - Measured
     - Target
   * - 64 B packed, sustained
     - 1.46 packets a cycle
     - 1.36
   * - 64 B packed, burst
     - 1.43 to 1.45 packets a cycle
     - 2
   * - 64 B unpacked, burst
     - 1.77 to 1.82 packets a cycle
     - 2
   * - 1,500 B, sustained
     - 214 bytes a cycle
     - 128
   * - 1,500 B, burst
     - 212 bytes a cycle
     - 128

The two burst targets at 64 bytes are not met:

- With packing, about a third of 64-byte packets straddle two cells and so take two granules. At two
  granule reads a cycle this caps the output near 1.5 packets a cycle.
- Unpacked, two consecutive packets read from the same bank, or two different queues that need the
  same slot RAM, lose half a cycle each.

Two packets a cycle with a third of them in two granules needs about 2.7 granule reads a cycle, and
more than the two chunks a cycle that the egress scheduler takes today. The fetch would also have to
find the second piece of such a packet without the one-cycle chase through the piece links, for
example from the packet descriptor. No such change has been made yet.

Timing
------

Synthesis of the whole unit alone at the pnr size, with the RAMs built of macro tiles and the slow
corner, meets the 1,739 ps clock with 6 ps of slack (``chb_reasm`` in the timing note, Results by
unit). The latest path runs inside the cell writer, from its header stage registers to its cell
registers. The intake queue adds a RAM of 3,072 x 55 bits at this size and no path near the
limit. No layout was run from this netlist, and the figure is an estimate, not sign-off.

The units changed for the writer's bound were also synthesized alone at the pnr size and 575 MHz
(``make synth TOP=<unit> SYN_TOP_LIST=rtl/chb_pnr.f``), where every port has 520 ps of input or
output delay:

.. list-table:: Units synthesized alone
   :header-rows: 1

   * - Unit
     - Slack
     - Latest path
   * - ``chb_reasm_buffer``
     - +1 ps
     - read granule to a free-list count
   * - ``chb_reasm_reclaim``
     - +30 ps
     - discard input to the chain queue count
   * - ``chb_reasm_writer``
     - -120 ps
     - ``busy_i`` and ``free_valid_i`` through the bank ranks to ``desc_o``

The writer misses because a path runs from input ports to output ports in one cycle, which leaves it
699 ps between the two 520 ps delays. The writer before the bank order missed by 137 ps on the same
kind of path. In the unit, ``busy_i`` and ``free_valid_i`` come from the reader's read requests
and the free-list head registers, and ``desc_o`` goes to the descriptor RAM, so inside the whole
unit the path has room and meets the clock.

Memories
--------

.. list-table:: Memories in the full build
   :header-rows: 1

   * - Memory
     - Size
     - Ports
   * - Granule banks
     - 8 x 2,048 x 1,024 bits
     - one port
   * - Granule free lists
     - 8 x 2,048 x 11 bits
     - 1R1W
   * - Cell descriptors
     - 8,192 x 273 bits
     - 1R1W
   * - Handle free list
     - 8,192 x 13 bits
     - 1R1W
   * - Piece links, two copies
     - 2 x 16,384 x 36 bits
     - 1R1W
   * - Chain queue
     - 2 x 8,192 x 52 bits
     - 1R1W
   * - Intake queue
     - 10,240 x 58 bits
     - 1R1W
   * - Open packet records
     - 2,048 x 86 bits
     - 1R1W
   * - Queue slots
     - 8 x 2,440 x 65 bits
     - 1R1W
   * - Block links, two copies, and block free list
     - 3 x 2,440 x 12 bits
     - 1R1W

The queue has ``EgressGranules / 8 + 3 x NumQueues + 8`` blocks, which covers a packet in every
granule plus a head, tail and spare block for every queue. The head learns the block after its own
from the link RAM, or from the tail's spare while head and tail share a block, so enqueues never
touch head state.

Verification
------------

The unit testbench in ``dv/unit/reasm`` runs at the pnr size. It builds the cell stream of several
flows the way the segmenter packs it and sends it on all eight links with random valid. A resequencer
model releases cells in order, turns lost and late cells into ``RsqGap`` and duplicates into
``RsqDrop``. An egress model requests announced packets two at a time with random ``chunk_ready_i``.
Every delivered packet is compared byte for byte with the packet generated. The discard counts come
from a model of the rules above, written from the cell stream alone. Exhaustion runs predict exactly
which cells are dropped and for which reason, and fill the buffer twice so that the second fill uses
recycled granules. Deep-queue runs build a few queues of hundreds of packets and drain them, over
enough rounds that queue blocks are recycled.

The testbench also measures the writer's turn, the cycles of ``cell_valid_i`` before each cell is
taken, and these runs fail if any cell is taken after its 16th cycle:

.. list-table:: Writer's turn
   :header-rows: 1
   :widths: 18 58 24

   * - Run
     - Case
     - Longest turn
   * - ``turn64``, ``turn1500``
     - All eight links at their cell rate with nothing held behind the unit.
     - 8 cycles
   * - ``crowded``
     - The buffer is filled from one link with one-granule cells whose port follows the bank, so
       each port's packets sit in one bank. The packets of port 0 are read out, which leaves 40 free
       granules in seven banks and 256 in one. Packed 64-byte cells are then offered back to back
       on all links up to ``bank_free_o`` with no reads.
     - 8 cycles
   * - ``cut_chains``
     - 48 contexts each hold the first six cells of a 1,500-byte packet whose last cell is lost,
       and 192 bad 64-byte packets wait behind them. All are released while every link
       offers cells at its cell rate.
     - 8 cycles
   * - ``turn_packed``, ``turn_packed_65``
     - Three sources send packed 64- or 65-byte packets in every class to all 16 ports, and every
       link delivers a cell every 16 cycles on the wire, so cells carry three or four packets at
       the links' full cell rate. The run also fails if ``rsq_ready_o`` is low while an item is
       offered.
     - 8 cycles, never refused

In ``cut_chains`` the resequencer model takes arrivals as the resequencer does. Every arrival adds
an item to a model of its eight-entry output queue, every operation that rebuild takes removes one,
and arrivals wait while the queue is full. In ``turn_packed`` arrivals wait while the items the
model could release (its offered item, drops, and the stored or dead cells of each flow from its
next expected on) would fill that queue. The other runs take arrivals at a set rate. The
resequencer's side of the bound is tested in ``reseq_full:cascade`` (resequencer note, section
Timing).

Streams that break the segmenter's rules (pieces that overrun a packet, orphan continuing bytes,
headers across cells, a fifth start) are not generated, so those branches of rebuild are not covered
by a test. Nor is the case where a queue's spare block arrives two or more cycles after its head has
entered the tail block, which the spare allocation also handles.
