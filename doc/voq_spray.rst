VOQ manager and spray scheduler
===============================

The VOQ manager (``chb_voq_mgr``) holds the ingress cells in one linked list per VOQ and
answers admission requests from the segmenter. The spray scheduler (``chb_spray``) picks
one VOQ for one link every 2 cycles, dequeues its head cell, gets the cell's sequence
number and cumulative charge from the request and credit unit and pushes the finished
data cell into that link's transmit FIFO. We own both sides of the dequeue interface
between them.

VOQ manager
-----------

Storage and schedule
~~~~~~~~~~~~~~~~~~~~

A cell is stored as 2,048 bits: the payload, its CRC-32C and ``icell_meta_t``, with the
spare bits written as zero. Bank 0 holds the low 1,024 bits and bank 1 the high 1,024
bits. Both are one-port RAMs (``chb_ram_1p``).

The unit works in 2-cycle slots. Slots start at even cycles counted from the first cycle
out of reset. In the first cycle of a slot bank 0 writes and bank 1 reads, and in the
second cycle the roles swap, so each slot takes one enqueue and one dequeue and every
bank cycle is used under full load.

* An enqueue writes its low half in the first cycle of its slot and its high half in the
  second.
* A dequeue reads its two halves in the third and fourth cycles after it arrives, in
  whichever order the phase gives.

List state per VOQ (head, head charge, tail, cells, backlog) lives in two copies of a
1R1W RAM, one read by dequeues and one by enqueues and flushes. Both copies take every
write. Each entry of the link RAM holds the next cell and that cell's charge, so a
dequeue learns the new head and its charge from one read.

Free cells come from three places, in this order of use:

* a cell freed by a dequeue two slots earlier, once its reads are done;
* the linked free list in the link RAM;
* a counter of cells never used, which lets reset finish without a RAM walk.

A freed cell that no enqueue takes is pushed onto the free list.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - port
     - dir
     - behaviour
   * - ``adm_req_valid_i[i]``, ``adm_req_i[i]``
     - in
     - admission request on lane ``i`` (``voq``, ``cells``), taken every cycle
   * - ``adm_rsp_valid_o[i]``, ``adm_rsp_ok_o[i]``
     - out
     - answer, exactly ``AdmLatency`` (2) cycles after the request
   * - ``adm_ret_valid_i``, ``adm_ret_i``
     - in
     - return of admitted cells that will not be sent (``voq``, ``cells``), at most one
       per cycle
   * - ``cell_valid_i``, ``cell_ready_o``, ``cell_i``
     - in, out, in
     - cells to enqueue. Ready is low during init and while the staging register holds a
       cell not yet written, which a flush delays by one slot.
   * - ``deq_valid_i``, ``deq_voq_i``
     - in
     - dequeue, at most once every 2 cycles, any phase
   * - ``deq_rsp_valid_o``, ``deq_rsp_o``
     - out
     - the head cell, exactly ``DeqLatency`` (5) cycles after the dequeue
   * - ``upd_valid_o``, ``upd_o``
     - out
     - VOQ state after every enqueue, dequeue and flush, at most one per cycle
   * - ``ph_flush_valid_i``, ``ph_flush_dest_i``
     - in
     - flush every class of a destination, taken every cycle
   * - ``sw_flush_valid_i``, ``sw_flush_voq_i``
     - in
     - flush one VOQ, at most once every 2 cycles
   * - ``flush_valid_o``, ``flush_voq_o``
     - out
     - a VOQ was flushed in this cycle
   * - ``init_done_o``
     - out
     - high once the unit takes traffic
   * - ``ev_o``
     - out
     - counter increments, see Counters

After reset the unit writes every VOQ entry once. ``init_done_o`` rises ``NumVoqs``
cycles after reset is released (2,048 in the full build). Until then ``cell_ready_o`` is
low, every admission request is refused and no dequeue may arrive.

Updates
~~~~~~~

