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

Two runs are given. The first table is the run of ``make -j2 formal`` on the RTL with
the in-order resequencer and the eligibility flags between the request and credit unit
and the spray scheduler. The second is the run after the hashed resequencer, the split
request and credit unit (``DepLag`` 2, as the top level builds it) and the dequeue
tokens landed, with the harnesses adapted to them. Times are wall clock of one task on
a machine shared with other jobs (load average 30 to 60 on 8 cores), several times what
the same task takes on an idle machine. In the first ``make -j2 formal`` three tasks
reached the 600 s limit, and they were run again alone with a limit of 1,500 s, as
marked in the last column.

.. list-table::
   :header-rows: 1
   :widths: 30 14 16 14 12 14

   * - property
     - unit
     - engine
     - reach
     - result
     - time
   * - released sequence numbers strictly increase per context, every accepted cell has
       exactly one outcome
     - ``chb_reseq``
     - smtbmc, Bitwuzla, k-induction
     - unbounded (k = 6)
     - PASS
     - 98 s
   * - the free list and the queues conserve cells, no cell is in two places
     - ``chb_voq_mgr``
     - abc bmc3
     - depth 21
     - PASS
     - 370 s
   * - per-flow plane counts within one since the live set changed
     - ``chb_spray``
     - smtbmc, Bitwuzla, k-induction
     - unbounded (k = 12)
     - PASS
     - 82 s
   * - credit never goes negative
     - ``chb_req_credit``
     - abc bmc3
     - depth 21
     - FAIL at step 18 (case F1)
     - 189 s, alone
   * - a credited head cell is dequeued within 73 cycles
     - ``chb_spray``
     - abc pdr
     - unbounded
     - FAIL at step 125 (case F2)
     - 521 s, alone

Cover tasks of the same run: ``reseq-cover`` (depth 16, 35 s), ``spray_balance-cover``
(depth 30, 160 s), ``spray_progress-cover`` (depth 40, 134 s) and ``voq-cover`` (depth
24, 352 s) reached every cover. ``credit-cover`` (depth 12) reached its two covers in
step 10 and passed in 1,208 s alone, over the 600 s limit on this shared machine.

.. list-table::
   :header-rows: 1
   :widths: 30 14 16 14 12 14

   * - property, after the merge
     - unit
     - engine
     - reach
     - result
     - time
   * - every release names a held cell of its context and carries the sequence number
       due next, every drop item names a held cell and is counted, and each release or
       gap gives its notice
     - ``chb_reseq`` (hashed)
     - abc bmc3
     - depth 14, of which 8 cycles are the init walk
     - PASS
     - 134 s
   * - per-flow plane counts within one since the live set changed
     - ``chb_spray`` (tokens)
     - abc bmc3
     - depth 24
     - PASS
     - 79 s
   * - credit never goes negative
     - ``chb_req_credit`` (``DepLag`` 2)
     - abc bmc3
     - depth 21
     - TIMEOUT, undecided at step 20
     - 900 s limit, alone
   * - a credited head cell is dequeued within 73 cycles
     - ``chb_spray`` (tokens)
     - abc pdr
     - unbounded
     - FAIL at step 183 (case F2)
     - 72 s

The VOQ manager did not change between the two runs. The balance proof is bounded after
the merge, because its proof aid on the pointer no longer holds with dequeue tokens and
k-induction did not close (UNKNOWN after 149 s). The cover tasks were not run again after
the merge.

After these runs the spray scheduler took a round-robin pointer per link and class,
which removes the pattern of case F2 (``spray:pinned_wait`` in ``dv/unit/spray`` checks it).
On that change ``spray_balance-bmc``, ``spray_balance-cover`` and ``spray_progress-cover``
pass, and ``spray_progress-prove`` still fails (125 s). Its new counterexample has not been
analysed.

A last run of ``make formal`` with two proofs at a time, on the merged RTL just before
that change and on a shared machine, gave PASS for ``reseq-bmc`` (45 s), ``voq-bmc``
(77 s), ``voq-cover`` (103 s), ``spray_balance-bmc`` (55 s), ``spray_balance-cover`` (70 s),
``spray_progress-cover`` (45 s) and ``credit-cover`` (402 s), FAIL for
``spray_progress-prove`` (71 s, case F2), and TIMEOUT at the 600 s limit for
``credit-bmc`` and for ``reseq-cover``, the cover task of the hashed resequencer.

