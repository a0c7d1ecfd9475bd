Resequencer
===========

The resequencer (``chb_reseq``) puts the data cells of each context back in sequence
order and recovers from lost cells. A context is a source adapter and class,
``{src, cls}``, so there are ``NumContexts`` of them (2,048 in the full build). The
reassembler hands over one cell handle per arrival, and the resequencer answers with
release, drop and gap items in an order the reassembler can rebuild packets from. The
egress credit scheduler gets one notice per released sequence number and one per run of
skipped numbers. The submodules follow the pipeline:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - module
     - stage
   * - ``chb_reseq_select``
     - operation select, with the timer and start queues (``chb_reseq_queue``)
   * - ``chb_reseq_table``
     - hashed table and stash, insert and lookup ports
   * - ``chb_reseq_classify``
     - outcome and new state of the operation in the classify stage
   * - ``chb_reseq_lane``
     - lookup lane, its cascade context and the lane handover
   * - ``chb_reseq_out``
     - output queue, release notice and skip count

``chb_reseq`` holds the context RAM, the pipeline registers between them and the init
walk, and ``chb_reseq_pkg`` the context state and its helper functions.

Cells that arrive ahead of their turn are stored in a hashed table with a small stash.
Each release looks up the following sequence number, so stored cells leave in a cascade
of one per cycle. A missing cell is skipped when every live plane has shown it lost, or
when its gap has waited for the gap timeout.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - port
     - type
     - use
   * - ``arr_valid_i``, ``arr_ready_o``, ``arr_i``
     - ``rsq_arrival_t``
     - one cell from the reassembler (context, sequence, handle, plane, ``no_evidence``,
       ``credit_cum``)
   * - ``flush_valid_i``, ``flush_ready_o``, ``flush_i``
     - ``rsq_flush_t``
     - move a context to sequence ``seq`` through the skip cascade
   * - ``rpt_valid_i``, ``rpt_ready_o``, ``rpt_i``
     - ``rsq_report_t``
     - a report's next send sequence ``next_seq`` for a context, into the report queue
   * - ``rpt_room_o``
     - bit
     - the report queue has room for every report the control-cell engine may have
       sent (below)
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - ``rsq_out_t``
     - release, drop or gap item
   * - ``done_valid_o``, ``done_o``
     - ``seq_done_t``
     - one pulse per released or skipped sequence number, no backpressure
   * - ``init_done_o``
     - bit
     - high once the init walk has finished
   * - ``ev_o``
     - ``rsq_ev_t``
     - counter increments, one bit per cause and cycle
   * - ``cfg_i``
     - ``rsq_cfg_t``
     - ``gap_timeout`` in cycles
   * - ``rx_live_i``
     - ``NumPlanes`` bits
     - receive-live mask from plane health

The three inputs are valid/ready. Once ``valid`` is high it stays high with stable data
until ``ready``. ``out_valid_o`` obeys the same rule. At the top level the report
input takes every report that the egress credit scheduler keeps (``kept_o``), the
control-cell engine delivers reports only while ``rpt_room_o`` is high, and pair resync
drives the flush input (credit note, section Pair resync).

Classification
--------------

An arrival with sequence ``seq`` on a context whose next expected is ``next`` has the
distance ``d = (seq - next) mod 2^14``. With ``W = SeqWindow`` (4,096):

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - distance
     - outcome
     - counter
   * - ``d = 0``
     - released at once, or stored when the cascade issues its lookup of ``next`` in
       the same cycle (it is then released by that lookup)
     -
   * - ``0 < d < W``, key not stored
     - stored in the table, else in the stash
     -
   * - ``0 < d < W``, key stored
     - ``RsqDrop``
     - ``duplicate``
   * - ``0 < d < W``, set and stash full
     - ``RsqDrop``
     - ``stash_full``
   * - ``W <= d < 2^14 - W``
     - ``RsqDrop``
     - ``out_of_window``
   * - ``d >= 2^14 - W``
     - ``RsqDrop``
     - ``late``