``upd_o`` carries the VOQ's cells, backlog (the sum of the charges of its cells) and the
charge of its head cell, which is 0 when the VOQ is empty. An enqueue or a flush reports
2 cycles after the start of its slot and a dequeue 3 cycles after it. When an enqueue and
a dequeue of the same VOQ fall in one slot, the dequeue takes the head first and the new
cell is appended after it, so a VOQ that held one cell ends with the new cell as its head.
The pair gives a single update, with the cell count unchanged.

A dequeue of an empty VOQ fails an assertion and changes nothing.

Admission
~~~~~~~~~

A request for ``n`` cells of VOQ ``v`` in class ``c`` is admitted when all of these
hold:

* ``queued(v) + reserved(v) + n <= voq_limit``, where ``queued(v)`` is the cell count of
  the last ``upd_o`` for ``v`` at or before the request cycle;
* the part of ``n`` beyond ``class_reserve[c]`` less the class's private use fits in the
  shared pool, which holds at most ``shared_limit`` cells;
* the cells queued and reserved in all classes, plus ``n``, do not exceed
  ``IngressCells``;
* the VOQ already holds a reservation, or ``n`` is 0, or one of the ``min(64, NumVoqs)``
  reservation entries is free.

A request sees every ``upd_o`` up to its own cycle, every return made before its own
cycle and every earlier request. Lane 0 is decided before lane 1 of the same cycle. A
class takes its private cells first, and a release returns shared cells first. Limits
may be changed at any time and apply to requests made in the cycle of the change and
later. We expect ``sum(class_reserve) + shared_limit <= IngressCells``, but the total
check keeps the buffer safe either way.

Each enqueued cell takes one reserved cell of its VOQ. A cell that arrives without a
reservation is still stored and counted against its class, with no limit checked. A
cell's accounting is released at the ``upd_o`` of its dequeue.

Returns
~~~~~~~

The segmenter must account for every admitted cell exactly once, either by enqueuing it
as a cell that carries payload or by returning it on ``adm_ret_i``. A return of ``n``
cells of VOQ ``v`` takes ``n`` cells off the reservation of ``v`` and releases them from
the class and the shared pool in the same way as a dequeue, shared cells first. It
reaches the accounting one cycle after it is made, so a request in the next cycle sees
it and a request in the same cycle does not. A return must not exceed the cells that
``v`` still has reserved and not enqueued, counting an enqueue reported in the same
cycle, and the unit asserts this.

The unit also asserts conservation in every cycle: the cells counted against the
classes equal the cells queued (by the updates) plus the cells reserved, so the counts
are zero once the queues are empty and every admitted cell has been enqueued or
returned.

Flush
~~~~~

A flush removes the VOQ's whole list by splicing it onto the free list in one slot. Let
``f`` be the cycle of ``flush_valid_o``. The flush was chosen at the slot start ``f - 8``
and takes the enqueue position of the slot that starts at ``f - 2``. Where a flush meets
other operations on the same VOQ, the outcome is fixed as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - operation on the flushed VOQ
     - outcome
   * - dequeue arriving before ``f - 7``
     - applied before the flush, answered by ``f - 3`` at the latest
   * - dequeue arriving from ``f - 7`` to ``f``
     - no answer (``deq_rsp_valid_o`` stays low) and no change
   * - dequeue arriving after ``f``
     - applied to the VOQ as it is after the flush
   * - cell enqueued in a slot that starts before ``f - 2``
     - removed and counted
   * - cell not yet enqueued by then
     - stays in the VOQ. A cell accepted in cycle ``c`` is enqueued in the first slot
       that starts after ``c`` and is not taken by a flush.
   * - admission request made at any time
     - keeps its reservation. The segmenter returns the cells of the packet that it
       does not send.

At ``f`` the unit also sends ``upd_o`` with zero cells, backlog and head charge. Every
dequeue answered before the flush has its departure, and so its sequence number, ahead of
``flush_valid_o``, which lets the request and credit unit use up one sequence number in
order. Software flushes wait in a 2-entry FIFO and are taken first. Plane health flushes
are kept as a destination bitmap, and the lowest destination is flushed one class at a
time from class 0. One flush starts per slot. A flush requested for an empty VOQ is still
announced. With nothing waiting, ``flush_valid_o`` follows a software request by 9 or 10
cycles.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - field
     - increment
   * - ``tail_drop[c]``
     - refused requests of class ``c`` in the answer cycle, 0 to 2
   * - ``flush_cells``
     - cells removed by the flush announced in this cycle. It also counts 1 for a
       staged cell that found no free cell and was dropped, which only a cell without
       reservation can meet.