The run of ``make formal`` inside the CI script on the landing before, on a clean clone of an
idle machine with two proofs at a time, gave PASS for ``reseq-bmc`` (depth 14, 33 s),
``reseq-cover`` (373 s), ``voq-bmc`` (79 s), ``voq-cover`` (78 s),
``spray_balance-bmc`` (22 s), ``spray_balance-cover`` (60 s), ``spray_progress-cover``
(49 s) and ``credit-cover`` (243 s), and TIMEOUT at the 600 s limit for ``credit-bmc``
(depth 21) and ``spray_progress-prove``.

The run of ``make formal`` inside the CI script on this landing, on a clean clone with two
proofs at a time beside the tests, gave PASS for ``reseq-bmc`` (depth 14, 27 s),
``reseq-cover`` (depth 16, 97 s), ``voq-bmc`` (depth 21, 43 s), ``voq-cover`` (48 s),
``spray_balance-bmc`` (depth 24, 12 s), ``spray_balance-cover`` (5 s),
``spray_progress-cover`` (5 s) and ``credit-cover`` (49 s), and TIMEOUT at the 600 s limit
for ``credit-bmc`` (depth 21) and ``spray_progress-prove``.

Until the links' hand-back was added to the progress harness, its restricted proof was
the task ``spray_progress-prove``, and the runs above and below give it that name. Its
cover task then had no links.

The run of ``make -j2 formal`` on this landing, with two proofs at a time on a machine
shared with other jobs (load average 40 to 65), took 12.5 minutes:

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - task
     - result
     - reach
     - time
   * - ``credit-bmc``
     - TIMEOUT
     - depth 21, undecided at step 16
     - 600 s limit
   * - ``credit-cover``
     - PASS
     - depth 12
     - 399 s
   * - ``reseq-bmc``
     - PASS
     - depth 14
     - 65 s
   * - ``reseq-cover``
     - PASS
     - depth 16
     - 246 s
   * - ``spray_balance-bmc``
     - PASS
     - depth 24
     - 41 s
   * - ``spray_balance-cover``
     - PASS
     - depth 30
     - 11 s
   * - ``spray_progress-prove``
     - PASS
     - unbounded (k-induction)
     - 7 s
   * - ``spray_progress-cover``
     - PASS
     - depth 40
     - 12 s
   * - ``voq-bmc``
     - PASS
     - depth 21
     - 79 s
   * - ``voq-cover``
     - PASS
     - depth 24
     - 37 s

After the links' hand-back was added to the progress harness, each of its tasks run by
its make target on a machine shared with other jobs (load average 30 to 40) gave the
results below. ``bmc``, ``prove`` and ``bound_cover`` were run again as the longest wait
found grew, with the bound named in the reach column.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - task
     - result
     - reach
     - time
   * - ``spray_progress-tied_off``
     - PASS
     - unbounded (k-induction), bound 67
     - 19 s
   * - ``spray_progress-cover``
     - PASS
     - depth 20
     - 83 s
   * - ``spray_progress-bmc`` (outside CI)
     - FAIL in step 77
     - depth 84, bound 72
     - 1,058 s
   * - ``spray_progress-bmc``
     - FAIL in step 79
     - depth 92, bound 73
     - 1,307 s
   * - ``spray_progress-bmc``
     - PASS, with ``ret_ready_o`` from a register
     - depth 82, bound 74
     - 1,204 s
   * - ``spray_progress-prove`` (outside CI)
     - TIMEOUT
     - unbounded (abc pdr), bound 73
     - 1,200 s limit
   * - ``spray_progress-bound_cover`` (outside CI)
     - PASS, reached in step 76
     - cover of a wait of 71, depth 80
     - 792 s
   * - ``spray_progress-bound_cover``
     - PASS, reached in step 79
     - cover of a wait of 73, depth 84
     - 1,599 s