A cell behind next expected is late, whether its sequence number was released, skipped
or a copy of either, so a duplicate arriving after its sequence number was released is
counted in ``late``. ``ahead_drop`` and ``unsynced`` stay 0.

Storing a cell raises the context's highest seen to ``seq`` when ``seq`` is above it,
adds one to the context's stored count and sets the evidence bit of the arrival's plane,
unless the arrival has ``no_evidence`` set. A flagged cell is otherwise classified,
stored, released and counted as any other. Every evidence bit clears whenever next
expected moves.

Outputs
-------

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - item
     - cause
     - ``done_o``
   * - ``RsqRelease {ctx, handle}``
     - the cell at next expected, at arrival or found by a lookup
     - ``skipped`` 0, the cell's ``credit_cum``
   * - ``RsqGap {ctx, credit_cum}``
     - a run of skipped sequence numbers (``handle`` is 0, ``credit_cum`` is the length
       of the run less one, 0 to ``W - 1``)
     - ``skipped`` 1, ``credit_cum`` as the item
   * - ``RsqDrop {ctx, handle}``
     - a dropped arrival
     - none

Every arrival gives exactly one release or drop item, and every skipped sequence number
is covered by exactly one gap item. ``done_valid_o`` pulses in the cycle a release or gap item is taken
(``out_valid_o && out_ready_i``), with the item's context. Release and gap items of one
context leave in strictly increasing sequence order (modulo ``2^14``), one per sequence
number or run, so ``done_o`` follows sequence order too. The egress credit scheduler
advances its count of done sequence numbers by the length of the run. Drop items and items of different
contexts have no order guarantee beyond this.

A flush or report gives no item of its own.

Table and stash
---------------

A stored cell is kept as its key ``{ctx, seq}``, handle and ``credit_cum``. The table
has ``ReseqEntries`` entries (8,192 in the full build) in two banks, bank ``seq[0]``,
and four ways per bank, so a bank has ``Sets = ReseqEntries / 8`` sets (1,024 in the
full build). Each way is a RAM of ``2 * Sets`` words addressed by bank and set, kept
twice (one copy read by arrivals, one by lookups, both written by every insert), and
its valid bits are flops. The set of a key is

``set = seq[SetW:1] ^ spread(ctx)``, where ``SetW = log2(Sets)`` and bit ``j`` of
``spread(ctx)`` is the exclusive OR of every ``ctx[i]`` with ``SetW - 1 - (i mod SetW) = j``.

The classes of a source and the low source bits therefore move a context's window by
the largest steps, so contexts whose sequence numbers run side by side, as after a
common start, fall in different sets for as long as their stored cells span less than
that step.

An insert takes the lowest free way, else the lowest free stash entry (64 entries in
flops). The ways count as occupied when they were occupied in the cycle after the
arrival was taken, so an entry freed in the two cycles before the insert is not yet
reused. Keys are compared in full in every way and in every stash entry. An insert
compares the stash in its second stage. A lookup compares the stash in its issue cycle
and registers the match vector, and it reads the valid bits of its set in its compare
cycle, leaving out the entry written at the end of the issue cycle, which the RAM read
did not see and which is compared from the last-insert register.

We size the store by the following bound.

* One context never has two cells in a set of a bank while its stored cells lie within
  ``next + 1`` to ``next + 2 * Sets - 4`` (2,044 in the full build). Within that reach its
  sequence numbers of one bank give distinct sets, and the margin covers the entries
  released in the two cycles before an insert.
* So with at most four contexts holding cells, each within that reach, no set overflows
  and the stash stays empty, whatever their sequence numbers are.
* With more contexts, a cell goes to the stash only when four other contexts hold a cell
  in its set, and it stays there until it is released. No cell is dropped while fewer
  than 64 such cells are held.