Spray scheduler
---------------

Decision
~~~~~~~~

Links are served in a fixed rotation, one link per 2-cycle slot. A flow (VOQ) requests a
link when it holds a dequeue token, has not used that link in its current round (see
Plane rounds), and its class is not in xoff on it. The link must also have room, which
means its registered ``tx_ready_i`` is high, it is not in a long stall, it has no
decision of ours still on the way to its queue and its slot is not taken by a
handed-back cell.

The requests for a slot are worked out during the previous slot as per-class destination
bitmaps. Only the arbitration closes in the 2-cycle loop:

* cycle 1 applies the live set of each destination and the class masks, takes the first
  class with a request (class 0 highest), keeps the preferred destinations of that class
  if any, and masks them with the round robin pointer of the link and class;
* cycle 2 picks the lowest candidate at or after the pointer, or else the lowest one, as
  a one-hot vector.

Each link has its own pointer per class, and a win moves it past the winner. Because the
rotation is fixed, the pointer is written one cycle after the decision and the pointers
of a link are read in cycle 2 of the slot before its own, both outside the loop. A
destination that has just won a link's decision does not come before a waiting flow at
that link again, so a flow that requests a link loses at most one of its decisions to
each other destination of the class.

The precompute for the next slot runs in cycle 2 of this one, before its winner is
known. The one-hot winner then selects, for that flow alone, the request with one token
spent and its round already moved, so no index of the winner is decoded in the loop. A
winner killed by a flush (see Dequeue tokens) spends its token but keeps its round.

A destination is preferred when its VOQ's backlog is nonzero and at least the class total
shifted right by ``threshold_shift``. The bit is evaluated 3 cycles after every update of
the VOQ, against the class total of the cycle before, and is also refreshed by a sweep
of one VOQ per cycle. Without the sweep, a full VOQ that
neither receives nor sends keeps a stale bit and can starve behind a preferred one.

Plane rounds
~~~~~~~~~~~~

Each flow keeps the set of live planes it has sent on in its current round
(``used_q``, one bit per plane). The flow may win any live link outside the set, and a
win adds that link. When the set would cover every live plane, it is cleared instead and
a new round begins. Within a round each live plane takes at most one cell of the flow,
so the flow's cell counts per plane differ by at most one at every point. The live set
(``spray_mask_i & tx_open_i & reach_i[dest]``) is sampled at each slot boundary, and a change of it
clears the sets of every flow of that destination at the next boundary, also when the
inputs differed from the sampled set for one cycle only. Counted since a flow's live set last
changed, its cells on its live planes then differ by at most one.

Because any waiting flow that has not used a link this round may take it, a live link's
slot goes unused only when no flow holding a token may go on it. With one plane out of
the set, a single flow still wins every live slot (0.4375 cells per cycle on 7 of 8
planes).

The sets count departed cells. The VOQ manager answers no dequeue that arrives from
``f - 7`` to ``f`` of a flush noticed at ``f`` (see Flush), which are the decisions of
the last 4 slots. The unit keeps those 4 decisions (flow, link, and whether the win ended
its round). At a flush notice the flushed flow's wins among them are taken out of its
set in the same cycle: the set loses their links, or, if one of them ended the round,
it becomes the live set less the links up to the first such win. A decision whose live
set has since changed is dropped from the list, since the change cleared its set.

``a_spray_balance`` asserts the bound in simulation on every answered dequeue, counting
per flow from the first cell decided under its current live set.

Dequeue tokens
~~~~~~~~~~~~~~