Cover tasks keep their traces as Yosys witness files and write no VCD (``vcd off``),
because writing a VCD of a whole harness took 35 s to 2.5 minutes a trace, most of the
task's time. A witness replays in Yosys's ``sim`` when a waveform is wanted. On the same
shared machine (load average 30 to 40) ``reseq-cover`` took 525 s with VCDs and 164 s
without, each by the script of ``make formal-reseq-cover`` run alone, and ``make
formal-reseq-cover`` itself then passed in 246 s beside two simulation jobs. Its covers are
reached in steps 12 (``c_late``, ``c_window``), 13 (``c_duplicate``), 14 (``c_cascade``)
and 15 (``c_gap``), so depth 16 is the least that reaches them all, and it is kept.
The other cover tasks without VCDs, each run alone by its make target on the same shared
machine beside one lint job, passed in 189 s (``credit-cover``), 38 s (``voq-cover``),
97 s (``spray_balance-cover``) and 15 s (``spray_progress-cover``), against 243 s, 78 s,
60 s and 49 s with VCDs in the CI run on an idle machine.

Each ``.sby`` also has a cover task that reaches the events the properties speak of
(releases after releases, drops of each kind, free-list and recycled allocations, a
flush of several cells, full rounds over the live planes, departures, reports, flushes
with credit left, a wait of 12 cycles). All covers are reached. A bounded proof is a
proof for every input sequence of that many cycles from reset, and no more.

Resequencer
-----------

The harness holds every accepted arrival by its handle, with its context and sequence
number, until its release or drop item leaves, and keeps per context the sequence number
due next at the output, known from the context's first release on. It checks:

* a release item names a held cell of its context and carries the sequence number due
  next, and a gap item moves that number on by the length of its run, so releases and
  gaps of a context
  leave in strictly increasing order with no number twice;
* a drop item names a held cell of its context, and the drop items never outnumber the
  drops counted in ``ev_o`` (``duplicate``, ``late``, ``out_of_window``, ``ahead_drop``,
  ``unsynced``, ``stash_full``);
* ``done_valid_o`` pulses exactly when a release or gap item is taken, with its context,
  ``skipped`` and the run length for a gap, and the cell's ``credit_cum`` for a release;
* a gap names no handle and a run of at most one window;
* an output item held while ``out_ready_i`` is low keeps its value.

Assumptions: the three inputs hold their data until taken, an arrival never carries a
handle the resequencer holds, and ``cfg_i`` is held after reset. Flushes and reports are
free. In the proof every arrival carries its handle as ``credit_cum``, so the unit's
stored copies of the field stay small. The bounded proof covers 14 cycles, of which the
init walk takes 8. That an accepted cell leaves at all, rather than staying stored, is
not proved. Stored cells leave by the cascade or the gap timeout, which a bound this
short does not reach.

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
flag are tied to zero at the input for the same reason. The return of unused admitted
cells is tied off, so returns take no part in the proof or its simulation twin. The link RAM and the state RAMs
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
gives each dequeue the link it was decided for. It counts answered dequeues, whose cells
depart. Per flow it keeps the set of live planes that are one departed cell ahead. An
answered dequeue on a plane already ahead, or on a plane outside the live set, breaks the
bound, and the set empties once every live plane has caught up.

