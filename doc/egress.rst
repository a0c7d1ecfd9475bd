Egress scheduler
================

The egress scheduler (``chb_egress_sched``) decides which packet leaves next and puts
it on the host transmit bus. It has two parts. The packet scheduler
(``chb_egress_arb``) keeps a shadow count of the packets waiting in each of the
``NumQueues`` egress queues of the reassembler and requests packets from them. The
output engine (``chb_egress_out``) takes the requested packets back from the
reassembler as granule chunks and packs their bytes into host beats.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - port
     - use
   * - ``pkt_enq_valid_i[1:0]``, ``pkt_enq_queue_i``
     - a complete packet was queued, valid only, up to two a cycle (both may name one
       queue)
   * - ``pkt_req_valid_o[1:0]``, ``pkt_req_queue_o``, ``pkt_req_ready_i``
     - packet requests, lane 0 first, both lanes taken together when ready is high
   * - ``pkt_lanes_max_i``
     - per queue, a bound in lanes on the length of every packet not yet requested
   * - ``chunk_valid_i[1:0]``, ``chunk_i``, ``chunk_ready_o``
     - chunks of the requested packets, lane 0 first, both lanes taken together
   * - ``host_valid_o``, ``host_ready_i``, ``host_data_o``, ``host_seg_o``
     - host transmit beat
   * - ``pause_i``
     - pause per egress port
   * - ``cfg_i``
     - ``class_strict``, ``class_weight`` and ``port_rate``

The reassembler must send the chunks of each requested packet whole and in request
order. A chunk carries 1 to 128 bytes with byte 0 in the low bits, and its ``meta`` is
read only with ``sop``. Lane 1 of either interface is valid only with lane 0. A queue
is never asked for more packets than were announced for it. Packets are longer than one
lane (17 bytes or more), which the segmenter's runt check guarantees with a margin.

Packet scheduling
-----------------

Ports are served in round robin. In each cycle the scheduler takes the first two
eligible ports after the one served last, and requests one packet from each. When only
one port is eligible and its chosen queue holds two packets or more, both requests go
to that queue. A port is eligible when it has a waiting packet, is not paused and its
rate shaper is positive.

Within a port, classes set in ``class_strict`` go first, lowest class number first.
The other classes share the rest by deficit weighted round robin (DWRR):

* The quantum of a class is ``class_weight`` x 256 bytes. A weight of 0 acts as 1.
* A class is served while its deficit is above zero. The packet length is known only
  when its first chunk arrives, so the length is charged then, and a deficit can fall
  below zero by the packets still in flight. The debt is carried into later rounds.
* When the current class has no credit left, the pointer moves on. Every waiting class
  it passes gains one quantum, and the first one that the quantum makes positive is
  served in the same cycle. When none becomes positive the whole round is credited at
  once and the port sits out that cycle.
* A class whose queue is empty gives up a positive deficit. Strict classes keep a
  deficit of zero.

Each port has a token bucket in units of 1/64 byte. It gains ``port_rate`` every cycle
while it holds less than 2 KB, and loses 64 units per byte of every packet of the port
when the packet's first chunk arrives. A port is eligible while its bucket is above
zero, so a rate of 0 stops the port.

Pause
-----

``pause_i`` is registered. A port whose pause bit was high in the cycle before is not
requested, so the last new request for a port is presented in the cycle after its pause
rises. Packets requested earlier must still start within ``PauseBound`` (64) cycles.
The scheduler therefore issues a request only while the work ahead of it is at most
320 lanes (40 host beats):

* Packets whose first chunk has arrived count exactly, by their lanes still to leave.
* A requested packet whose first chunk has not arrived counts at its queue's
  ``pkt_lanes_max_i`` from the reassembler when the request was made. The scheduler
  registers these bounds, and the copy a cycle old is in time because a packet is
  announced a cycle after its bound covers it. The bound is exchanged for the exact
  length when the first chunk arrives.
* A second request in the same cycle waits behind the first, so it also needs room
  for the first one's bound.
* At most 20 packets of unknown length are outstanding.

The bound holds when the reassembler sends the first chunk of a packet within 8 cycles
of its request, keeps ``pkt_req_ready_i`` high and streams at the host rate. Cycles in
which the host holds ``host_ready_i`` low are not counted. A queue that has held a long
packet keeps a high bound until it empties, which limits the requests in flight and
costs bus cycles when short and long packets share a queue (see the ``imix`` run).

Output engine
-------------

Chunks are placed in a ring of eight host rows of 128 bytes. Every byte gets a ring
position when its chunk is taken, and a packet after the end of the previous one:

* A packet starts on the lane after the end of the previous one.
* A packet must not start and end in one segment. One that would fit in the rest of
  its segment is moved up so that it ends on lane 0 of the next segment. Only packets of
  64 bytes or less can be moved, by at most three lanes, and at full rate this happens
  once, after which 64-byte packets start on lane 1 of each segment.
* When no chunk is taken, no packet is open and the reader has caught up, the open row
  is closed and the rest of its lanes stay empty.

The rows are held in four RAMs of two rows each, by the low bits of the row number.
The RAMs have no write mask, so the row being filled is kept in flops and a row is
written whole once placement has left it. The chunks of one cycle reach at most the
open row and the two after it, and all three can be finished in one cycle, which the
four RAMs take on separate write ports. The segment flags and the lanes in use of every
row stay in flops.