Each flow holds a count of dequeue tokens from the request and credit unit, up to
``DeqTokenMax`` (7). ``elig_i`` adds 1 or 2 to it, and a win spends one. Tokens that
arrive in the second cycle of a slot already count in the requests for the next slot. A token stands
for a cell that the VOQ holds and for credit that covers its charge at its worst, so the
scheduler may win as often as it holds tokens, whatever is still in flight between its
decisions and the credit unit. Nothing here depends on how many decisions are in flight,
and a decision can neither overdraw credit nor dequeue an empty VOQ.

A single flow keeps 0.5 cells per cycle because a token spent comes back 12 cycles
(6 decisions) later: dequeue 1, answer and departure 5, credit lane 3, count 1, and
the precompute 2. With ``DeqTokenMax`` tokens out, the
flow therefore still holds 2 when it must win again.

On ``flush_valid_i`` the count drops to zero, also when ``elig_i`` names the flow in the
same cycle, because the cells the tokens stood for are gone. The credit unit sends no
token evaluated before the flush after it. A winner flushed in the last 3 cycles is
dropped before its dequeue, since its request was formed before the flush. Its token is
still spent, from a count that the flush has already cleared.

Output
~~~~~~

The winner's dequeue leaves in the cycle after the decision. ``dep_valid_o`` and
``dep_o`` (VOQ and charge) are driven in the cycle the answer arrives, and the cell waits
in one buffer for its stamp, which must come exactly ``StampLatency`` (2) cycles later.
The data cell is pushed in the stamp cycle, with the header built as the interface
specification gives (``hcrc`` left for link transmit). A push must be accepted, and the
unit asserts that ``tx_ready_i`` is high for it. Link transmit's ready must therefore
depend only on room in its data queue, which only this unit fills. A flow's cells enter
a link's queue in decision order, and so in sequence order.

``xoff_i`` goes through one register. A cell decided before a rising xoff is seen is
pushed at most 9 cycles after xoff rises, and finds at most one other cell waiting in
that link's queue.

Handed-back cells
~~~~~~~~~~~~~~~~~

A link hands back a queued data cell that it cannot send: its plane is down, its class
has been in xoff for 64 cycles, or its PCS has stalled for 32 cycles (``doc/link.rst``,
Xoff and plane down). Its sequence number belongs to the flow, so any live link can carry
it, and nothing is dropped on the way.

* The unit holds one handed-back cell. The take is chosen one cycle ahead, in a cycle
  in which the entry is empty or pushes its cell and nothing is taken, by a round robin
  over the links that offer a cell. A link is chosen only when some link is in the spray
  mask, not in a long stall (``tx_open_i``) and not in xoff for the class of its offer.
  ``ret_ready_o`` comes from a register and is high for the chosen link in the next
  cycle, and the cell on offer in that cycle is taken. No input of the unit reaches
  ``ret_ready_o`` in the same cycle.
* A link may change its offer in the cycle of the take, to its other queued cell or to
  none (link note, section Xoff and plane down). A withdrawn offer is not taken, and the
  unit chooses again. A changed offer is taken as it is, without the check of its class,
  and its cell is placed like one whose class went into xoff after the take (below).
* The cell is pushed in the slot of the next link in the rotation that is live for its
  destination (any link in the mask and open when the destination has none), has room as
  a decision would see it, and is not in xoff for its class. The push is made in the
  first cycle of that slot, and the slot's own decision sees no room and is not made,
  so the cell goes ahead of new cells. The header is kept but for ``plane``, which is
  rewritten to the new link. Stamped cells come in the second cycle of a slot, so the
  two share the cell bus.
* Should the class go into xoff on every live link after the cell was taken, the cell
  goes to the next live link with room whatever its xoff, and waits there. The one entry
  is therefore never held while other links hand back cells that could be placed.
* With no live link that is open, the cell waits in the unit and the others in their
  links, and they leave as soon as a link can take them.

Once a link that can carry it has room, a taken cell is pushed in at most one rotation
of slots (16 cycles), and then waits in the new link's queue at most two cell times. The
unit bench in ``dv/unit/spill`` (``make test TESTS=dv/unit/spill``) measured at most 198
cycles from a cell's push to its first beat on the wire (run ``handback_mixed``, in the
event-driven simulator), counting only cycles in which some link could carry it, where
the resequencer's gap timeout is 2,300.

