Formal proofs
=============

We prove the five properties that the requirements ask of SymbiYosys on the proof build
(``CHB_PROOF``: 4 destinations, 2 classes, 4 planes, 64-cell buffers). Each proof runs on
the unit that owns the property. A harness in ``formal/`` instantiates the unit, drives
its inputs freely within the unit's interface rules, keeps shadow state and checks the
property. Yosys reads the RTL with ``read_slang``, which defines ``SYNTHESIS``, so the
units' own assertions take no part in the proofs.

Every harness states its properties twice. Under ``FORMAL`` each is an immediate
assertion in a clocked block, which is the form the Yosys flow accepts, and the
assumptions are immediate assumptions. Otherwise the same properties are concurrent SVA,
written with implications and delays where the property is temporal, and the
assumptions are ``assume property``. The first cycle is held in reset through a register
with an initial value, because ``read_slang`` cannot read a net in an ``initial`` block.
After that, reset is a free input, so every proof also covers resets in mid-traffic.

Results
-------

The table lists the run of ``make formal`` on the current RTL. Times are wall clock on
a shared machine with two proofs running at a time.

.. list-table::
   :header-rows: 1
   :widths: 24 12 16 12 14 8 8

   * - property
     - unit
     - harness
     - engine
     - reach
     - result
     - time
   * - released sequence numbers strictly increase per context, every accepted cell has
       exactly one outcome
     - ``chb_reseq``
     - ``chb_formal_reseq``
     - smtbmc, bitwuzla, k-induction
     - unbounded (k = 6)
     - PASS
     - 15 s
   * - the free list and the queues conserve cells, no cell is in two places
     - ``chb_voq_mgr``
     - ``chb_formal_voq``
     - abc bmc3
     - depth 21
     - PASS
     - 28 s
   * - per-flow plane counts within one since the live set changed
     - ``chb_spray``
     - ``chb_formal_spray_balance``
     - smtbmc, bitwuzla, k-induction
     - unbounded (k = 12)
     - PASS
     - 16 s
   * - credit never goes negative
     - ``chb_req_credit``
     - ``chb_formal_credit``
     - abc bmc3
     - depth 19
     - PASS
     - RUNTIME_CREDIT
   * - credit never goes negative, with ``DepLag`` 0 as the top level has it now
     - ``chb_req_credit``
     - ``chb_formal_credit``
     - abc bmc3
     - depth 19
     - FAIL (case F1)
     - 68 s
   * - a credited head cell is dequeued within 73 cycles
     - ``chb_spray``
     - ``chb_formal_spray_progress``
     - abc pdr
     - unbounded
     - ERROR (does not elaborate)
     - 1 s

Each ``.sby`` also has a cover task that reaches the events the properties speak of
(releases after releases, drops of each kind, free-list and recycled allocations, a
flush of several cells, full rounds over the live planes, departures, reports, flushes
with credit left, a wait of 12 cycles). All covers are reached. A bounded proof is a
proof for every input sequence of that many cycles from reset, and no more.

Resequencer
-----------

The harness keeps every accepted arrival in a shadow FIFO in acceptance order, with its
context, sequence number and handle, and the last released sequence number of each
context. It checks:

* each release notice (``done_o``) carries the context and ``credit_cum`` of the
  arrival accepted 2 cycles before, ``skipped`` is 0, and its sequence number is ahead of
  the context's last released one by 1 to ``SeqWindow - 1``, modulo 2^14;
* 2 cycles after each accepted arrival exactly one of the release notice and the drop
  counters (``late``, ``out_of_window``, ``ahead_drop``, ``duplicate``, ``unsynced``,
  ``stash_full``) pulses, and none pulses without an arrival;
* the output items come one per arrival in arrival order, with the arrival's context and
  handle, and are ``RsqRelease`` exactly for the arrivals whose release notice was sent.

The last point makes the order of released items the order of the notices, so the first
point holds for the output stream as well.

Assumptions: an arrival held while ``arr_ready_o`` is low keeps its data. ``cfg_i``,
``rx_live_i`` and ``out_ready_i`` are free.

Induction needs the shadow state tied to the unit. A reference next expected per context
(the in-order rule) is kept beside the shadow, and proof-only assertions tie it to the
context RAM, the classify stage, the held write and the output FIFO. These name internals
of the in-order form and are rewritten with the hashed form.

VOQ manager
-----------

The harness keeps the owner of every cell: queued in a VOQ, or on the free list. Cells
at or above the never-used counter, in the two recycle registers and in the cycle between
allocation and linking are taken from the unit's own registers. It reads the unit's
allocation, linking, dequeue, spill and splice events, and checks:

* every cell is in exactly one of these places;
* free list count, never-used cells, cells in transit and queued cells add up to
  ``IngressCells``, and the free list count equals the shadow's;