A cell is stored only while an earlier cell of its context is still in the fabric. With
a latency spread ``L`` between the fastest and slowest path through the planes (plane
delay plus queueing), every stored cell arrived within the last ``L`` cycles. A
destination receives at most one cell every 2 cycles, and a source sends no faster, so
at most ``L / 2`` cells are stored in total and a context's stored cells lie within
``L / 2 + 1`` numbers of next expected. At the specified skew of 2 us (1,150 cycles)
this is 575 cells plus half the queueing spread, and the reach of 2,044 holds up to
``L`` = 4,086 cycles (7.1 us). A gap that waits for the default gap timeout (2,300
cycles) adds up to 1,150 numbers, which stays within the reach at 2 us skew while the
queueing spread is below 630 cycles.

In the four-adapter system a destination has four contexts for each class in use (every
adapter sends to itself through the planes too), so every system run with one class per
source is within the bound at any fill of the table. The full-length
``sys:a2a_skew_9216`` (``make test-system``), which filled the stash of the earlier
two-way table, counts no ``stash_full``. Beyond
the bound (five or more contexts holding cells whose overflow exceeds the stash, or a
context reaching past 2,044 numbers) a cell that finds its set and the stash full is
dropped and counted in ``stash_full``. It becomes a gap like any lost cell, and its
packet is discarded. No set function can keep five windows out of one set for every
choice of their sequence numbers, so larger systems with many contexts storing at once
rely on the spread of the set function and the stash.

``reseq:skew_fill`` and ``reseq_full:skew_fill`` fill the table to this bound. Four
contexts (sources 0 to 3 of class 0) each miss their next cell and store every number up
to the reach, with their windows at the same sequence numbers, which in the full build
is 8,176 cells with the stash empty. The cells are then released in order.

Release cascade
---------------

One lookup lane serves one context at a time, the cascade context. A lookup of
``{ctx, next}`` is issued in cycle ``u`` and compared in ``u + 1`` with the four ways of
its set, the stash, the insert written at the end of ``u`` and the arrival being
classified in ``u + 1``. A match is a hit: the cell is released and its entry freed, or
the arriving cell is taken out before it is stored. In the same cycle ``u + 1`` the
lookup of ``next + 1`` is issued, so a cascade releases one cell per cycle. Each context
keeps its stored count (``count``), which every store raises and every hit from the
table lowers. The cascade ends at its first miss, or at the hit that leaves the count at
zero, which then issues no further lookup. A miss with a skip pending goes on (below).

A context needs a cascade when next expected moves while it has stored cells, or when a
skip is pending while it has stored cells. The lane holds the state of its context in registers, and one more
context can wait beside it in a second register. The waiting context takes the lane in
the first cycle the lane is free (no compare of the lane gives an item and no lookup
waits to be issued), unless the operation being classified in that cycle writes the context RAM, in
which case it moves at the next such chance. A
context that needs the lane while both registers are taken joins the start queue (one
entry per context at most). A queued start is taken into the arrival lane only while the
waiting register is empty, and it is queued again if the lane is still busy when it is
classified.

Moves over sequence numbers that hold nothing take one step. A skip, a flush or a resync
move of a context whose count is zero sets next expected to the target in the classify
stage and gives one gap item for the whole run, without the lookup lane. When the
context is the lane context, the lane does the same at its next compare. A skip cascade
whose count reaches zero before the target ends with one gap item for the rest of the
run. Counted from its first lookup to the last cycle before another context can take
it, the lane is held, with ``out_ready_i`` high, for at most:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - move of a context
     - cycles the lookup lane is held
   * - skip, flush or resync move, count zero, not the lane context
     - 0 (gap item enters the output queue at the end of the classify cycle)
   * - skip, flush or resync move, count zero, the lane context
     - 2 (one lookup and its compare)
   * - cascade of ``k`` stored cells in a row, no skip
     - ``k + 1`` (the last hit leaves the count at zero)
   * - skip or cascade with cells stored up to ``next + d``
     - ``d + 3``, at most ``W + 2`` (4,098)

A waiting context therefore waits at most the hold of the cascades ahead of it, and a
cascade is long only when it releases or steps over numbers below a cell that is
actually stored. ``reseq:move_flush`` and ``reseq:move_timer`` check the one-step moves
(``make test TESTS=dv/unit/reseq``): a flush of a fresh context across a whole window
reaches its target 6 cycles after the flush is presented, a timeout skip across a whole
empty window is one gap item, and a cascade of 9 cells of another context started beside
either move completes in 14 cycles.

