System testbench
================

The system testbench (``dv/sys``, top ``tb_sys``) joins four adapters, with
``adapter_id_i`` 0 to 3, through eight plane models. It runs the full build (256
adapters of address space, 8 classes, 8 planes, 16K ingress cells and 16K egress
granules), because the throughput, skew and delay targets are set for the block at
its own sizes. Every adapter has a host source, a host sink and an APB master. The
testbench and its reference model were written from the interface specification and
the package alone.

Models
------

Host source
  Drives the receive bus with lane starts and up to two starts per beat, following the
  rules of the interface specification. Because a segment that holds a start and an
  end must hold the end first, a packet never starts and ends in one segment, and a
  short packet is moved up a few lanes until it crosses the segment boundary. Packets
  arrive at a configured rate per source
  (constant or Poisson), with fixed sizes, IMIX (64, 594 and 1,518 bytes in 7:4:1) or
  uniform random sizes. Errors can be injected per packet: runt, short or long length,
  missing end and host error flag. Idle lanes and the sideband of segments without a
  start carry random bits.

Host sink
  Drives a random ready and random pause episodes per port. It checks the transmit bus
  rules, that a stalled beat holds, the pause bound and every delivered byte.

Plane model
  An output-queued switch with one queue per adapter. A cell leaves its queue no earlier
  than the plane delay after it arrived. Each plane sends keepalive cells every 512
  cycles and fabric cells every 1,024 cycles, whose bitmap has a bit for every adapter
  out of reset while the plane is in. A class is in xoff toward every adapter while any
  output queue holds more class cells past their delay than a high mark, until it falls
  to a low mark. The PCS side can drop transmit ready and insert receive bubbles.
  Faults are drawn per cell: header bit flip, payload bit flip, drop, duplicate and
  misroute for data cells, and drop and payload flip for control cells. A pulled plane
  loses every cell inside it and drops ``link_up_i``. When it comes back it discards
  transmit beats until the next start, and a receive cell it cut short is followed by
  a new start, which the adapter must count as one framing error. A test can also put
  forged control cells ahead of a plane's queue, and hold back a grant in its plane.
  In a control flood every plane fills each idle slot toward one adapter with a full
  control cell of 8 stale grants and 6 stale reports, whose counts lie 1,000 behind the
  newest seen. In a control burst every plane gives its slots toward one adapter to
  burst cells ahead of every other cell, one slot in eight or every slot. The planes run
  in step, so the eight links deliver their burst cells in the same cycles. A burst cell
  holds a stale grant of every class and, one slot in eight, 1 to 6 malformed messages by
  plane, or in every slot five stale reports and one malformed message. The malformed
  messages are of six kinds: an illegal type, a resync request of step 0, a sender other
  than the cell's source, a reserved bit, a backlog past the ingress buffer and a resync
  request of class 1. The planes can hold back every control cell toward one adapter,
  and control faults can be given to chosen planes only. The host sink can also hold one
  port in pause for as long as a test asks.

A run can also aim two faults at one flow by sequence number: drops of chosen cells,
and a duplicate of another cell whose copy waits an extra delay in a side queue before
it joins the output queue. Each is taken once, by the first plane that carries that
sequence, and the drops wait until the flow has reached a given sequence, so that a
drop of sequence 0 falls after the wrap.

The plane model also checks every cell that enters it: both CRCs, the plane field,
zero reserved bits, zero payloads of idle and keepalive cells, data and control header
fields, message slots of control cells and the xoff bound.

APB master
  Runs from the cycle reset is released, so the ``ID`` read queued during reset is
  presented in the first cycle after it. It checks that every access completes in its
  access phase.

In every run but ``latency`` each host source also queues one 1,500-byte packet
during reset, so a start is presented in the first cycle after reset ends. The
source checks that ready stays low in reset, and the packet must be taken once the
adapter is ready and delivered like any other.

Configuration
-------------

After reset each adapter is programmed over APB: ``GLB`` with the adapter count 4,
``PH_CLEAN`` with 256 cycles so that planes join soon after reset, and ``ECS_RATE``
and ``EGR_RATE`` of every port with the port rate of the run.

A run whose planes have short delays also writes a shorter gap timeout (``RSQ``) and
quiet time (``RESYNC``), so that pair resync ends soon after reset instead of after
three quiet times of 4,600 cycles:

* The gap timeout is the spread of the plane delays plus the longest wait of a cell in
  a plane queue held at its xoff mark, (mark + 32) cells of 16 cycles, stretched by the
  largest receive bubble rate. With the default delays of 50 cycles this is 1,280
  cycles.
* The quiet time is twice the gap timeout, and at least twice the longest plane delay
  plus 1,000 cycles, as the interface specification requires (section Pair resync).

A run keeps the reset values when this gap timeout is not below the reset value of
2,300 cycles (the runs at 2 us skew), and in every run that loses cells or resets an
adapter (fault rates, plane pulls, flushes, ``reset_one``, ``seq_wrap`` and the fault
tests), because there the gap timeout sets how soon a loss is skipped. Every other
register keeps its reset value. The values written are printed (``RESULT
reset_timing``).

Traffic starts once ``STATUS`` shows init done, every plane in the spray mask, every
link receive live and every pair resynced, plus one fabric cell interval (1,024
cycles), the longest plane delay and 128 cycles, so that a fabric cell of every plane
has arrived. A write to ``ID`` and a read of an unmapped address must raise
``pslverr``.