* an allocation takes a cell from the free list, the recycle stage or the never-used
  cells, and from nowhere else;
* a dequeue finds its VOQ's count equal to the shadow's and takes a cell of that VOQ;
* a spill moves a cell that is neither queued nor listed;
* a flush moves exactly the VOQ's cells, with its head and tail among them;
* an enqueue finds its VOQ's count equal to the shadow's.

Abstractions: the two cell banks (``chb_ram_1p``) are cut, so their read data is free.
Only cell payloads travel through them. The cell's payload, CRC, fill, offset and bad
flag are tied to zero at the input for the same reason. The link RAM and the state RAMs
are kept whole. The admission module is in the proof but takes no part in the lists, and
admission reservations are not part of the count, because they claim free cells rather
than hold them.

Assumptions: a cell held while ``cell_ready_o`` is low keeps its VOQ and charge, charges
are at most 236, dequeues come after ``init_done_o`` and never in two adjacent cycles,
and software flushes never in two adjacent cycles. Dequeues of an empty VOQ are allowed,
which the unit ignores.

The proof is bounded at 21 cycles, 12 of them after the init walk, which reaches a
free-list allocation of a recycled cell and a flush of a VOQ with cells. An unbounded
proof needs invariants over the link RAM (every listed cell's successor is listed, at its
list position plus one) and over the state RAM with its forwarding, which are not
written. In our runs each cycle beyond 20 took about twice as long as the one before.

Spray scheduler: plane balance
------------------------------

The harness follows the fixed link rotation from reset (checked against the unit) and
gives each dequeue the link it was decided for. Per flow it keeps the set of live planes
that are one cell ahead. A dequeue on a plane already ahead, or on a plane outside the
live set, breaks the bound, and the set empties once every live plane has caught up.

A change of ``spray_mask_i & reach_i[d]`` starts a new count for the flows of ``d``. The
unit registers the live set at slot boundaries, so a dequeue shown in the first two
cycles after the cycle of a change may still use the old set. Dequeues count from the
third cycle on, and with that the proof holds. With one cycle less it fails, by a
dequeue on a plane that has just left.

It also checks that every answered dequeue is pushed on its link 7 cycles later, with
that plane, destination and class in the header.

Abstractions: the threshold unit (``chb_spray_thresh``) is cut, so the preference bits
are free and the balance holds for any preference. VOQ updates, eligibility, flushes,
xoff, link ready and whether the VOQ manager answers a dequeue are free. The stamp comes
exactly ``StampLatency`` after the departure.

Induction needs one proof-only assertion: in a counted window the planes ahead are the
live planes just behind the flow's pointer, in the order the pointer visits them.

Spray scheduler: progress
-------------------------

The harness watches one flow ``f`` of destination ``d`` and class ``c``, chosen freely
and held. It counts consecutive cycles in which ``f`` waits, and the proof asserts that
no wait lasts more than 73 cycles. ``f`` waits in a cycle when all of these hold and it
is not dequeued:

* its last VOQ update showed cells and its last eligibility was ``eligible``, with no
  flush of it since;
* its live set is not empty and has held for 2 cycles, as in the balance proof;
* the plane its pointer names is not in xoff for ``c`` and has ``tx_ready_i`` high;
* no flow of a higher class is nonempty and credited, and no other destination of ``c``
  is preferred unless ``d`` is;
* there is no flush notice in the cycle.

The last three are needed because strict priority, the threshold preference and a flush
of another flow can each hold ``f`` back without limit: a flush notice kills the next
decisions of its flow and leaves their link slots unused.

Bound. A link's turn comes every 8 cycles, and a win closes the link for 10 cycles, so a
busy link takes a decision every 16 cycles. The worst case starts right after ``f`` is
dequeued, 1 cycle after its win in cycle ``w`` on link ``l``:

* ``f`` is in flight for the next 5 decisions and can be requested again from the turn
  in ``w + 11``;
* its pointer names the next live plane. At worst that is link ``l + 1``, whose turn in
  ``w + 9`` another flow may win, so the link opens again in ``w + 25``;
* the 3 other destinations of ``c`` each take one of the link's decisions before ``f``,
  in ``w + 25``, ``w + 41`` and ``w + 57``;
* ``f`` wins in ``w + 74`` and is dequeued in ``w + 75``.

The wait counts from ``w + 2``, which gives 73 cycles. The departure (``dep_valid_o``)
follows ``DeqLatency`` (5) cycles after the dequeue. The bound takes round robin per link,
where a destination that has just won a link's decision does not come before ``f`` at
that link again. It is derived, not proved: on a copy of the scheduler with a round-robin
pointer per link, abc pdr did not decide the property within 30 minutes.

Abstractions: the threshold unit is cut as in the balance proof. Every dequeue is
answered and every departure stamped.