A link in a long stall leaves the live set that the plane rounds see (``tx_open_i`` low), as
a plane that is down does, so flows are not held at it.

A handed-back cell usually leaves on its new plane after later cells of its flow. The
resequencer infers a cell lost once every plane of its inference mask has delivered a
later cell of the flow (resequencer note, section Gap recovery), because it takes each
plane to deliver a flow's cells in sending order. On the new plane that order no longer
holds, so the old plane must hold the inference back until the cell has arrived:

* Before the hand-back, the old plane has carried only earlier cells of the flow, because
  a link's queue keeps push order within a class. The one exception is a later cell that
  passed the cell while it stood on offer, and that cell is flagged (below).
* After it, the flow's rounds soon use the old plane again, once the xoff or stall ends
  or the plane returns. The link therefore flags every data cell that it starts while it
  offers a cell and for ``gap_timeout`` cycles after (``no_evidence``, link note, section
  Xoff and plane down), and the resequencer sets no evidence bit for a flagged cell.
* While the old plane is down at the destination too, the resequencer keeps it in the
  inference mask for one gap timeout after it leaves.

The flag window covers the handed-back cell's way to the destination while some link
can carry its class: at most 16 cycles to its push, the 198 cycles measured above from
push to its first beat, and the plane skew of 1,150 cycles, 1,364 cycles in all against
the gap timeout of 2,300. A cell held longer because no link could take its class, or a
skew beyond the specification, is not covered.

A handed-back cell leaves on another plane than its decision, while the flow's counts per
plane are kept at the decision. The balance property holds for decisions. For cells on
the wire, each handed-back cell moves one of the flow's cells from one plane to another,
so after h hand-backs of a flow since its live set last changed, its cells on the wire per
live plane differ by at most 1 + 2h. Hand-backs happen only while a link cannot send.

A flow goes on the other links of its round while one is in xoff for its class, and
waits once only that link is left, because skipping it would break the plane balance.
Under a long xoff on one link, a class therefore stops on every plane once its flows
have used the rest of their rounds. The cells of that class already in the link's queue
are handed back after 64 cycles.

A dequeue in the VOQ manager's fence gets no answer, and then no departure or push
follows. ``voq_upd_i`` must stay low for ``NumVoqs`` cycles
after reset, while the backlog RAMs are written, which the VOQ manager's own init
ensures.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - path
     - cycles
   * - ``adm_req_valid_i`` to ``adm_rsp_valid_o``
     - 2
   * - ``deq_valid_i`` to ``deq_rsp_valid_o``
     - 5
   * - decision to ``deq_valid_o``
     - 1
   * - decision to push on the link
     - 8
   * - ``sw_flush_valid_i`` to ``flush_valid_o``, nothing waiting
     - 9 or 10

Verification
------------