Within a cycle the lookup lane acts first and the arrival lane sees its result. An
arrival on the cascade context is classified against next expected after the cycle's
hit or skip. An arrival equal to that next expected is stored, not released, when the
lookup lane issues its lookup of that sequence in the same cycle, and the lookup then
finds it in the next cycle. State of a context is forwarded between the two lanes and
between back-to-back operations, so operations on one context take effect in the order
they reach the classify stage, one cycle apart.

The compare in ``u + 1`` comes late from the table RAM, so the operation in the classify
stage is worked out three times in that cycle: on its own context state, on the lane
state after a miss and on the lane state after a hit. The compare only selects among the
three outcomes. The context RAM is written from the first alone, because an operation on
the lane context updates the lane registers and not the RAM.

Gap recovery
------------

A context has a gap when its highest seen is at or above next expected. Two rules skip
a gap, and a flush uses the same mechanism. A skip sets a target ``T`` (exclusive). With
nothing stored, next expected moves to ``T`` at once with one gap item. Otherwise the
cascade looks up every sequence number from next expected on, releasing the stored ones
and skipping each missing one with its own gap item, until the count reaches zero, and
skips the rest of the run up to ``T - 1`` with one gap item. Past ``T`` it goes on as a
normal cascade. A new target replaces a pending one only when it is further ahead.

* Loss inference. When a stored arrival leaves the evidence bits covering every plane
  of the inference mask (and the mask is not 0), the target is ``next + 1``. Planes
  deliver a flow's cells in sending order, so next expected is lost. A cell that its
  source hands back to another plane breaks that order, and its old plane then sends
  flagged cells for one gap timeout (spray note, section Handed-back cells), so the
  old plane's bit stays clear until the cell has arrived. The mask is
  ``rx_live_i`` registered, with a plane kept in it for ``gap_timeout`` cycles after it
  leaves ``rx_live_i``. A source hands the cells queued for a plane that went down to
  other planes, where they arrive behind later cells of their flow, so a plane that
  has just left must not count as silent. Cells lost inside it are skipped by the gap
  timeout instead.
* Gap timeout. When an operation leaves a context with a gap and no timer, a timer
  starts: its context and start time join the timer queue, and the context records
  ``highest + 1`` as the timer's target. Timers leave the queue in the order they
  started, each once ``gap_timeout`` cycles have passed, as an operation of the arrival
  lane. If next expected is then still behind the recorded target, the target becomes
  the skip target. If the context still has a gap after this operation (highest seen at
  or above next expected, a pending skip not counted), a new timer starts at once with
  the current highest seen.
* Report. ``rpt_i.next_seq - 1`` becomes the highest seen when it is ahead of it and
  ``0 < (next_seq - next) mod 2^14 <= W``, so a flow whose last cells were lost forms a
  gap and its timer starts.
* Flush. ``flush_i.seq`` becomes the skip target when
  ``0 < (seq - next) mod 2^14 <= W``, and raises the highest seen to ``seq - 1``.
  Otherwise the flush has no effect. Stored cells below the target are released, so no
  entry is stranded.

The timer counts in cycles. ``gap_timeout`` resets to 2,300 (4 us at 575 MHz). A timer
started by the operation classified in cycle ``s`` leaves the queue in cycle
``s + gap_timeout`` at the earliest. It then waits behind due timers ahead of it (the
queue gives one every other cycle) and at most two arrivals, takes the arrival lane and
is classified two cycles
later, where a context with nothing stored moves at once, and one with stored cells starts
its skip cascade when it gets the lookup lane (above). A gap
that forms while an earlier timer of its context runs is covered by the next timer, so
it is skipped within twice the timeout plus these waits.

Timing
------