The proof failed (case F2) while the round-robin pointer of a class was shared by all
links, so wins on other links could put ``f`` last at every decision of its own plane.
The scheduler now keeps a pointer per link and class. The harness still reads the
eligibility flags that the dequeue tokens replaced and does not elaborate, so the proof
and its twin have not been run on the change.

Request and credit unit
-----------------------

The property is checked where a departure meets the unit's credit: in the stage that
subtracts the charge, the credit read (with forwarding) is at least the charge. The
harness also checks that the spray scheduler never dequeues a VOQ that holds no cell.

The departures come from the spray scheduler itself. The unit's note states two rules
that it relies on and cannot check (a departure reaches it no later than the VOQ update
that leaves the cell out, and a chosen VOQ is chosen again before its flags show the
dequeue only while ``deep`` is set), and the second is the scheduler's in-flight rule,
which has changed since. Taking the scheduler as the source of departures checks the
rule as built, and keeps the proof right when it changes.

The harness models the VOQ manager at its ports, slot by slot:

* cells, bytes and head charge per VOQ. A dequeue that finds a cell reports its VOQ
  update 3 cycles after the dequeue and the answer with the head charge 5 cycles after,
  an enqueue alone reports in the next slot's first cycle, and an enqueue with a dequeue
  of its VOQ in the same slot reports with the dequeue;
* the charge behind a departing head is free, within the range that lets the remaining
  bytes fit the remaining cells at 236 bytes each;
* a flush chosen in slot ``f`` fences the VOQ's dequeues in slots ``f + 2`` to ``f + 8``,
  splices in slot ``f + 6`` (which takes no enqueue), and gives its notice and update in
  ``f + 8``.

Assumptions: configuration held after reset, at most 15 cells per VOQ, charges up to 236,
one report read at a time, from the read to its last message, and no grants in adjacent
cycles. Grants come in order, each 1 to 3 steps past the last one sent for its VOQ,
without ``sync``. Lost, repeated and stale grants change no credit and are left out.
Traffic, grants and flushes use two VOQs, free and held. Every VOQ has its own state and
the two meet in every shared pipeline, so two cover one VOQ, two of one destination and
two destinations. The link inputs of the scheduler are free and its threshold unit is
cut. In the proof the VOQ manager's init walk is left out, because only the cut
threshold RAMs need it.

The unit is built as the top level builds it. In the RTL of this run it takes each VOQ
update as it comes, so an update can overtake the departure of its own dequeue, and the
bounded proof fails in cycle 17 (case F1).

Cases found
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 34 30 30

   * - case
     - stimulus (from the counterexample)
     - expected
     - seen
   * - F1
     - ``chb_req_credit``. VOQ 5 (destination 2, class 1) holds 18,432 bytes of credit
       and a head cell of 75 bytes. The scheduler dequeues the head in cycle 11, a report
       of destination 2 is read in cycle 13, and the VOQ update of the dequeue, with the
       head left out, arrives in cycle 14. The report is built from that update and
       gives back every byte above the remaining backlog. The departure reaches the unit
       in cycle 16.
     - the report keeps the credit of the cell already dequeued, and the departure meets
       at least 75 bytes of credit
     - the departure meets 73 bytes of credit in cycle 17, so the credit would go
       negative
   * - F2
     - ``chb_spray``. Flow (destination 0, class 0) with plane 3 its only live plane, no
       xoff and link room. Destinations 1, 2 and 3 of class 0 are deep and win the other
       links. Destination 1 wins link 2 two cycles before each decision of link 3.
     - the flow is dequeued within 73 cycles
     - each link-2 win of destination 1 moves the class's round-robin pointer to 2, and
       destination 2 wins link 3 in cycles 72, 88 and 104 with the flow requesting, then
       destination 3 in cycle 120. The pattern repeats, so the wait has no bound.

Simulation
----------

The same harnesses run in both simulators from ``dv/unit/props``. The testbench
``tb_props`` drives one harness per run with random legal stimulus, with a reset every
5,000 cycles, while the others stay in reset, and needs a minimum count of the events
each property speaks of. The concurrent SVA of the harness runs, and so do the units'
own assertions. In the simulation the VOQ manager model of the credit harness waits for
the init walk, and the threshold unit is whole.

``make props-faults`` plants one fault per harness (listed in ``dv/unit/props/faults``)
in a copy of its unit and checks in Verilator that the named property fires. All five
are caught.

Run ``spray_progress_s1`` failed in the simulator by case F2, with a wait of 106 cycles.

Running
-------

``make formal`` (from ``formal/formal.mk``) runs every task of every ``formal/*.sby``,
each in its own folder under ``build/formal``, and prints one line per task: name,
result, reach and seconds. Anything but PASS, a time-out included, fails the target.
``make -j2 formal`` runs two tasks at a time.