A row is read into the output once placement has left it, and the RAM's read data is
the beat on the bus. It holds while ``host_ready_i`` is low, also when placement goes
on to rewrite that row. ``chunk_ready_o`` comes from registers. It is high while the
rows not yet read leave room for two chunks of 128 bytes. A chunk taken in cycle ``t``
is written in cycle ``t + 1`` and its beat is offered from cycle ``t + 3`` when its row
is complete by then.

Host transmit bus
-----------------

A beat carries 1,024 bits in two segments of four 16-byte lanes. Lane ``k`` is
``host_data_o[128*k +: 128]`` and byte ``i`` of a lane is bits ``[8*i +: 8]``.
``host_seg_o[s]`` describes segment ``s``. The beat moves when ``host_valid_o`` and
``host_ready_i`` are both high, and a stalled beat holds its data.

* A packet starts on a lane boundary. ``sop`` and ``sop_lane`` mark the lane, and
  ``meta`` gives the source adapter, port, class and length with ``sop``.
* ``eop`` and ``eop_lane`` mark the last lane of a packet and ``eop_bytes`` is the
  number of valid bytes in it less one.
* A segment holds at most one start and at most one end. When a segment holds both,
  the end comes first (``eop_lane < sop_lane``). The output engine asserts this rule on
  every beat.
* A beat holds at most two starts.
* Every lane from a packet's start to its end carries data. A packet that continues
  into the next beat fills its beat to the last lane and continues at lane 0.
* Lanes outside packets are idle and their bytes have no meaning. ``sop_lane``,
  ``eop_lane``, ``eop_bytes`` and ``meta`` are 0 in a segment without the matching
  flag.
* A beat always carries at least one lane of data.

Counters
--------

The egress scheduler has no counters. Drops and discards happen in the reassembler.

Verification
------------

The unit testbench (``dv/unit/egress_sched``) runs the pnr build (8 classes, 128
queues). A behavioural reassembler announces packets, serves requests with a latency of
5 cycles to the first chunk and splits packets into chunks, and it drives
``pkt_lanes_max_i`` as the longest packet of each queue since the queue was empty. The
host monitor checks every byte, the meta of each start and the bus rules, the order of
an end and a start in one segment included, against the packets in request order. Requests are checked against the queue counts that the scheduler could see, for
strict order and the announced count. This check needs ``pkt_req_ready_i`` held high,
so it is off in ``random`` and ``reset``. The pause bound is a concurrent assertion per
port and is also measured. It is off in ``random`` and ``reset`` too, whose reassembler
latency (up to 17 cycles) and stalls lie outside the conditions of the bound. Both
simulators give the figures below (``make test TESTS=dv/unit/egress_sched``).

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - run
     - stimulus
     - result
   * - ``tput1500``
     - 1,500-byte packets on four ports, chunks cut as from cells
     - 8.00 lanes and 127.7 bytes per cycle
   * - ``tput64``, ``tput64_one``
     - 64-byte packets on four ports, and on one queue
     - 2.00 packets per cycle
   * - ``seg_rule``
     - 17 to 80 bytes on one queue, whole chunks, host ready 90 %
     - 34,379 segments with an end and then a start, none out of order
   * - ``imix``
     - IMIX on six ports
     - 111 bytes per cycle
   * - ``strict``
     - two strict classes at 41 % of the bus, two DWRR classes, random sizes
     - strict order held on 8,164 requests
   * - ``dwrr``
     - weights 1, 2, 4 and 8 on one port, 1,500, 64, 64 to 1,500 and IMIX bytes
     - shares within 1 % of 1/15, 2/15, 4/15 and 8/15 over 146,000 cycles, 118
       bytes per cycle
   * - ``rates``
     - ports at 8, 16, 24 and 40 bytes per cycle and one at 0
     - each within 0.5 % of its rate, nothing from the port at 0
   * - ``pause``, ``pause_seed4``, ``pause_mix``
     - all ports toggling pause, 64 to 1,500 bytes, IMIX, 64-byte and jumbo ports,
       host ready 70 % in the first two
     - latest start 34, 35 and 40 cycles after the pause
   * - ``pause_jumbo``
     - jumbo packets join a 64-byte stream and a port whose request follows one of
       them is paused at once
     - latest start 37 cycles after the pause
   * - ``trickle``
     - queues mostly empty or holding one packet
     - passes
   * - ``random``, ``random_seed9``, ``reset``
     - random classes, weights and rates, 17 to 9,216 bytes, random chunk sizes,
       reassembler latency and all handshakes, three resets in mid-traffic in ``reset``
     - passes

The throughput targets of the unit are 128 bytes of lanes per cycle at 1,500 bytes and
two packets per cycle at 64 bytes. A 1,500-byte packet fills 94 lanes, so a full bus
carries 127.7 bytes of it per cycle. With short and long packets mixed in one queue the
bound stays at the longest and limits the packets in flight, which costs bus cycles (111
bytes per cycle at IMIX, 118 in the ``dwrr`` run). Both stay above 87 bytes per cycle,
which is 400 Gb/s at 575 MHz.