An arrival taken in cycle ``t`` is classified in ``t + 2``. Its drop or release item
enters the output queue at the end of ``t + 2`` and is offered from ``t + 3``. A lookup
issued in ``u`` releases in ``u + 1``, offered from ``u + 2``. A flush is taken into a
holding register and a report into the report queue in the cycle they are presented, and
each is classified three cycles after it is taken at the earliest. A one-step move in the
classify cycle ``t + 2`` gives its gap item from ``t + 3``.

The arrival lane takes one operation per cycle. Other work (a due timer, a queued cascade
start, a held flush and a queued report, in this order) takes turns with arrivals:

* While other work waits, arrivals are taken two in a row and then one other operation
  goes. With no other work waiting, an arrival is taken every cycle.
* An arrival or other work that finds the other side idle goes at once.
* Arrivals, timers, starts and flushes wait while the eight-entry output queue could
  overflow with the items in flight. A report gives no item, so it does not wait for
  output space.

All readies and ``rpt_room_o`` come from registers, never from the same cycle's valid
inputs. The lookup lane issues one lookup per cycle and stops one item earlier than
arrivals: it issues only while the output queue and the items in flight leave room for
three more. While the queue drains one item a cycle, a cascade therefore never takes the
room that arrivals need.

Bounds, while the output queue has space:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - figure
     - value
   * - cycles an arrival at the port waits for other work
     - at most 1
   * - arrivals taken in any 3 cycles in which arrivals wait
     - at least 2
   * - cycles other work at the head waits for arrivals
     - at most 2
   * - report queue (``RptDepth``)
     - 16 entries
   * - ``rpt_room_o`` high while the queue holds at most
     - 11 reports (``RptDepth - RptInFlight``)

The engine decides to deliver a report in the cycle it sees ``rpt_room_o``, and the
report reaches the report queue at most four cycles later (one cycle in the engine and
two in the egress credit scheduler, plus the queue's own write), so five places cover
every report in flight and a kept report is always taken (``a_kept_report_taken``).

Rates. The lane gives one operation a cycle. The eight links deliver at most one data
cell each per 16 cycles, so arrivals need at most half of the lane over any stretch
longer than one burst, and other work gets the rest. A control cell built by this
design carries at most one report per class (8), and the engine delivers them one a
cycle. At the guaranteed control share (one cell per 32 cycles over the eight links)
reports need at most a quarter of the lane, and at twice that share half, while data
cells then fill 14 of 16 slots (0.44 of the lane). A context has at most one timer and
one start queued, and due timers leave their queue one every other cycle. A burst of
report cells beside data at the full link rate can still outrun the lane. The queue
then fills to 11, the engine waits with the cell it is delivering, the control receive
queue holds the cells behind it, and a control cell that finds that queue full is
dropped and counted as a control overrun, which the credit loop recovers (credit note,
section Receive rates). Cells with more reports than this design builds, up to 14, are
taken the same way.

Fit with the cell writer. The writer takes one data cell a cycle in round robin over the
links, and its header stages, write stage and arrival queue hold 8 cells (reassembler
note, section Receive rate). A data cell that is checked in cycle ``t`` has at most 7
cells of other links ahead of it in the round robin and at most 8 cells in those stages,
so it is taken once at most 8 arrivals have left the port. The port takes 8 waiting
arrivals within 8 + 4 = 12 cycles whatever the other work does, and the writer sees a
cell a cycle after it is offered, so the cell leaves its link slot by ``t + 14``, inside
the 16 cycles that the two data slots give.

This needs output space for every arrival, which holds while ``out_ready_i`` is high in
every cycle. The reassembler's intake queue keeps it high (reassembler note, section
Intake queue). Let ``S`` be the output queue's count plus the operations in ``a1`` and
``a2`` and the lookup in flight, each of which gives at most one item. Arrivals and other
work are taken while ``S`` is at most 6 and the lane issues while it is at most 5. From
``S`` of 5 or less, ``S`` grows by at most two and the queue gives one item, because it
holds one whenever ``S`` is above 3. From ``S`` of 6 only the arrival lane adds an item,
one at most, and the queue gives one. So ``S`` never passes 6 and an arrival never waits
for output space, however long a cascade runs.