Flushes are chosen freely, one input per cycle, and the harness gives the unit each
flush's notice 8 cycles later, as the VOQ manager does. A dequeue of the flushed VOQ that
arrives in the 8 cycles up to the notice gets no answer (the manager's fence), and every
other dequeue is answered. The harness knows at the dequeue whether it is fenced, because
the flush was chosen before.

A change of ``spray_mask_i & reach_i[d]`` starts a new count for the flows of ``d``. The
unit registers the live set at slot boundaries, so a dequeue shown in the first two
cycles after the cycle of a change may still use the old set. Dequeues count from the
third cycle on, and with that the proof holds. With one cycle less it fails, by a
dequeue on a plane that has just left.

It also checks that every answered dequeue is pushed on its link 7 cycles later, with
that plane, destination and class in the header.

Abstractions: the threshold unit (``chb_spray_thresh``) is cut, so the preference bits
are free and the balance holds for any preference. VOQ updates, eligibility, flushes,
xoff and link ready are free. The stamp comes exactly ``StampLatency`` after the
departure.

The proof is bounded at 26 cycles, with abc bmc3. A scheduler that moves a flow's plane
state on a win that the fence leaves unanswered fails it in step 24, so 26 keeps that
case in reach. Bitwuzla had not finished step 24 after 15 minutes on a loaded machine.
On a machine shared with other jobs (load average near 28), ``make
formal-spray_balance-bmc`` passed in 56 s and ``make formal-spray_balance-cover`` in
9 s, reaching a fenced dequeue (``c_fenced``) in step 6.

Spray scheduler: progress
-------------------------

The harness watches one flow ``f`` of destination ``d`` and class ``c``, chosen freely
and held. It counts consecutive cycles in which ``f`` waits and asserts that no wait
lasts more than ``Bound`` cycles. ``f`` waits in a cycle when all of these hold and it is not
dequeued:

* it holds a dequeue token and its last VOQ update showed cells, with no flush of it since;
* its live set (``spray_mask_i & tx_open_i & reach_i[d]``, as the unit forms it) is not
  empty and has held for 2 cycles, as in the balance proof;
* the lowest live plane that ``f`` has not used in its round is not in xoff for ``c`` and
  its link has room (``tx_ready_i``);
* no flow of a higher class holds a token, and no other destination of ``c`` is preferred
  unless ``d`` is;
* there is no flush notice in the cycle.

The last three are needed because strict priority, the threshold preference and a flush
of another flow can each hold ``f`` back without limit. A flush notice kills the next
decisions of its flow and leaves their link slots unused.

The plane's link compares requests once every 8 cycles (its turn) and names the winner in
the next cycle. A win closes the link for 10 cycles, so the turn after a win is lost. The
round-robin pointer of each link and class moves past every destination that wins. During
a wait the flow requests at every turn of its plane, so each turn is won by ``f`` or by a
destination between the pointer and ``d``, at most 3 of them, each costing two turns. The
first turn of a wait can be lost otherwise: it may be closed by a win before the wait, or
come in the first cycle of the wait, before the flow's request is registered, when any
flow may win it and close the turn after it. A handed-back cell placed on the plane's
link takes a turn as well, without closing the next one.

Environment
~~~~~~~~~~~

The four link transmitters (``chb_link_tx``) sit whole between the unit and the free
inputs, as at the top level. The unit's ``tx_ready_i``, ``tx_open_i`` and hand-back ports
are therefore driven by the links' own rules (``doc/link.rst``, Xoff and plane down): a
queued cell is offered back only while its plane is down, its class has been in xoff for
64 cycles or the PCS has stalled for 32, the offer comes from a register and is withdrawn
when the cause has gone, and a first beat held in a stall is taken back. Free inputs are
the PCS ready of every link, xoff, the plane mask (which is the links' ``plane_live_i``),
control cells and the link configuration. The links' gap timeout is a constant of 300
cycles, because it only sets how long their data cells carry ``no_evidence``, which no
rule reads. The configuration is held after reset and
``init_done_i`` stays high once it has risen. Cells cross between the unit and the links
with their header alone, since no rule reads the payload. The script cuts the links'
payload registers free and splits every multi-bit cell, which leaves about 600 state
bits.

Results
~~~~~~~

With the links' hand-back the longest wait found is 74 cycles. ``spray_progress-bmc``
failed with a ``Bound`` of 72 in step 77 and with a ``Bound`` of 73 in step 79 (case
F5). In the second trace the flow's live planes are 2 and 3, and the wait is counted on plane
2 from cycle 5. The turns of link 2 go to a flow of class 1 in cycle 6, before the
flow's request is registered, to destinations 0, 1 and 2 of the flow's class, each
followed by a closed turn, and once, after the first closed turn, to a cell that link 1
handed back after plane 1 left the mask. The flow wins the tenth turn, in cycle 78, the
74th cycle of its wait. The handed-back cell costs the flow one turn of its link (8
cycles), and the wait is 7 cycles over the restricted bound of 67.
``spray_progress-bound_cover`` reaches a wait with 73 cycles counted before the
current one in step 79, which shows again that a ``Bound`` of 73 fails.

``spray_progress-bmc`` now checks a ``Bound`` of 74 with Yices to depth 82, and passes
on the RTL in which the scheduler takes a handed-back cell on a registered
``ret_ready_o`` (spray note, section Handed-back cells). The failures with 72 and 73
were found before that change and were not run again. A bounded proof covers only the waits that reach the bound within
that many cycles from reset. A wait of 75 cycles would break it in its last cycle, so
depth 82 covers only waits that begin by cycle 6, and the earliest a wait can begin is
cycle 4. It is therefore not a proof of the bound, and whether a second handed-back cell
can take a turn in a later wait is not known.

``spray_progress-prove`` runs abc pdr on the same harness. With a ``Bound`` of 73,
before that bound was found to fail, it reached no answer in its 1,200 s limit, and it
was not run again with 74. An earlier trial with a ``Bound`` of 120 and without the aids below reached frame 43 in
30 minutes without an answer. The rank invariant of the restricted proof (below) does
not hold once a handed-back cell can take a turn, and a rank that bounds such turns must
follow the room and the cell boundaries of the plane's link, which has not been written.
So no bound is established for the design with its hand-back (README, Known issues).
The simulation twin runs with the links in both simulators (``props:spray_progress`` and
``props:spray_progress_s1``), with 108 to 153 handed-back cells a run, and saw waits of
up to 62 cycles.

``spray_progress-cover`` (depth 20) reaches a taken hand-back (step 16), a wait of 12
cycles (step 17) and a handed-back cell pushed on the flow's plane during a wait (step
18).

Restricted proof with the hand-back ports tied off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``spray_progress-tied_off`` builds the harness with ``HandBack`` 0: the link ready is a
free input, every link is open and no cell is handed back. It proves a ``Bound`` of 67
by k-induction (smtbmc with Yices, depth 12). It does not cover a wait behind handed-back
cells, which case F5 shows to be longer. Besides the property, the harness asserts these
facts of every reachable state, each also as concurrent SVA in the simulation:

* ``a_flight_ok``: a link's flight count is zero or counts down from a win at that link's
  own turn, so it follows the fixed rotation;
* ``a_phase_ok``: arbiter candidates come only in the second cycle of a slot, a pointer
  write only in the first cycle and for the link just decided, and the pointers loaded for
  a turn equal the stored ones;
* ``a_live_ok``: once the flow's live set has held for two cycles, the unit has registered
  it;
* ``a_spill_ok`` (tied off only): the spill entry for handed-back cells is empty and
  pushes nothing, so no link slot is claimed;
* ``a_rank_ok`` (tied off only): while ``f`` waits, the cycles waited plus the cycles
  left at worst are below ``Bound``. The cycles left are the cycles to the next turn, one
  for the answer and 16 per destination between the pointer and ``d``, plus 8 when the
  next turn is closed, or 16 and enough to count 2 destinations ahead when the flow's
  request at the next turn is not yet known. They are 0 in the cycle ``f`` wins.

The first three are asserted in every task. With these the induction closes at a depth
of 4 cycles. At ``Bound`` 65 the rank assertion fails in step 6 of the base case and at
66 the proof passes, so the bound of 67 is one cycle above the least bound that this
argument proves. The simulation twin of the restricted harness is
``props:spray_progress_tied``.

Abstractions in every task: the threshold unit is cut as in the balance proof. Flushes
reach the unit 8 cycles after they are chosen, as in the balance proof, every dequeue
outside a flush's fence is answered and every departure stamped.

Earlier versions of this proof failed twice. While the round-robin pointer of a class
was shared by all links, wins on other links could put ``f`` last at every decision of
its own plane (case F2), and the scheduler now keeps a pointer per link and class. On
that RTL abc pdr found a wait of 74 cycles (case F4), in which the harness counted cycles
where a higher class holding tokens won the flow's plane, so the harness was at fault.
Without the rank invariant abc pdr did not decide the tied-off property within 2,400 s,
and k-induction with the first three aids alone reached no decision at depth 76 within 15
minutes.

Request and credit unit
-----------------------

The property is checked where a departure meets the unit's credit: in the stage that
subtracts the charge, the credit read (with forwarding) is at least the charge. The
harness also checks that a dequeue made against a token finds a cell.

The departures come from a model of the scheduler that keeps the unit's token rule and
nothing more: at most one dequeue a slot, each of a VOQ for which it holds a token, with
tokens counted from ``elig_o`` and dropped at the flush notice. Any order and timing of
the spray scheduler's decisions is one of these, so the proof covers the scheduler as
built and any change to it that keeps the rule. The spray scheduler's own
``a_win_has_token`` checks the rule in every simulation. The departure is the VOQ
manager's answer, passed on in the same cycle, as the spray scheduler does.

The harness models the VOQ manager at its ports, slot by slot:

* cells, bytes and head charge per VOQ, and for the two traffic VOQs the charge of every
  queued cell in queue order. A dequeue that finds a cell reports its VOQ update 3 cycles
  after the dequeue and the answer with the head charge 5 cycles after, an enqueue alone
  reports in the next slot's first cycle, and an enqueue with a dequeue of its VOQ in the
  same slot reports with the dequeue;
* a flush chosen in slot ``f`` fences the VOQ's dequeues in slots ``f + 2`` to ``f + 8``,
  splices in slot ``f + 6`` (which takes no enqueue), and gives its notice and update in
  ``f + 8``.

Assumptions: configuration held after reset, at most 15 cells per VOQ, charges up to 236,
one report read at a time, from the read to its last message, and no grants in adjacent
cycles. Grants come in order, each 1 to 3 steps past the last one sent for its VOQ,
without ``sync``. Lost, repeated and stale grants change no credit and are left out.
Traffic, grants and flushes use two VOQs, free and held. Every VOQ has its own state and
the two meet in every shared pipeline, so two cover one VOQ, two of one destination and
two destinations. In the proof the VOQ manager's init walk is left out, and the report
builder (``chb_credit_report``) is cut, so the lane takes a report of any VOQ in any
cycle the engine's read would let it. That covers every order in which reports can meet
the other ops, and leaves out the message building, which does not touch credit. In the
simulation the report builder is whole.

The unit is built as the top level builds it. In the RTL of the first run it took each
VOQ update as it came, so an update could overtake the departure of its own dequeue, and
the bounded proof failed in cycle 17 (case F1). After the split the unit is built with
``DepLag`` 2. The harness then chose the charge of the cell behind a departing head
freely, within the bytes left, and the simulation twin fired the unit's
``a_credit_never_negative`` (case F3). That choice let bytes move from cells the unit had
issued no token for to cells it had, which no VOQ does, so the harness was at fault and
now keeps each cell's charge from enqueue to departure.

On the corrected harness the simulation twin passes in both simulators (``props:credit``,
and seeds 7 to 13 in Verilator by hand), with about 5,300 departures and 400 to 800
reports in each run. The bounded proof is still undecided. By our count of the
pipelines, a departure first reaches the check at step 16 (grant, enqueue, update after
``DepLag``, token, dequeue and answer). abc bmc3 reached step 16 in 5 s and had not
finished it after 5 minutes. Yices and Bitwuzla (smtbmc, at word level without
``techmap``) stopped at the same step, also on trial copies with the unit's two
background pickers cut and reset held off after the first cycle, the longest after 13
minutes on that step. Two more tries at depth 17, the least that holds step 16, did not
finish that step either: btormc in 17 minutes, and abc bmc3 in 8 minutes with the two
traffic VOQs fixed to 5 and 2, a narrower case than the harness states. So the property
is not established by the proof. It needs either an invariant that
relates the credit in the lane's pipeline to the charges of the tokened cells, for an
inductive proof, or a smaller arithmetic, which the proof build does not have.

On this landing abc bmc3 was run once more on a copy of the harness with the sequence RAM
of the lane and the unit's time base cut, so their values are free. Both are
over-approximations that keep the property, because a grant can only add credit and time
drives only the report triggers. Steps 1 to 15 took 39 s, and step 16 had not finished
after 6 minutes, on a machine with a load average near 65, so the cuts do not make the
bounded proof decide.

The harness now states the invariant that an induction needs. Per VOQ, the cells the unit
may still charge form one list: the departures in flight, oldest first (lane stage 1, the
two answer stages and the two update stages), then the queued cells. The assertions are:

* ``a_credit``: the lane's credit for the VOQ (stage 2 result, else the credit RAM) covers
  the first cells of the list, as many as the lane's tokens after voids, except while a
  flush void is still in the update lag;
* ``a_tokens``: the scheduler's tokens, the tokens on ``elig_o`` and being issued, and the
  dequeues not yet applied by the lane are at most the lane's tokens;
* ``a_prefix``: the mirror and each update held in the lag are a prefix of the list
  without the departures that overtook them (cells at most its length, backlog equal to
  the sum of those cells, head equal to its first charge), unless a flush of the VOQ is
  newer than the snapshot;
* ``a_mirror_tokens`` and ``a_chain``: the lane's tokens are at most the mirror's cells
  plus the departures that overtook it, or, while stage 2 holds an early evaluation of
  the VOQ, the same count of the update the lane takes in that cycle, and that count never
  falls from an older snapshot to a newer one, except at a flush update;
* ``a_void``: while a flush void is in the lag, the VOQ has no token or dequeue anywhere;
* ``a_queue``, ``a_idle``, ``a_flush_age``, ``a_flush_step``: the queue shadow agrees with
  its counts and bytes and holds charges of at most 236, a VOQ without traffic holds
  nothing, and a flush fences dequeues, splices and gives its notice in its own steps;
* ``a_forward``, ``a_phase``, ``a_pairs``: stage 1 reads the state above, but an early
  evaluation of a VOQ without tokens reads the update a cycle ahead of the lane and the op
  of that VOQ behind it the update at the lane's input; every stage keeps its slot phase,
  a departure travels beside its own update, an enqueue is reported with a dequeue of its
  VOQ in the same slot, the hush follows the lag, and the update an early evaluation used
  is the next the lane takes.

With these, ``a_credit_covers`` follows from ``a_credit`` in the cycle of a departure, and
``a_deq_found`` from ``a_tokens``, ``a_mirror_tokens`` and ``a_prefix``. The same
assertions run as concurrent SVA in the simulation twin. ``props:credit`` passes with
them in Verilator on seeds 7, 8 and 9 (about 5,300 departures a run), and the planted
fault of the credit harness fires ``a_credit`` before ``a_credit_covers``.

The task is now ``credit-prove``: k-induction by smtbmc with Yices, depth 2, on the
word-level netlist, with the lane's sequence RAM and the second credit RAM (which feeds
only the update lane's report and eval flags) cut. Both cuts leave their read data free,
which over-approximates the unit. The harness's assertions are sampled at the clock edge,
so depth 2 gives one step of induction from a state that meets every invariant. The base
case passes in about 10 s. The shorter induction queries were answered in seconds with
counterexamples from states the invariants did not yet exclude, and we closed each of them
by an invariant above. The query of the one full step did not finish: it ran 8 minutes
with Yices without the cuts and 15 minutes with them, and Bitwuzla was stopped after a
minute. So the property is still not established by a proof. Whether that query fails
(an invariant still missing) or is only slow for the solvers, which must relate sums of
charges over lists whose positions move with the pipelines, was not found.

Two more engines were tried on the task as committed, each alone in its own folder on a
machine shared with other jobs (load average 20 to 45). abc pdr, which needs none of the
written invariants, ran for 30 minutes and reached frame 10 with 5 of the harness's
assertions proved and the others still open. Bitwuzla's induction query (smtbmc, depth 2)
had no answer after 24 minutes. Neither decided the property, so ``credit-prove`` stays a
failure. Because its query does not finish in any limit we tried, the task now has a
limit of 120 s, enough for its base case, and ends as a TIMEOUT without spending the
600 s of the other tasks.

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
     - ``chb_spray``. Flow 0 (destination 0, class 0) is queued, credited and has a live
       plane with no xoff and link room from cycle 51. Destinations 1, 2 and 3 of class 0
       (VOQs 2, 4 and 6) are deep and win decisions between cycles 71 and 119.
     - the flow is dequeued within 73 cycles
     - the flow is still waiting after 74 cycles, in cycle 124. Wins on other links
       move the class's shared round-robin pointer past destination 0 before each
       decision of the flow's plane, so the pattern can repeat and the wait has no bound.
       After the dequeue tokens landed the proof fails again: flow 1 (destination 0,
       class 1) waits from cycle 108 to 182 while the other seven flows are dequeued.
       That trace was not analysed further.
   * - F3
     - Credit harness, simulation twin, seed 7. VOQ 6 (destination 3, class 0) holds 313
       bytes of credit and tokens for its 4 cells of 101, 74, 49 and 89 bytes. A cell of
       52 bytes joins. After the 74 and 49-byte cells leave, the harness gives the head as
       94 bytes and the cell behind it as 47.
     - the head is the 89-byte cell, and its departure meets at least 89 bytes of credit
     - the 94-byte head meets 89 bytes, and ``a_credit_never_negative`` fires near cycle
       241. The harness is at fault, since the charges of queued cells cannot change.
   * - F4
     - Progress harness, on the round-robin pointer per link. Flow 1 (destination 0,
       class 1) is queued and credited and only plane 3 is live to it from cycle 130.
       Class 0 flows of destinations 1 and 2 hold tokens, but no VOQ update has shown
       them queued.
     - the flow is dequeued within 73 cycles, counting only cycles in which no higher
       class competes
     - the class 0 flows win link 3 in cycles 136, 184 and 200, and class 1 flows of
       destinations 2 and 3 in cycles 152 and 168. The harness counted all 74 cycles as
       waiting. The scheduler requests on tokens alone, so the harness is at fault and
       now counts a higher class as competing while it holds a token.
   * - F5
     - Progress harness with the links (``spray_progress-bmc``, ``Bound`` 73). Flow 6
       (destination 3, class 0) is queued and credited from cycle 5 with planes 2 and 3
       live. Plane 1 leaves the mask in cycle 17, and link 1 hands back its queued cell
       in cycle 18. Link 2's turns go to destination 1 class 1 (cycle 6), in cycle 21 to
       the handed-back cell, and to destinations 0, 1 and 2 of class 0 (cycles 30, 46
       and 62).
     - a wait within the restricted bound of 67 cycles
     - the flow wins link 2 in cycle 78, the 74th cycle of its wait. Every lost turn
       follows the specification (a handed-back cell takes the slot of the link it is
       placed on), so this is the bound with the hand-back, not a defect.

Simulation
----------

The same harnesses run in both simulators from ``dv/unit/props``. The testbench
``tb_props`` drives one harness per run with random legal stimulus, with a reset every
5,000 cycles, while the others stay in reset, and needs a minimum count of the events
each property speaks of. The concurrent SVA of the harness runs, and so do the units'
own assertions. In the simulation the VOQ manager model of the credit harness waits for
the init walk, and the threshold unit is whole.

``make props-faults`` plants one fault per harness (listed in ``dv/unit/props/faults``)
in a copy of its unit and checks in Verilator that the named property fires. All six
faults were caught in the last full run. With the links in the progress harness, the
progress fault (``dest0_never``) was run again alone and is caught by
``a_within_bound``.

Every run of ``dv/unit/props`` passes in both simulators on the current RTL and
harnesses (``make test TESTS=dv/unit/props JOBS=2``, 18 runs). The progress runs drive
the link transmitters with PCS stalls past the long stall, control cells, xoff and plane
changes, and need at least 20 handed-back cells and 20 of their pushes. Run ``spray_progress_s1``
failed in the event-driven simulator by case F2 before the round-robin pointer per link,
and run ``credit`` fired ``a_credit_never_negative`` by case F3 before the harness kept
each cell's charge.

The planted fault of the credit harness now sets the need of the first token to zero in
the credit lane, since the spray scheduler's flags that the old fault changed are gone.
The faults of the resequencer and progress harnesses were moved to the current text of
their RTL lines (the resequencer's advance of next expected, and the request mask of the
spray scheduler).

Running
-------

``make formal`` (from ``formal/formal.mk``) runs every task of every ``formal/*.sby``
except those in ``FORMAL_LONG``, each in its own folder under ``build/formal``, and
prints one line per task: name, result, reach and seconds. Anything but PASS fails the
target, except a FAIL or a TIMEOUT that the README lists as a known issue
(``formal:NAME-TASK``), which is printed as a known issue and never as a pass. An error
always fails. Each task has a limit of 600 s (``FORMAL_TIMEOUT``), except
``credit-prove``, whose limit is 120 s (``BUDGET_credit-prove`` in ``formal/formal.mk``).
CI runs ``make -j2 formal`` beside its other steps.

The tasks of the progress proof with the links' hand-back (``spray_progress-bmc``,
``spray_progress-prove`` and ``spray_progress-bound_cover``) take longer than CI allows
and are in ``FORMAL_LONG``. ``make formal-long`` runs them with the same summary, with
limits of 3,600 s for ``bmc``, 1,800 s for ``bound_cover`` and 1,200 s for ``prove``. CI runs the restricted
``spray_progress-tied_off`` and the cover task ``spray_progress-cover`` only.

What was not run
----------------

* A proof that every stored cell of the hashed resequencer leaves within a bound.
* Unbounded proofs of the resequencer and of plane balance after the merge.
* An unbounded proof of the VOQ manager, which needs invariants over the link RAM.
* A decided proof of the credit property, bounded or unbounded. The bounded proof stopped
  at the first departure (step 16), also with the sequence RAM and the time base cut, and
  the induction with the written invariants does not finish its two-step query.
* An unbounded proof of the progress bound with the links' hand-back. The bound of 67
  cycles is proved only with the hand-back ports tied off, a wait of 74 cycles is found
  with them, and a bound of 74 is checked to depth 82 only.
* ``make formal-long`` is not part of CI.
* ``make props-faults`` is not part of CI.