The unit testbenches are ``dv/unit/voq_mgr`` (proof build) and ``dv/unit/spray`` (pnr
build). Each has its own reference models and runs in both simulators with the runs
listed in its ``runs`` file. The spray testbench models the VOQ manager's timing, with
one operation per update as the VOQ manager sends them. Its ``loop`` runs replace the
credit model with the real request and credit unit, built with ``DepLag`` 2 as in the
top level, and the testbench then only sends grants of 2 KB and, in the ``loop_reports``
runs, reads reports like the control-cell engine. They check credit against a model that
applies grants in the cycles without a departure and takes back what each report
returns, and every stamp against it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - run
     - checks
   * - ``voq_mgr`` ``random``
     - two-lane admission, cells, dequeues and both flush kinds against the model of
       cell order and content per VOQ, every update, every answer and both counters
   * - ``same_slot``
     - enqueue and dequeue of one VOQ in one slot, with one and with several cells queued
   * - ``exhaust``
     - the whole buffer filled three times, the free list and recycled cells reused
   * - ``taildrop``, ``reserve``
     - per-class drops, the class reserve and the shared pool
   * - ``flush_progress``
     - flush of a VOQ with a packet in progress, then a full-buffer request that only
       passes if no reservation leaked
   * - ``ph_flush``, ``reset_mid``
     - destination flushes, and reset in mid-traffic with a request and a cell offered in
       the first cycle out of reset
   * - ``unreserved_drop``
     - cells sent without a reservation into a full buffer are dropped, each counted once
       in ``flush_cells``, and the buffer keeps its cells and accounting
   * - ``init_flush``
     - two software flushes written during the init walk wait in the FIFO and are
       announced in order, one slot apart, after the walk
   * - ``spray`` ``single_flow``
     - rate of one flow on 8 and on 7 planes
   * - ``full_load``
     - one decision every 2 cycles with many flows
   * - ``balance``
     - plane counts per flow over 60 live-set changes
   * - ``priority``, ``threshold``
     - strict class priority, preference over the threshold and round robin fairness
   * - ``xoff``
     - latest start of a data cell after xoff, with links that take control cells
   * - ``many_flush``
     - ``many_flows`` with a flush every 30 to 90 cycles and a grant every second cycle,
       so that departures of a flushed flow take the sequence number its flush still owes
   * - ``flush_twice``
     - the same, with every second flush of the flow flushed just before, so that a
       flush meets one whose sequence number is still owed
   * - ``flush``, ``credit``, ``reset_mid``
     - fenced dequeues, no dequeue beyond announced cells, no credit overdrawn with 2 KB
       grants, and reset in mid-traffic with a token in the first cycle out of reset
   * - ``loop``
     - one flow through the real credit unit for 20,000 cycles each at full rate (credit
       kept up to 4 grants ahead), short of credit (a grant every 40 cycles) and short of
       cells (arrivals in 45 % of cycles, at most 9 queued), then 60 flushes while short
       of credit: rate, no credit overdrawn, no empty VOQ dequeued, every stamp
   * - ``loop_reports``, ``loop_reports_s2``
     - the same with reports read, so that credit beyond the backlog and credit below the
       head charge are returned while cells are in flight and just after a flush
   * - ``exact_credit``
     - one flow through the real credit unit with 20 to 40 cells queued before each
       round's 1 to 3 grants: exactly the cells the grants cover depart, no more
   * - ``credit_drip``
     - credit given one cell at a time for the next cell in line: every credited cell
       leaves and no other
   * - ``loop_flush``
     - 80 flushes of one flow at full rate through the real credit unit, so that each meets
       decisions, dequeues and tokens in flight
   * - ``many_flows``
     - 24 flows through the real credit unit at full load, each kept up to 2 grants ahead
   * - ``pinned_wait``
     - a flow live on plane 3 alone, with destination 1 taking link 2 before every turn of
       link 3 and destinations 2 and 3 of its class taking the other links: the gap between
       its dequeues stays within 3 turns of the link (48 cycles)

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - result (both simulators)
     - measured
   * - single flow, 8 planes
     - 0.5 cells per cycle, 543 Gb/s of payload at 575 MHz
   * - single flow, 7 planes
     - 0.4375 cells per cycle, 475 Gb/s of payload
   * - decisions at full load
     - 5,000 in 10,000 cycles
   * - round robin over 4 equal destinations
     - 2,497 to 2,503 cells each of 10,000
   * - latest data cell start after xoff
     - 26 cycles (bound 64)
   * - one flow through the real credit unit, 8 planes, 2 KB grants
     - 0.5 cells per cycle (target 0.42), 488 Gb/s of packet bytes at 212 bytes a cell
   * - 24 flows through the real credit unit at full load
     - 0.499 decisions per cycle
   * - credit given one cell at a time
     - every credited cell sent and no other (359 and 367 cells)
   * - longest gap between dequeues of a flow pinned to one plane
     - 48 cycles (bound 48), 417 dequeues in 20,000 cycles

Synthesis of each unit alone (``make synth-units``) gives the figures of the timing note.
The spray scheduler meets 575 MHz there, its 2-cycle loop included.