``reseq_full:flood`` (``make test TESTS=dv/unit/reseq_full``) offers arrivals as eight
links do, one cell from every link at once each 16 cycles, beside 8 full cells of 14
reports delivered one a cycle by an engine that obeys ``rpt_room_o``, and the burst of
112 due timers that their gaps start. An arrival waited at most 1 cycle, the last cell of
each burst was taken at most 11 cycles after it was ready (bound 12), ``rpt_room_o`` was
low for 82 cycles, no report was refused, and every report's gap was skipped.
``reseq_full:cascade`` releases a cascade of 48 stored cells beside eight such link
bursts with ``out_ready_i`` always high. No arrival waited and the last cell of each burst
was taken at most 8 cycles after it was ready (bound 12).

Every stored cell is released through the lookup lane, so under reordering the
sustained arrival rate depends on how many arrivals find stored cells behind them and on
the length of each cascade. A lane change costs the cycle after the cascade's last item
and one cycle to issue the next context's first lookup.

Reset and init
--------------

Reset clears the valid bits of the table and stash, both queues, the lookup lane and
the output queue. An init walk then writes every context with next expected 0, highest
seen ``2^14 - 1``, nothing stored and no timer, which takes ``NumContexts`` cycles.
``arr_ready_o``, ``flush_ready_o`` and ``rpt_ready_o`` are low until it ends. Pair
resync keeps the data cells of an unsynchronized pair away from the resequencer, and
moves each context of the pair to the peer's next send sequence through flushes of at
most one window each.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - an arrival and a release on one context in one cycle
     - the arrival is classified against the state after the release
   * - an arrival equal to the sequence being compared by the cascade
     - the cascade releases the arrival, which is not stored and not counted
   * - an arrival equal to next expected while the cascade issues that lookup
     - stored, and released by the lookup in the next cycle
   * - an arrival of a sequence number being skipped in the same cycle
     - the cascade compares with the arrival first, so it is released, not skipped
   * - an arrival of a number inside a run skipped in one step in the same cycle
     - classified after the move, so dropped as late
   * - an arrival taken after the cascade skipped its sequence number
     - dropped as late
   * - a flush while the context is cascading
     - the flush target extends the running cascade, stored cells are released on the
       way and missing ones skipped
   * - a timer expiring while the context is cascading
     - same as a flush to the timer's target
   * - a flush or timer of a context with nothing stored while another context cascades
     - next expected moves in the classify stage and the cascade is not delayed
   * - a report and an arrival taken in one cycle
     - the arrival is classified first, the report one cycle later at the earliest
   * - an arrival taken after a flush or report that still waits
     - they enter the arrival lane in the turn order of section Timing, so the arrival
       can be classified first

Counters
--------

``ev_o`` pulses once per event. A drop is counted in the cycle its arrival is
classified, and skipped numbers in the cycle after their gap item is taken.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - counts
   * - ``duplicate``
     - arrivals in the window whose key is already stored
   * - ``late``
     - arrivals behind next expected
   * - ``out_of_window``
     - arrivals too far ahead or behind
   * - ``stash_full``
     - arrivals dropped because their set and the stash were full, never within the
       bound of section Table and stash
   * - ``gap_skip``
     - skipped sequence numbers
   * - ``ahead_drop``, ``unsynced``
     - always 0

Every accepted arrival is released once or counted once in ``duplicate``, ``late``,
``out_of_window`` or ``stash_full``.

Assertions
----------

The RTL carries concurrent assertions for: stable inputs and output while waiting,
releases and skips strictly increasing per context, every arrival ending as exactly one
item, the stored count of the cascade context never negative and equal to the stores
less the table hits of its context, a pending skip outside the lookup lane only with
cells stored, a gap run of at most one window, table and stash occupancy equal to
inserts less removals, a key held in at most one way, one operation a cycle, an arrival
that waits with output space being taken in the next cycle, other work served whenever
no arrival is taken, and no overflow of the output queue, the timer queue or the start
queue. The top asserts that every kept report is taken.