Reference model
---------------

The reference model keeps every packet a source handed over, keyed by a 32-bit tag in
the packet's first four bytes, and its flow (source, destination, egress port, class).
It checks the adapter at two points.

* At fabric entry, cells are sorted per source, destination and class by sequence and
  parsed into packets. This checks the in-cell headers, the bytes, the bad flags,
  sequence order per link and the balance of each flow over the planes (counts within
  one while every plane is live). The balance is counted from the start of traffic,
  because packets sent during init may find a plane not yet reachable. A cell may
  follow later cells of its flow on a link only if the link handed it back (seen on the
  link's return port) or it stood on offer there while they passed it, and a cell
  sent without ``no_evidence`` is never followed on its link by an earlier cell of its
  flow that stayed there. The parser
  also shows which packets each faulted cell touched and which packets never entered
  the fabric. ``credit_cum`` must grow by at least the
  cell's charge, since it also takes credit returned in reports.
* At fabric entry the control messages are checked too, in ``ctrl_burst``,
  ``ctrl_pack`` and any run given ``+msg_check=1``. The ``credit_cum`` of a data cell
  or a report must not pass the grant bytes that had reached its source on its links, and
  a report must acknowledge no grant count that had not reached it. A control cell holds
  at most one report and one grant of each class. From the start of traffic each
  ``report_seq`` of a VOQ enters the planes once and without a gap, and a sync grant
  repeats a count already sent to its context. A grant count sent again without
  ``sync`` is printed and counted but not failed, because a grant issued while the
  engine reads its context may go out twice, and the credit note leaves that open.
  Control cells are counted by their message count, and a cell of one or two messages
  that follows a full cell to the same destination within 600 cycles is counted as the
  second cell of a build of 15 or 16 messages.
* At the host transmit bus, every packet must be byte-exact, in order within its flow
  and delivered once. A packet may be missing only if a faulted cell touched it, or if
  it was in flight during a reset or a plane pull.

Expected values of the counters follow from the same records, and they are compared
with the counters read over APB at the end of a test.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - counters (per adapter, links summed)
     - expected
   * - packets accepted
     - packets of the adapter seen at fabric entry
   * - runt
     - runts sent
   * - length mismatch, missing end, host error
     - packets sent with that error and not dropped at ingress
   * - admission drop plus cut by flush
     - packets that never entered the fabric
   * - header CRC, payload CRC, not for this adapter
     - cells the planes corrupted or misrouted toward the adapter
   * - duplicate plus late plus out of window
     - cells the planes duplicated toward the adapter
   * - gaps skipped
     - data cells toward the adapter lost in a plane
   * - bad packets discarded
     - bad packets carried to the adapter and not touched by a lost cell
   * - every other drop and error counter, except stale grants, stale reports and
       packets discarded by a gap
     - zero

In the reset and plane pull tests each counter must read at least its expected value,
and in every other test exactly. A reset clears the counters of the adapter with the
rest of its control state (interface specification, clock and reset), so for an
adapter reset alone only the packets taken and the cells faulted from the first cycle
after its reset are expected, and its packets accepted must not exceed the packets it
took from then on. Cells of the reset adapter that had reached a plane are parsed at
the reset, across the sequence numbers that the reset cut off, since their packets can
still be delivered.

The fault tests (``fault_pull``, ``pull_jumbo``, ``flap``, ``forged``, ``grant_beyond``,
``flush_grant``, ``ctrl_flood``, ``forged_far``, ``forged_pause``, ``ctrl_burst`` and
``ctrl_pack``) compare exactly, with a pulled plane taken into account. The plane model counts the data
cells lost inside it and takes back the faults of cells it lost, and the parser counts
the sequence numbers that never reached a plane, so gaps skipped are exact. Packets
accepted, tail drops (each drop of a packet not in flight at a pull still fails on its
own), transmit drops while a plane is down and cells removed by a flush are lower bounds, and the sequence numbers that never reached a plane must not
exceed the transmit drops, the cells cut on their way into the plane and the flushes.
The plane event counters (80 to 95 and 256 to 279) are read before the test and after
it, and the difference must be exactly the pulls and rejoins the test made.

The delay target uses an ideal first-come first-served output-queued switch fed with
the same arrivals. A packet arrives when its source makes it, and reaches the ideal
switch over a host bus of the same width that is never held back, so time that a
packet waits at the source because the adapter holds ready low counts as delay of the
adapter. Each egress port of each adapter serves at its configured rate in the order
the sources made the packets, a packet's service starts no earlier than its start
arrived, and it ends no earlier than its last byte arrived. The excess of a packet is
the time its end left the adapter less the time it left the ideal switch. The 99th
percentile of the excess is printed per class, and beside it the same figure for an
ideal switch fed the times the adapter took the packets, which leaves out the
adapter's backpressure.

Measured figures
----------------

Every figure is printed on one line starting with ``RESULT``.

* Accepted throughput per source counts the bytes of every beat taken over the
  measurement window. Delivered throughput is counted over the same window shifted by
  the mean packet delay. Both are compared with 99 % of the offered load.
* Latency on an empty system is taken on eight 1,500-byte packets, one at a time, each
  with credit held at its source. Ahead of each, a 64-byte packet of the same flow is
  sent and delivered, and the grant it asked for leaves 1,984 bytes of credit at the
  source, enough for the whole 1,500-byte packet. A source returns credit beyond its
  backlog in its next report to the destination, so the run sets ``CTRL.spacing`` of
  every adapter to 64 (1,024 cycles). The report that returns the credit then waits
  until 1,024 cycles after the report that asked for the grant, long after the measured
  packet has left. The measured packets start 0 to 15 cycles after the 64-byte packet is
  delivered, a different number each, so that they meet the links' cell slots at
  different phases.
* The start to first cell figure runs from the host beat that takes the start to the
  first beat of the cell that holds it on a link, and is checked against 48 cycles on
  every measured packet. The packet's first cell must also be covered by the grants
  that had reached the source before the start, by the cell's ``credit_cum`` and the
  grant counts in the control cells the planes deliver. A packet that needed a later
  grant fails the run, since its figure would include the credit loop.
* The last cell in to end out figure runs from the cycle the packet's last cell
  reaches the destination's link to the end of the packet on the host bus, and is
  checked against 64 cycles plus the plane skew on the same packets.
* Link slots are counted at every transmit link over the measurement window, one per
  cell start, by cell type. The fractions of data, control, keepalive and idle cells
  are printed per link, with the longest run of data and idle cells between two control
  cells. Keepalive slots are left out of the share, as the link specification counts
  them. Idle cells sent while no xoff was high, and control cells that follow a data
  cell before they are owed, are printed too. They are not checked, because the ports
  do not show whether a credited data cell was waiting at that link.
* The credit loop is probed inside the adapters in the all-to-all, skew, share,
  ``load90`` and ``single`` runs. Per destination we print the grants issued in the
  window, the mean outstanding grants, and their ratio, which is the mean round trip
  from grant decision to reservation release (Little's law), beside the worst case of
  the credit note's budget for the run's plane delays. We also print the most grants
  outstanding for one source and the cycles a source spent at its cap. Per source we
  print the VOQ-cycles in which a VOQ held cells without a dequeue token (waiting for
  credit), and the idle link slots while a flow with a token pointed at that link.
* Grant pacing (``pace``) is measured on the packet bytes of the data cells that enter
  the planes toward the paced destination, without in-cell headers and pad. A phase of
  ``T`` cycles whose ports not paused have rates summing to ``S`` (1/64 byte a cycle)
  lets the bucket issue ``S * T / 131072`` grants, within 4. The bucket holds at most
  one grant and gives one more while it is not negative, one grant may be in flight at
  either end, and the sum may follow a pause or a rate write a few cycles late.
* A cell leaves its source at least 66 cycles after the grant decision that paid for it
  (the control cell on its link and a plane delay) and at most 627 cycles after it (the
  stages of the loop budget in the credit loop note up to the grant's bytes leaving).
  The bytes sent from the phase start plus 627 cycles to its end plus 66 must not pass
  the grant bytes of 4 grants more, and those sent from the start plus 66 to the end
  plus 627 must reach the grant bytes of 4 grants less. Each source may also hold one
  cell payload of credit too small for its head cell, and return such credit in one
  report a control spacing (352 cycles), which lowers the second bound. The second bound
  is checked only while every source holds at least 64 KB of backlog toward the
  destination, more than the grants of one round trip at 320 Gb/s. The grants the
  scheduler issued in each phase are printed beside the bound, from a probe inside the
  adapter, and are not checked.
* Recovery after a plane pull, or after the end of a control flood, is the rate
  delivered on the host transmit buses of all adapters from 20 us (11,500 cycles) after
  the event to the end of the measurement window, which must reach 99 % of the offered
  load. The window ends at least 4,096 cycles past those 20 us, and a run whose window
  would end sooner is lengthened.
* Every run ends with its simulated cycles, the wall-clock seconds since the
  simulation started (compilation left out) and their ratio (``RESULT rate``).

A target check (throughput, delay, latency, recovery and the multicast copy rate)
prints a line starting with ``TARGET MISS:`` and the name of the target when it misses,
and every other check prints an ``ERROR`` line. The names are ``throughput`` (accepted and delivered throughput), ``p99``,
``start_latency``, ``end_latency``, ``recovery`` and ``mc_rate``. A run with errors
ends with ``TEST FAILED: N errors``, and a run whose only failures are target misses
with ``TEST FAILED: target misses only``. The test runner excuses a run listed in the
README's known issues only in the second case, and only for the targets listed with it.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - stimulus and pass condition
   * - ``single``
     - one flow from adapter 0 to port 0 of adapter 1 at 400 Gb/s, 1,500 bytes, ports
       at their reset rate; zero loss and 99 %
   * - ``a2a_64`` .. ``a2a_imix``
     - all-to-all at 400 Gb/s per source, self included, 4 ports, one class, equal plane
       delays; zero loss and 99 % throughput
   * - ``converge``
     - sources 0 to 2 at 120 Gb/s each to port 0 of adapter 3, IMIX; zero loss and 99 %
   * - ``latency``
     - eight single 1,500-byte packets on an empty system, each behind a 64-byte packet
       of its flow that leaves credit held; 48 cycles start to first cell, 64 cycles plus
       skew last cell in to end out
   * - ``reset_one``
     - adapter 1 reset alone under 300 Gb/s traffic, an APB read of ``ID`` whose setup
       phase and a host start presented in the first cycle after reset; loss allowed
       only for adapter 1 until 8 us plus 4,000 cycles after the reset, counters of
       adapter 1 counted from the reset
   * - ``rand_init``
     - random flop state, a 2-cycle reset, random loads, sizes, ports, classes, delays,
       bubbles and stalls; zero loss
   * - ``host_errors``
     - 2 % of each host error kind; exact error counters
   * - ``xoff``
     - receive bubbles on planes 0 and 1 build queues; xoff bound and zero loss
   * - ``pause``
     - random pauses on every port; pause bound, tail drop allowed and counted
   * - ``faults``
     - 1e-5 corrupt cells per link, half header and half payload; exact loss set and
       counters, 99 % throughput
   * - ``fault_mix``
     - 1e-4 each of header flip, payload flip, drop, duplicate and misroute
   * - ``ctrl_loss``
     - 1e-3 of control cells dropped and 1e-3 corrupted; zero data loss and 99 %
   * - ``flush``
     - adapter 0 sends 9,216-byte packets to port 0 of adapter 1 at 150 Gb/s against a
       100 Gb/s port, so its VOQ holds a backlog and grants are in flight; background
       traffic elsewhere at 200 Gb/s. The VOQ is flushed over APB while a packet to it is
       in progress, and the source falls to 80 Gb/s. Packets of the flow that start more
       than 64 cycles after the flush, and every other packet, must be delivered; the
       flush must remove cells and cut the packet in progress
   * - ``overload``
     - sources 0 to 2 at 250 Gb/s each to port 0 of adapter 3, IMIX, with ``VOQ_LIMIT``
       set to 256 cells so the VOQs fill within the window; admission refusals must
       occur and every one is counted exactly
   * - ``pack_edge_228``, ``pack_edge_110``
     - all-to-all at 300 Gb/s with 228- or 110-byte packets, so packed packets end on
       the last payload byte of a cell (every cell, or every second); at least one such
       end must be seen, zero loss
   * - ``plane_pull``, ``plane_rejoin``
     - plane 5 pulled at full load, IMIX, and left out (``plane_pull``) or returned
       4,000 cycles later and seen back in every adapter's ``STATUS``
       (``plane_rejoin``); loss allowed for packets in flight, recovery to 99 %
   * - ``fault_pull``
     - 1e-5 corrupt cells per link, 1e-3 of control cells dropped and 1e-3 corrupted, and
       plane 5 pulled at full load and left out, 1,500 bytes; exact counters as above,
       and recovery to 99 %
   * - ``pull_jumbo``
     - all-to-all at 300 Gb/s, 9,216 bytes; plane 5 pulled while a packet has a cell
       inside it and more to come, which must be discarded and counted as discarded by
       a gap, and recovery to 99 %
   * - ``flap``
     - plane 3 pulled six times at 300 Gb/s, the second to fifth soon after a rejoin and
       the sixth after more than ``PH_FLAP``; read in ``STATUS`` of every adapter, the
       plane must rejoin 1, 2, 4, 8, 8 and 1 times ``PH_CLEAN`` after its link returns,
       within 200 cycles
   * - ``forged``
     - 1e-4 each of duplicated and misrouted data cells, and forged control cells: a
       source out of range, message counts of 0 and 15, a wrong sender, an illegal type,
       a reserved bit, an oversized backlog, a grant past the cap, a stale grant and a
       stale report, and a report acknowledging grants never issued; exact counters
       (stale counts at least those forged), and every packet not touched by a faulted
       cell delivered
   * - ``grant_beyond``
     - all-to-all at 300 Gb/s, two classes, and one forged grant from adapter 3 to 2 for
       class 1, 12 grants ahead of the last one seen and within the cap; only the forged
       flow may lose packets, each a counted gap, with bad reports and releases at
       adapter 3 counted as lower bounds
   * - ``flush_grant``
     - as ``flush``, but a grant for the VOQ is held in its plane until the flush has
       taken effect; the next report must acknowledge the grant count, and no grant,
       report or release may be counted as bad
   * - ``ctrl_flood``
     - all-to-all at 400 Gb/s, and a control flood toward adapter 1 for 2,000 cycles;
       zero loss, no receive overrun, every flood cell either taken (8 stale grants and
       6 stale reports counted) or counted as a control overrun, at least the flood
       cells beyond one per 16 cycles plus a full queue counted, overruns of other
       control cells only up to those delivered in the flood and 256 cycles after it,
       and recovery to 99 % after the end of the flood
   * - ``ctrl_burst``
     - all-to-all at 300 Gb/s, four classes, IMIX, 1 % of control cells dropped and 1 %
       corrupted. Every real control cell toward adapter 2 is held in the planes while
       two bursts reach it on all eight links in step, one cell a link every 128 cycles for
       1,536 cycles, which is the engine's own rate, and then a cell in every slot for
       1,024 cycles. One burst cell in 16 is corrupted on planes 2 and 5. The rated bursts
       must start in the same cycle on every link, cause no control overrun and be counted
       with exactly the malformed messages they carry. In the full burst every cell must
       be taken whole (its one malformed message counted) or counted as a control
       overrun, with no more taken than one per 16 cycles and a full queue. Stale grants
       and reports must be at least those of the cells taken. The held cells then return
       one every 64 cycles. Zero loss, no receive overrun, exact counters and the message
       checks at fabric entry
   * - ``ctrl_pack``
     - all-to-all at 300 Gb/s, IMIX, sources 0 to 3 in classes 0 to 4, 5, 6 and 7, so
       that a pair owes 10 to 16 messages when all are owed, and ``CTRL.spacing`` 64
       (1,024 cycles), so that they are owed together. 5 % of control cells dropped and
       5 % corrupted on planes 2 and 5. At least one full cell and one second cell of a
       build must enter the planes. Zero loss, exact counters and the message checks at
       fabric entry
   * - ``forged_far``
     - all-to-all at 300 Gb/s, two classes, and one forged cell of three grants from
       adapter 3 to 2 for class 1, each 12 ahead of the one before, so the source ends 36
       ahead of the last grant seen, past the catch-up limit of 16; one pair resync
       counted at adapter 3 and none elsewhere, a bad report counted, the flow back
       (8 packets delivered) after the resync, losses only between adapters 2 and 3,
       and drops on arrival no more than the cells the model saw beyond every grant
       that adapter 3 sent
   * - ``forged_pause``
     - all-to-all at 300 Gb/s, two classes, on ports 0, 2 and 3, while adapter 0
       sends only to port 1 of adapter 2, in class 0, at 150 Gb/s against a port rate
       of 100 Gb/s; port 1 of adapter 2 paused for 3,500 cycles, and 500 cycles into
       the pause a forged grant from adapter 2 to 0 for class 0, 8 ahead of the newest
       grant of the flow that entered a plane; losses only on that flow, no buffer or
       handle shortage, and drops on arrival at adapter 2 at most the cells beyond every
       grant it sent, of which there must be at least one
   * - ``skew``
     - plane delays spread from 0 to 1,150 cycles (2 us); zero loss and 99 %
   * - ``load90``
     - 90 % uniform load, 8 classes, Poisson IMIX, ports at 100 Gb/s; p99 excess at most
       3 us per class
   * - ``a2a_skew_64`` .. ``a2a_skew_9216``
     - as ``a2a_64`` .. ``a2a_9216``, with plane delays spread from 0 to 1,150 cycles
       (``skew`` is the IMIX run of this set); zero loss and 99 %
   * - ``share``
     - all-to-all at 580 Gb/s per source, 16 ports at 150 Gb/s, 8 classes, IMIX, so
       control is offered above its share (the control spacing is turned off for this
       run); on every link control gets at least 1 slot
       in 16 (less one) and at most 15 data or idle cells pass between two control
       cells; admission drops allowed and counted
   * - ``pace``
     - sources 0, 2 and 3 at 110 Gb/s each to ports 0 and 2 of adapter 1, 1,500 bytes,
       with ``ECS_RATE`` of adapter 1 at 5 to 35 Gb/s per port, 320 Gb/s in all. Six
       phases: every port paused for 4,000 cycles, then no port, ports 8 to 15, the odd
       ports and ports 4 to 7 paused, and last every port rewritten to 12.5 Gb/s (200
       Gb/s) with none paused, each phase ``+phase`` cycles long. The bytes sent toward
       adapter 1 in each phase must stay within the bounds of the bucket (Measured
       figures); zero loss
   * - ``seq_wrap``
     - one flow of 9,216-byte packets offered at 560 Gb/s to ports 0 to 3 of adapter 1
       (150 Gb/s each), plane delays 20 cycles, so that its sequence advances at the
       cell rate of the links; the cells with sequences 16,383 and 0 are dropped, so
       the gap straddles the wrap, and a copy of sequence 16,370 arrives 2,000 cycles
       after the original, after that sequence was released. Two gaps skipped, one
       duplicate counted, only the packets the drops touched lost, admission refusals
       allowed and counted. The window closes 3,000 cycles after the last of these
       faults

The flush test cannot check that reservations and outstanding credit return to their
idle values, because the specification exposes neither in a register. It checks
instead that the flushed VOQ keeps being granted, so that every packet after the
flush is delivered. The plane models reject every data cell with a ``fill`` of 0, so
refused, flushed and errored packets (``overload``, ``flush``, ``host_errors``) are
checked to leave no cell without payload.

A run can override its load, sizes, window, delays and fault rates with plusargs
(``+rate``, ``+size``, ``+warm``, ``+measure``, ``+delay``, ``+corrupt_ppb`` and
others in ``tb_sys``). A cycle watchdog ends a hung test as a failure.

Multicast
---------

Before traffic each adapter's group table is programmed over APB through the group
table window, and the reference model keeps its own copy of every table. A multicast
start carries the flag and the group in its sideband. The model expands each packet at
its start into one copy per destination of its group below the adapter count, each in
the flow of that destination, and checks at fabric entry and on the host transmit bus
that every copy arrives exactly once, byte-exact and in order with the unicast packets
of its flow, and that no adapter outside the group receives one. A packet whose group
holds no destination is expected in the empty-group counter, and every copy counts in
the segmenter's counters on its own. The specification reads a packet's group in the
cycle its start is taken, or later while earlier copies are made, and the model does not
follow those cycles. It lets a packet taken from 2,000 cycles before a group write to 16
cycles after it use either contents, a wider window than the specification's, as long as
all its copies follow the same one.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - stimulus and pass condition
   * - ``mc_mix``
     - all-to-all IMIX at 200 Gb/s per source, two classes, 35 % multicast with a
       random destination field, to groups of every adapter (with bits above the
       adapter count set), of the source alone, of one other adapter, of two adapters,
       of destinations above the adapter count only, and never written; group words read
       back; exact counters, and a copy of every non-empty group delivered
   * - ``mc_r5``
     - six 9,216-byte multicast packets to every adapter, each followed at once by a 64
       to 128-byte multicast packet, twice, under unicast traffic from the other
       sources; a jumbo packet must end at lane 1 and the next multicast packet start at
       lane 2 of one segment (design review R5); zero loss
   * - ``mc_rewrite``
     - adapter 0 sends 60 % multicast to one group, which is rewritten every 400 cycles
       while its packets are in flight and read back after each write; every packet uses
       one contents for all its copies, zero loss
   * - ``mc_refuse``
     - adapter 0 sends unicast to adapter 3 and multicast to adapters 1 to 3, all in
       class 1, with ``VOQ_LIMIT`` 256, and adapter 3 paces its grants at 2 Gb/s per
       port, so copies to adapter 3 are refused while the other copies of the same
       packets are delivered; refusals only in that VOQ, each counted. The limit holds
       for every VOQ, and the copy VOQs to adapters 1 and 2 hold the arrivals of a report
       spacing and a loop round trip (about 60 cells), so a limit of 64 refuses some of
       their copies as the admission rule requires
   * - ``mc_pull``
     - all-to-all at 250 Gb/s, 1,500 bytes, 30 % multicast, plane 5 pulled at a third
       of the window; counters as in ``fault_pull``
   * - ``mc_rate_64``, ``mc_rate_1500``
     - adapter 0 alone offers 400 Gb/s of multicast to every adapter, so the host is held
       off while copies are replayed. Each packet takes the cycles of the hold rule of
       the interface specification (Host receive bus) for its beats and copies, and the
       ingress cell rate of one cell every 2 cycles caps the copies too. The delivered
       copy rate must reach 90 % of the lower of the two

Each build option has a folder of its own that runs ``mc_mix`` in its build:
``dv/sys_nopack``, ``dv/sys_nomc`` and ``dv/sys_nopack_nomc``. Without packing the
parser also checks that every data cell holds at most one in-cell header, at offset 0,
so each packet has cells of its own. Without multicast every multicast packet must be
counted as an empty group and no copy delivered, and group table reads answer zero.

Two-adapter runs
----------------

Four runs write an adapter count of 2 to adapters 0 and 1. Adapters 2 and 3 keep the
count of 4, and the planes drop every data and control cell between them and the first
two, so the system holds two adapters. These runs take no packet during reset. The plane
model can also hold the transmit ready of one adapter's link low for as long as a test
asks.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - stimulus and pass condition
   * - ``hand_back``
     - adapter 0 sends bursts of thirty 1,500-byte packets of class 1 to itself, with
       the plane of link 3 at 40 cycles and the other seven drawn from 340 to 1,140
       cycles (``+slow_min``, ``+slow_max``), and the gap timeout at its reset value.
       Two to eight cycles after a cell of the flow starts on link 3 one cell time after
       the flow's previous cell there, class 1 is held in xoff on that link for 80 to 600
       cycles (``+xoff_min``, ``+xoff_max``), or the link's transmit ready is held low
       for 40 to 600 cycles (``+hand=xoff``, ``stall`` or ``mix``). The next burst
       follows 2,000 cycles after it clears. Every packet must be delivered and the
       counters are exact, so no sequence number may be skipped and no cell dropped as
       late
   * - ``grant_serve``
     - adapter 1 offers 150 packets of 1,500 bytes in class 2 to adapter 0, which
       grants about every 100 cycles (``ECS_RATE`` 80 on every port). One plane, drawn
       by the seed, has a delay of 1,140 cycles and the others 40. ``SILENT`` is 1,500, ``RESYNC`` 4,700
       and ``CTRL_REFRESH`` 256, so that the silent period exceeds the refresh period.
       After 35 to 45 cells of the flow the transmit ready of every link of adapter 1 is
       held low until adapter 0 counts it silent, four times. No cell may be dropped by
       the grant check, and every packet that had no cell out before the serve of the
       resync that followed must be delivered. Cells dropped as late must lie behind an
       answer
   * - ``latency_round``
     - 16 packets of 1,500 bytes from adapter 0 to adapter 1 in class 0, with
       ``CTRL.spacing`` 30, keepalives at their reset interval or off
       (``+keepalive=0``). Each follows a 64-byte packet of the VOQ whose grant leaves
       1,984 bytes held, and starts 60 to 75 cycles after that grant reached adapter 0.
       A packet sized to whole cells goes first where needed, so that the measured
       packets meet 1 to 8 links left in the flow's plane round, with their starts
       spread over the 16 phases of the link rotation. Start to first cell is checked
       against 48 cycles on every packet, and the first cell must be covered by the
       grants that reached the source before the start
   * - ``latency_mc``
     - as ``latency_round``, but each measured packet is multicast to a group of
       adapter 0 whose only member is adapter 1, written and read back through the
       group table window, so its one copy goes into the same VOQ. A start is placed
       against the cell boundary, seen at the ports, of the link left in the round that
       is followed by the longest span of the rotation without another link left. The
       first 16 packets meet one link left, one at each of the 16 phases against that
       boundary. Each other count, 2 to 8 links left, then takes the two phases that
       were slowest with one link left, 30 packets in all. Start to the first cell of
       the copy is checked against 48 cycles on every packet, with the same credit
       check

The peer of ``grant_serve`` is held at its links rather than cut off in the planes, so
no cell is lost inside a plane. The cells it held at a silence arrive while the pair
resyncs, and their packets are lost with the open packets that the silence discards.
The run takes the ``tx_next`` of each answer and tolerates the packets that the cells
behind it touched. The credit held in ``latency_round`` comes from the grant of a 64-byte
packet, as in ``latency``, because a destination grants only demand that a report has
shown.

The short set holds ``hand_back`` with mixed xoffs and stalls, ``latency_round`` and
``latency_mc`` in Verilator and ``grant_serve`` in the event-driven simulator. ``dv/sys_nopack_nomc`` runs
``grant_serve`` and ``latency_round`` once in the event-driven simulator. ``dv/sys``
holds for ``make test-system`` the runs of xoffs alone and stalls alone, ``hand_back_flat``
(every plane at 40 cycles, xoffs of 64 to 100 cycles), ``latency_round`` and
``latency_mc`` with keepalives off and a second ``grant_serve`` seed. The builds without
multicast do not run ``latency_mc``.

Egress buffer runs
------------------

Four runs load the reassembler's egress buffer from the host transmit side. No register
shows the buffer's free counts, so these runs read them as probes at the ports of two
units: ``free_granules_o`` and ``bank_free_o`` of the reassembler, and
``free_granules_i`` of the egress credit scheduler, which grants against it. Neither
reassembler count may ever exceed its idle value. Once every packet has left, every
adapter must read ``EgressGranules`` (16,384) free granules and a ``bank_free_o`` of
``6 * (EgressGranules / 8 - 8)`` (12,240) within 2,000 cycles. Any other run that loses
no cell can take the same end check with ``+buffer_idle``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - stimulus and pass condition
   * - ``egress_lone``
     - one-cell packets of 64 to 228 bytes on an otherwise empty system, host ready
       always high, 16 rounds (``+rounds``). An even round sends one packet from every
       source, each to a different adapter, and an odd round one packet in every class
       from one source to one adapter, so that eight cells are written at once. Each
       round waits for its packets, which must arrive within 6,000 cycles, each in one
       cell. The time from the cell's arrival to the end of the packet on the host bus
       is printed
   * - ``egress_stall``
     - sources 0, 2 and 3 send 160 Gb/s each to adapter 1, 64 to 300 bytes at random,
       to 16 ports in classes 1 to 7. Adapter 1 holds host transmit ready low until the
       count the egress credit scheduler grants against is at most 396 granules (the
       low-buffer watermark and one grant, below which only the focus is granted), which
       must happen within 30,000 cycles, and for 1,000 cycles more. Ready is then held
       high, the sources stay on for 1,000 cycles, and source 0 sends a one-cell packet
       of class 0 every 256 cycles for 4,096 cycles. The buffer must be empty within
       40,000 cycles of the release. ``+fills`` repeats the fill and drain
   * - ``egress_pause``
     - as ``egress_stall``, 64 to 1,500 bytes, with ports 0 to 11 of adapter 1 paused
       instead of ready held low. They get 90 % of the packets, and every port rate is
       200 Gb/s, so that grant pacing stays above the load while they are paused. The
       unpaused ports must deliver packets during the pause
   * - ``egress_a2a``
     - all-to-all at 400 Gb/s per source, 64 to 300 bytes at random, 16 ports and 8
       classes. Every adapter holds host transmit ready low for stretches of 200 to
       1,500 cycles, 1,000 to 3,000 cycles apart, and high in between

Every packet must be delivered byte-exact and in order, and the counters are exact, so
no cell may be dropped for buffer or handle and no link may overrun. The short set runs
all four in Verilator, ``egress_stall`` and ``egress_pause`` with 64 to 120 bytes and
500 cycles of warm-up, and ``egress_a2a`` over a 6,000-cycle window. ``dv/sys`` holds
longer versions: 48 rounds of ``egress_lone``, two fills each of ``egress_stall`` and
``egress_pause``, and a 30,000-cycle window of ``egress_a2a``.

The short runs gave the figures below in both simulators (``make test``, ``sys_ci:egress_*``,
and the same lines in the event-driven simulator). The longer versions in ``dv/sys`` have
not been run yet.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - measured
   * - ``egress_lone``
     - 96 packets delivered, 29 to 39 cycles from the cell's arrival to the end of the
       packet on the host bus
   * - ``egress_stall``
     - grant limit reached 14,872 to 15,063 cycles after ready fell, with at least 500 of
       16,384 granules free and a least ``bank_free_o`` of 318 to 330. The host bus carried
       537 Gb/s over the first 2,048 cycles after the release, and the buffer was empty
       about 15,700 cycles after it
   * - ``egress_pause``
     - grant limit reached after 16,437 to 16,487 cycles, at least 495 granules free. The
       unpaused ports delivered 115 to 120 kB during the pause, and the host bus carried
       533 Gb/s after the release
   * - ``egress_a2a``
     - 14,340 and 14,308 packets delivered, 322 to 420 Gb/s per adapter with the stalls.
       The least free count of any adapter was 14,653 granules, so the stalls filled
       about a tenth of the buffer

CI set
------

``make test`` runs the short set in ``dv/sys_ci/runs``, whose measurement windows are
cut to a few thousand cycles. The folder holds no testbench of its own. Its file
``model`` names ``dv/sys``, whose file list, top and Verilator model its runs use, so
one Verilator model of the system top serves both sets. Each short run carries a
marker, ``ci=verilator`` or ``ci=sim``, and ``make test`` runs it in that simulator
only. ``make test-system`` runs the full-length runs of ``dv/sys/runs`` and every short
run of the ``dv/sys_*`` folders in both simulators, three at a time (``SYSTEM_JOBS``).
A Verilator model is built only when a selected run needs it.

* Verilator, whose runs count for coverage: ``a2a_64``, ``a2a_skew_237``, ``single``,
  ``load90``, ``share``, ``overload``, ``host_errors``, ``flush`` and the fault tests
  ``fault_pull``, ``pull_jumbo``, ``flap``, ``forged``, ``grant_beyond``,
  ``flush_grant``, ``pace`` and ``ctrl_burst``, and the egress buffer runs.
* Event-driven simulator: ``latency``, ``reset_one``, ``rand_init`` (the only run that
  starts every flop from a random two-state value), ``xoff``, ``pause``,
  ``pack_edge_228``, ``pack_edge_110``, ``ctrl_flood``, ``forged_far`` and
  ``forged_pause``.

The all-to-all runs at 1,500 bytes and IMIX and the converging run are left to
``make test-system``, which runs them at full length. ``seq_wrap`` stays in the
full-length set only. Its flow needs 16,384 cells to reach the wrap, at most one every
2 cycles on the eight links, after init and pair resync, so it runs about 68,000
cycles. ``ctrl_pack`` is in the full-length set at its short length,
because it fails (README, known issues) and so stays out of ``make test``. A short
run in another build of the system top (without packing or multicast) needs a Verilator model of its own, so such folders mark their runs ``ci=sim`` and
leave the Verilator runs to ``make test-system``.

The Verilator model compiles its fast code at ``-O1`` and its slow code at ``-O0``
(``dv/sys/verilator.flags``). The four-adapter top generates 177 MB of C++ in 164
files, which Verilator joins into two units for its two compile jobs. The figures
below were measured on the shared machine with each job pinned to its own cores, at a
load average of about 10 (builds) and 10 to 30 (runs), on the ``a2a_64`` short run of
23,099 cycles with the reset timing of the CI before this change:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - model
     - build, wall
     - ``a2a_64``, CPU
     - cycles per second
   * - Verilator, fast code at ``-O0``
     - 360 s (C++ 248 s)
     - 206 s
     - 112
   * - Verilator, fast code at ``-O1``
     - 559 s (C++ 435 s)
     - 44 s
     - 525
   * - event-driven simulator
     - in the run
     - 162 s with compile
     - 143

At ``-O1`` the model costs about 200 s more to build and saves about 160 s of CPU in
every short run, so it pays for itself in the second run. A Verilator run of the
system top takes 0.12 GB and one in the event-driven simulator 2.4 GB. A build at
``-Os`` was stopped unfinished because of the machine load and was not compared.

With the fitted reset timing the same run reached every pair resynced at cycle 8,510
instead of 14,674 and ended at cycle 15,637 instead of 23,099, in the event-driven
simulator.

Random initial state is exercised by every Verilator run (random reset of every
variable) and by the ``rand_init`` run in the event-driven simulator (two-state
random start of every flop of the adapters).

CI budget
---------

The CI script (``.ci/run``) must finish within 90 minutes on 2 cores of a clean
clone, which is about 25 minutes on 8, with lint, elaboration, tests, coverage,
mutation runs and proofs. The proofs run beside the other steps, and lint, the tests
and the mutation runs take one job a core. The script prints the time of each step
and its total, and ``make test`` prints the wall-clock and CPU seconds of every build
and run, with their sums.

The measured run of the script on 2 cores is given in ``doc/coverage.rst``, section CI
run. The budget below is the earlier projection from CPU seconds, since the shared
machine ran at a load average of 60 to 90 during this work and wall-clock times on 2 of
its cores were several times those of a machine of their own. CPU seconds were measured for the
system model and runs (above), eight unit builds (26 to 156 s each) and single unit
runs (2 to 4 s each in the event-driven simulator). The other rows are estimates from the
step times of the last run of the CI script on 8 cores and of this branch's proof run.
Two cores give 10,800 CPU seconds in 90 minutes.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - step
     - CPU seconds
     - source
   * - ``make test``, system model build
     - 1,000
     - measured, pinned to 2 cores
   * - ``make test``, 14 short runs in Verilator
     - 650
     - projected from ``a2a_64``
   * - ``make test``, 7 short runs in the event-driven simulator
     - 1,050
     - projected from ``a2a_64``
   * - ``make test``, 19 unit builds and about 400 unit runs
     - 3,300
     - projected from the unit figures above
   * - ``make -j2 formal``, beside the rest
     - 2,000
     - estimate, two known time-outs of 600 s included
   * - ``make mutants``
     - 2,400
     - estimate, at most 10 minutes on 4 jobs in the last CI run
   * - ``make lint``, ``make elab``, ``make coverage``
     - 1,200
     - estimate, coverage took 3 minutes in the last CI run
   * - total
     - 11,600
     - about 97 minutes on 2 cores

Before this change the short system set alone took about 10,000 CPU seconds (two
models at ``-O0`` and 24 runs in each simulator). The projection is above the budget
by about 7 %, and a measured run of the CI script on 2 cores of a machine of its own
is still owed. The next savings would come from the mutation builds and from the two
proofs that run to their time-out, not from the unit runs, whose builds cost far more
than the runs.
