Credit loop
===========

A data cell leaves its VOQ only against credit granted by its destination. Three units
carry the loop. On the ingress side the request and credit unit (``chb_req_credit``)
keeps credit per VOQ, stamps departing cells and reports backlog. On the egress side the
egress credit scheduler (``chb_egress_credit``) grants against reported demand and free
egress buffer. The control-cell engine (``chb_ctrl_engine``) packs the messages of both
units into control cells per peer adapter and checks the messages it receives.

Every count that crosses the fabric is cumulative, so a message is absolute and
idempotent. A lost message is repaired by any later one, a duplicate or a reordered old
one changes nothing, and one grant message carries every grant issued since the last.
Credit, backlog and pacing count host packet bytes. The charge of a cell is the packet
bytes it carries, without in-cell headers or pad.

Counts and comparisons
----------------------

We say that a count ``a`` is ahead of ``b`` when ``(a - b) mod 2^n`` is not zero and
below ``2^(n-1)``, with ``n`` the width of the count. A count that is not ahead is equal
or behind. Sequence numbers compare the same way with ``n = 14``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - count
     - width
     - meaning
   * - ``credit_cum``
     - 32
     - per VOQ, packet bytes charged to departed cells plus credit bytes returned
   * - grant count
     - 16 on the wire
     - per VOQ, grants of ``GrantBytes`` (2,048) issued by the destination or applied
       at the source. The egress scheduler keeps 21 bits, so that grant bytes wrap with
       ``credit_cum``.
   * - ``report_seq``
     - 16
     - per VOQ, reports built (the first report after reset is 1)
   * - ``seq``
     - 14
     - per VOQ, sequence number of the next departure or flush

Messages
--------

A message is a ``ctrl_msg_t`` of 16 bytes. ``sender`` is the adapter that built it and
``cls`` the class of the VOQ or context it concerns. A report travels from the source of
a flow to its destination and concerns the VOQ ``{destination, cls}`` of the sender. A
grant travels from the destination to the source and concerns the VOQ
``{sender, cls}`` of the receiver.

.. list-table:: Report body (``report_body_t``), type 1
   :header-rows: 1
   :widths: 18 8 74

   * - field
     - bits
     - value when built
   * - ``backlog``
     - 24
     - uncredited backlog, ``max(B - C, 0)``, where ``B`` is the VOQ's queued packet
       bytes from its last VOQ update and ``C`` the credit kept after this report's
       return
   * - ``grant_cum``
     - 16
     - grant count applied at the source
   * - ``report_seq``
     - 16
     - this report's number
   * - ``credit_cum``
     - 32
     - ``credit_cum`` after this report's return
   * - ``next_seq``
     - 14
     - sequence number the VOQ's next departure or flush will take
   * - ``reserved``
     - 11
     - zero

.. list-table:: Grant body (``grant_body_t``), type 2
   :header-rows: 1
   :widths: 18 8 74

   * - field
     - bits
     - value when built
   * - ``grant_cum``
     - 16
     - grants issued to the context, low 16 bits
   * - ``sync``
     - 1
     - 1 when the message is sent by credit sync and no grant was issued to the context
       since its last grant message, else 0
   * - ``reserved``
     - 96
     - zero

Pair resync and class resync use two types. A resync request (type 3,
``resync_body_t``) is a hello, an offer or a commit, told apart by its step, with
``cls`` 0. A class commit is a commit with ``single`` set, and its ``cls`` names the
class. A resync answer (type 4, ``resync_answer_t``) carries the responder's counts for
one class. Keeping the answer a type of its own means that a stale answer is never read
as an offer.

.. list-table:: Resync request body (``resync_body_t``), type 3
   :header-rows: 1
   :widths: 18 8 74

   * - field
     - bits
     - value when built
   * - ``step``
     - 2
     - 1 hello, 2 offer, 3 commit (0 is malformed)
   * - ``fresh``
     - 1
     - hello: the sender's contexts for the receiver have not been synchronized since
       reset, else 0
   * - ``epoch``
     - 4
     - offer: the responder's epoch for the requester, commit: the epoch committed to,
       class commit: the requester's tag (1 to 15), hello: 0
   * - ``single``
     - 1
     - 1 for a class commit, else 0
   * - ``skip``
     - 1
     - hello: the sender's contexts for the receiver skipped a sequence number for a
       silent source since they were last synchronized, else 0
   * - ``reserved``
     - 104
     - zero

.. list-table:: Resync answer body (``resync_answer_t``), type 4
   :header-rows: 1
   :widths: 18 8 74

   * - field
     - bits
     - value when built
   * - ``epoch``
     - 4
     - the epoch served
   * - ``rx_next``
     - 14
     - next expected of the responder's context for the requester and ``cls``
   * - ``tx_next``
     - 14
     - ``seq`` of the responder's VOQ toward the requester
   * - ``grant_cum``
     - 21
     - grants issued by the responder to the requester's VOQ
   * - ``applied_cum``
     - 21
     - ``credit_cum / 2048`` of the responder's VOQ after it returned its credit, which
       is its applied grant count
   * - ``report_seq_kept``
     - 16
     - ``report_seq`` of the requester's last report kept by the responder
   * - ``report_seq``
     - 16
     - ``report_seq`` of the responder's last report to the requester
   * - ``single``
     - 1
     - 1 for the answer to a class commit, whose ``rx_next``, ``grant_cum`` and
       ``report_seq_kept`` are zero, else 0
   * - ``reserved``
     - 6
     - zero

Request and credit unit
-----------------------

Per VOQ the unit keeps the following state. All of it reads as zero after reset, through
valid bits in flops beside the RAMs.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - state
     - use
   * - credit
     - byte credit, 24 bits, never negative
   * - tokens
     - dequeue tokens issued to the spray scheduler and not yet departed, 0 to 7
   * - applied, ``credit_cum``, ``seq``, ``report_seq``
     - the counts above
   * - cells, backlog, head charge
     - copy of the last VOQ update
   * - last reported demand and report time
     - for the report triggers and the rate limit
   * - flags
     - report owed, refresh mark, in hold-off queue, flush owed, evaluation owed, tokens
       void, grant applied since the last report

Departure
~~~~~~~~~

A departure (``dep_valid_i``, ``dep_i``) subtracts its charge from credit, adds it to
``credit_cum`` and takes the next sequence number. ``stamp_o`` carries that sequence
number and ``credit_cum`` after the cell, exactly ``StampLatency`` (2) cycles after
``dep_valid_i``. A departure arriving with a flush owed for its VOQ takes one more
sequence number first, so the flush gap always comes before the cell.

A flush (``flush_valid_i``) marks a sequence number owed. The unit uses it up in a free
cycle, or at the next departure of the VOQ, whichever comes first. A departure and a
flush of one VOQ in the same cycle are taken in that order.

Back-to-back flushes leave one gap. A flush that finds a number still owed for its VOQ,
or one already used up by a flush with no departure since, uses up none. The unit keeps
a second bit per VOQ for the used-up case, set when the lane takes an owed number in a
free cycle and cleared by the next departure (or an adoption of pair resync). A
departure one lane stage ahead of the flush came before it, so it ends the earlier gap
and the flush takes a number of its own.

Grant
~~~~~

A grant for VOQ ``v`` with count ``g`` and applied count ``a`` is handled as follows,
in the order grants arrive.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - action
   * - ``g`` not ahead of ``a``
     - ignored, and counted as ``grant_stale`` unless ``sync`` is set
   * - ``g - a`` above ``grant_cap``, or credit would pass ``2^24 - 1``
     - rejected and counted as ``grant_over_cap``
   * - otherwise
     - applied: ``a = g``, credit grows by ``(g - a) * 2048``

A grant is applied whatever the backlog, also for a VOQ just flushed or with no demand.
A grant with ``sync`` set always leaves a report owed, so an acknowledgement lost on the
way back is sent again. ``grant_cap`` must be at least the ``source_cap`` of every
destination.

Report
~~~~~~

A report for VOQ ``v`` is built from the state at the time the engine reads it. The
credit kept is ``C = 0`` when credit is below the head charge and no token is out, and
``C = min(credit, B)`` otherwise. The rest of the credit is returned: it is added to
``credit_cum`` and leaves the unit in this report. Credit beyond the backlog is returned
because the destination holds a reservation for it. Credit too small for the head cell
is returned because the destination reserves in whole grants, and a source waiting on
such a residue while the destination waits on its reservation would hold the loop still.

A report is owed when, after a VOQ update, a grant or a flush, any of these holds:

* Demand, ``max(B - credit, 0)``, counted in whole grants (``demand / 2048``, rounded
  down), differs from the last reported demand counted the same way. Every move of a
  grant or more is reported, and so is a smaller move across a multiple of 2,048.
* Demand moved from zero to non-zero or back.
* A grant was applied since the last report.
* Credit exceeds the backlog.
* Credit is not zero and below the head charge.

A steady flow whose arrivals match its grants keeps its demand within a grant of the
last report, so the grant trigger is what keeps it reported. Each report acknowledges
the grants applied, and the destination's demand left never runs dry while the source
holds backlog.

The report is urgent when demand moves from zero to non-zero or back, compared with the
last report. An urgent report flags its destination pending at once. A normal report
flags it at once if the VOQ's last report is at least ``report_gap * 16`` cycles old.
Otherwise the VOQ waits in a 16-entry hold-off queue until that time has passed, and
flags its destination then. With the queue full the destination is flagged at once. A
departure alone raises no report, since the VOQ update of its dequeue follows.

The refresh sweep moves to the next destination below ``adapter_count`` every
``refresh`` cycles (0 turns it off). VOQs of that destination with a refresh mark get a
report owed and the destination is flagged at the normal level. A VOQ is marked when a
report is owed, when a departure or flush changes its ``next_seq``, and when a report
is built with demand above zero. The sweep clears the marks it takes. So a VOQ with
demand is reported every ``refresh * adapter_count`` cycles, and every other VOQ once
more after its last change.

When the engine reads a destination, every VOQ of it with a report owed is reported and
its flag is cleared.

Dequeue tokens
~~~~~~~~~~~~~~

The spray scheduler may take a cell only against a dequeue token of this unit. A token
stands for one queued cell together with credit for that cell's charge, so we never rely
on the timing of the decisions, dequeues and updates in flight between the two units.
Per VOQ the unit counts ``T``, the tokens issued and not yet departed, and issues token
``T + 1`` only while all of these hold:

* ``T + 1`` is at most ``DeqTokenMax`` (7) and at most the cells of the last VOQ update.
* Credit covers the first ``T + 1`` cells at their worst, which is
  ``min(B, h + T * 236)`` for a backlog ``B`` and a head charge ``h``.

Credit never goes negative because the credit kept covers the exact charges of the ``T``
head cells at all times. A departure subtracts the charge of the head cell and ends its
token. A report keeps ``min(credit, B)``, and ``B`` holds those cells. A grant only adds.
So the difference between the worst-case charge that a token held and the real charge is
settled at the departure, and the next token can use it.

Every op of the credit lane (departure, grant, flush, report and evaluation) ends by
issuing up to 2 tokens, which go out on ``elig_o`` 3 cycles after the op is taken. A VOQ
update that may allow a token marks the VOQ for an evaluation in a free cycle of the
lane. So does an op that issued 2 tokens and may owe more. While no VOQ is marked, the
VOQ of each update is evaluated in the cycle the lane takes the update, if no other op
takes that cycle. With ``DepLag`` 0 or 2, an update that is not a flush is also
evaluated in the cycle it arrives, if the lane has no other op for that cycle, so a cell
that finds credit held has its first token on ``elig_o`` 3 cycles after its update. With
``DepLag`` 2, stage 1 of that evaluation sees the update a cycle before the lane takes
it, but only while the VOQ has no token out. No departure of the VOQ can then be on its
way, so the update cannot show a cell gone whose token and charge are still held. The op
of the same VOQ right behind that evaluation sees the update at the lane's input, and
later ops see it in the lane, so every op after the evaluation counts its tokens against
the update it used.
``elig_o.tokens`` is the number added to the scheduler's count, never 0.
``credit_idle_o[v]`` is high while credit is above zero and the VOQ holds no cell.

The unit takes VOQ updates and flushes ``DepLag`` cycles after they arrive, so that the
update of a dequeue is taken in the cycle of its departure. The top sets ``DepLag`` to 2.
A flush arrives with its own update of zero cells. The unit then voids ``T`` of the
VOQ, since the scheduler drops the tokens it holds and the dequeues of the flush fence
never depart. From ``flush_valid_i`` until the void has been taken up by the lane,
``DepLag + 1`` cycles later, the unit issues no token for that VOQ, because such a token
would be counted against cells that are gone.

The scheduler and the VOQ manager must keep these port rules, which the unit asserts:

* A departure comes in the cycle of its dequeue's update, after ``DepLag``
  (``a_dep_meets_update``), and finds a token (``a_dep_has_token``).
* A flush comes with an update of its VOQ with zero cells (``a_flush_meets_update``).
* No departure of a VOQ is taken while its tokens are hushed (``a_dep_not_hushed``).

``a_credit_never_negative`` checks every departure against the credit it finds, and
``a_tokens_within_cells`` checks ``T`` against the cells after every op. Both are
concurrent assertions of the RTL and run in every simulation.

Departures come at most one every 2 cycles. Together with grants from the engine spaced
by at least one cycle this bounds the unit's grant queue to 4 entries.

Egress credit scheduler
-----------------------

Per context ``{source, class}`` the scheduler keeps the last kept report, the grants
issued (21 bits) and the release position: ``released``, a byte count comparable with
``credit_cum``, and ``done_next``, the sequence numbers released or skipped by the
resequencer. All of it reads as zero after reset.

The message lane takes one op a cycle in three stages. Stage 0 picks the op and reads
the report state (``chb_egress_credit``), stage 1 forwards the writes still in flight
and applies the op, and stage 2 writes the result back (``chb_egress_apply``).

Reports
~~~~~~~

A report for context ``c`` is dropped and counted as ``report_stale`` when its
``report_seq`` is not ahead of the last kept one. A report that is ahead but whose
``grant_cum`` is ahead of the grants issued, or whose ``credit_cum`` is ahead of the
grant bytes issued (``issued * 2048``), is counted as ``report_bad``. It is dropped
unless it catches up (below). Any other report is kept whole.

A report from a source at or above ``adapter_count`` is instead counted as
``report_bad`` and dropped, stale or not, and it is not passed on to the resequencer.
Such a source is never granted. Because the link receivers drop cells from it, its report
reaches the scheduler only when ``adapter_count`` is lowered while the report is on its
way. The context is left as it was, so the source's reports are kept again once
``adapter_count`` covers it.

A report catches up when all of these hold:

* ``grant_cum`` is ahead of issued by 1 to the catch-up limit, the smaller of
  ``ctrl.grant_cap`` and 16 (``CatchMax``), compared in 16 bits;
* ``credit_cum`` is not ahead of ``grant_cum * 2048``, compared in 27 bits;
* the source is below ``source_cap`` and ``adapter_count`` (the flag of the
  previous cycle).

Such a report is kept whole, issued moves up to ``grant_cum``, and the difference is
reserved as if that many grants had been issued at once. No grant message follows,
because the source already counts them. The case arises when a forged or corrupted grant
within the cap, ahead of the grants issued, is applied at the source (section Grant).
The source returns credit beyond its backlog as usual, so the extra reservation drains.
We catch up rather than resync the pair because a resync drops the pair's data cells
while it runs. A forged report that catches up moves issued to a count the source has
not applied. The source's next report then shows those grants unacknowledged, and credit
sync brings the count to the source, which returns the credit it does not need. The
destination compares with its own ``ctrl.grant_cap``, so every adapter must hold the
same value.

A catch-up reserves its whole step at once and holds back every other grant until the
buffer covers it, so its step has a limit of its own. ``ctrl.grant_cap`` may be raised to
cover a whole round trip of grants (about 160), and a forged report that far ahead would
otherwise reserve 160 grants in one cycle.

A report further ahead than the catch-up limit cannot be caught up. It stays bad and
changes no count of the context, and it starts a class resync of its context, counted as
``far_resync`` (section Class resync). It also sets the backlog of the kept report to
zero, so the context is granted nothing until a report is kept again, which is after the
adoption. The case arises when several forged grants
together put the source more than the cap ahead. The class resync clears the credit
held at the source for this class, and the adoption of its answer sets issued and the
release position to the source's applied count, so the flow returns without software.
It touches no other class of the pair, and neither direction of the pair leaves
synchronization. The trigger leaves the scheduler two cycles after the report
(``far_valid_o``, ``far_src_o``, ``far_cls_o``).

Grant check on arrival
~~~~~~~~~~~~~~~~~~~~~~

Buffer reserved for one flow is never used by another. Cells spent from a forged grant
were never reserved, so the grant check drops them on arrival, before the reassembler's
cell writer gives them buffer or a cell handle. It keeps its own copy of issued per
context (a RAM of 2,048 x 21 bits, written by the message lane in stage 2, so it trails
by a cycle). The check is made while a cell is still being received, so it never holds
a cell in its receive slot.

* Link receive registers the context, ``credit_cum`` and a 2-bit tag of every data cell
  that takes a receive slot, and raises ``check_valid_o`` one cycle after the first beat.
* Each cycle the check picks one link with a header waiting, round robin, and reads
  issued for the context. A link has at most one header waiting, so the pick comes
  within 8 cycles.
* One cycle later the read is registered, and in the next cycle the verdict goes back
  to the link with the tag. The cell is within its grants when
  ``issued * 2048 - credit_cum`` is not negative in 32 bits. A context the message lane
  has never written counts as issued 0.
* The link stores a failing verdict with the cell in its slot. A cell cut short before
  its verdict came back has a new tag, so its verdict is ignored.
* At the head of the receive slots, after the drop of cells from unsynchronized pairs,
  a cell with a passing verdict is offered to the writer. One cell with a failing
  verdict a cycle is taken from its slot, round robin, and counted as ``grant_drop``,
  and its sequence number becomes a gap at the resequencer.

The verdict is back at most 11 cycles after the first beat, 5 cycles before the cell
completes, and the link asserts that no cell completes without it. A grant is issued a
whole credit loop before its cells arrive, so the trailing copy never drops a cell of a
real grant. A cell sent on a forged grant that meets its own catch-up may pass or be
dropped, and either is counted.
``release_bad`` stays as the release lane's own check and now counts only cells that
passed the check before a pair resync moved their context.

From the kept report the scheduler derives three things.

* Demand left is ``backlog - (issued - grant_cum) * 2048``, the report's backlog less
  the grants in flight.
* The context is unacknowledged while issued differs from ``grant_cum``.
* The context is held while the report shows no backlog and grants of the context are
  still reserved.

Grants
~~~~~~

A grant is issued to context ``c`` of source ``s`` when all of these hold.

* Demand left is above zero.
* The outstanding grants of ``s``, summed over its classes, are below ``source_cap``.
* ``free_granules_i`` is at least ``66 * (R + 1)``, where ``R`` is the outstanding
  grants of every context.
* ``free_granules_i`` less ``low_water`` is at least ``66 * (R + 1)``, or ``c`` is the
  focus and its grant bytes are short of the focus limit (below), or no packet is open
  and ``R`` is 0.
* The pacing bucket is not negative.
* ``s`` is below ``adapter_count``.

One grant uses at most 66 granules of 128 bytes (8,448 bytes of buffer). Whole packets
take at most one granule per 32 packet bytes, since every piece of a cell starts on a
granule boundary and the worst case is a 64-byte packet split over two cells. The two
packets cut by the ends of a grant's byte range add one granule each.

Strict classes (``class_strict``) go first, the highest class number first. The other
classes share grants by deficit round robin, where a class keeps its turn for
``class_weight`` grants (0 counts as 1) while it has candidates. Inside a class sources
are served round robin, starting after the source granted last. The pacing bucket counts
in 1/64 byte. Each cycle it gains the sum of ``port_rate`` over ports whose
``pause_i`` is low, up to one grant (131,072), and each grant takes 131,072 from it.
That sum is built over three registers, so a pause or a new rate reaches the bucket three
cycles later. At
400 Gb/s that is one grant every 23 cycles. The scheduler has one grant in flight at a
time and issues at most one every 6 cycles. At the reset values the 16 port rates sum to
6.4 Tb/s, which refills the bucket in under 2 cycles, so pacing never holds a grant back
and grants are held only by free buffer. Pacing acts once software programs rates that
sum to the host rate.

Low-buffer watermark
~~~~~~~~~~~~~~~~~~~~

Many contexts can each hold part of a long packet, and a buffer full of such packets
would stop granting while no packet can complete. Below the watermark the scheduler
therefore grants only to the focus, the context of the oldest open packet, and only until
that packet's last cell is covered.

The reassembler reports every packet that opens (``open_valid_i``, ``open_i`` with
``open`` set), with the ``credit_cum`` of the cell it opened in and its bytes still to
come, and every open packet that completes or is discarded (``open`` clear). A packet
that completes and a new one that opens in the same cell give one report with ``open``
set. The focus limit of a packet is ``credit_cum + remaining + 236``, so the grants go
up to the packet's end plus one cell payload, rounded up to whole grants. The extra cell
payload lets the packed cell that holds the packet's end and the next packet's start
leave the source. The focus takes a grant while ``issued * 2048`` is behind the limit.
Below the watermark the scheduler asks for the focus directly, whatever the class order,
and the focus's grants leave the DWRR deficits unchanged. They are counted in
``focus_grant``.

Contexts wait for the focus in an age queue. A context joins it when it opens a packet
while it is not in the queue. At the head it is the focus while its packet is open. It
leaves the head when it has no open packet or when its open packet changes, and in the
second case it joins again at the tail. A context whose packet completes and that opens
another before it reaches the head keeps its place, so the focus is the oldest open
packet or a later packet of the same context. With no open packet there is no focus.
The watermark is then left aside while no grant is reserved, so below it such grants go
out one at a time until a packet opens. A watermark above what the idle buffer can reach
therefore slows the grants but never stops them.

The watermark must cover the worst-case buffer of the focus's grants. The remaining
bytes of a packet and one cell payload are at most ``9216 + 236`` bytes, which is 5
grants, so ``low_water`` resets to ``5 * 66`` = 330 granules. A grant to any context
keeps that much free beyond every reservation, so the focus always finds its grants
covered, and the buffer reserved for a grant only shrinks as its cells arrive. The one
grant made with nothing open and nothing reserved is the exception. The buffer then holds
whole packets alone, which leave for the host and free the focus's grants. A smaller
``low_water`` loses this guarantee, and 0 turns the watermark off. The free count is
compared one cycle late, which only counts cells written in that cycle twice.

The class is chosen from the candidates of the previous cycle and the source from those
of the current one. A class that gains its first candidate is therefore seen a cycle
later, and a class whose last candidate has just gone costs a cycle with no grant.

A new grant flags its source urgent to the engine. When the engine reads a source,
every context of it with a new grant or a sync flag gets one grant message.

Release
~~~~~~~

The outstanding grants of a context are ``issued - floor(released / 2048)``. They never
go negative, and every issued grant is outstanding from the cycle it is issued.

The resequencer sends one ``done_i`` per released sequence number and one per run of
skipped numbers, in sequence order per context. A release advances ``done_next`` by one,
and a skip by the length of its run, which its ``credit_cum`` field carries less one. One
that is not skipped carries the cell's ``credit_cum``.
If that is ahead of ``released`` and within the grant bytes issued it becomes
``released``. If it is beyond the grant bytes issued nothing is released and
``release_bad`` is counted. A skipped run releases nothing itself, since the next cell's
count covers it.

Returned credit reaches the scheduler only in reports. Once ``done_next`` has reached
the ``next_seq`` of the last kept report, every cell charged in that report has been
released or skipped, so the report's ``credit_cum`` may be released as well. This is
checked at every done and after every kept report. A report never releases bytes of
cells still in flight.

Credit sync
~~~~~~~~~~~

Every ``sync_interval`` cycles (0 turns it off) a sweep visits the sources below
``adapter_count``, one a cycle. Each context that is unacknowledged or held gets a sync
flag, and its source is flagged pending at the normal level. The grant message that
follows carries the current count, with ``sync`` set unless a grant was issued to the
context since its last grant message.
At the source a sync grant owes a report, which acknowledges the count and carries any
returned credit.

Control-cell engine
-------------------

Transmit
~~~~~~~~

The engine keeps pending destinations, not messages. An urgent pend from either unit
puts the destination in a queue ordered by arrival, once. A normal pend sets a flag.

The engine builds one cell at a time. It serves the head of the urgent queue once that
has waited ``hold`` cycles, its destination's spacing is over and a plane live to it
(``spray_mask_i & reach_i[d]``) has a free cell buffer. While the head is not ripe it
serves normal destinations round robin whose spacing is over, but only when at least
three live cell buffers are free, so that an urgent cell always finds one. A ripe head
with no live plane is moved to the normal level. A build reads every message owed to its
destination at either level, so it clears the destination's normal flag as well.

The start of a build sees the plane masks one cycle late. Its liveness tests (the live
planes of the urgent head and of each normal destination, and the count of free live
buffers) read ``spray_mask_i`` and ``reach_i`` as registered in the cycle before, while
the placement of a cell reads their current values. A plane that comes up is thus used
for a start one cycle later, and a build that starts in the cycle after the last plane
to its destination went down is dropped at placement (below).

Messages coalesce per destination. When the first cell of a build is placed, its
destination starts a spacing of ``spacing * 16`` cycles, during which no further build
for it starts. Messages pended meanwhile wait and go together in the next cell, and
because counts are cumulative a grant or report that is superseded meanwhile costs no
slot. A destination quiet for longer than the spacing is served after ``hold`` alone.
The destinations in their spacing wait in a queue of 16 in order of expiry. With that
queue full a destination is served without spacing, which costs only slots. A spacing
of 0 turns it off. At the reset value (352 cycles) a destination receives at most one
cell, or two for more than 14 messages, per 352 cycles. In the four-adapter runs every
adapter has four destinations, itself included, so control takes at most 4 cells per
352 cycles of the 176 slots its links give in that time, which is 2.3 %, under 1 slot
in 32 with room for the uneven spread of the cells over the links. An urgent head in its spacing also holds back the urgent destinations behind
it, and the budget below counts that wait.

To build a cell the engine reads the request and credit unit for reports to ``d`` and
the egress scheduler for grants to ``d`` at the same time. Each answers with a stream of
messages on its ``*_msg_valid`` port, one a cycle at most and not necessarily
back to back, and marks the last. An empty read is answered with one message of type 0
marked last. At most one read per unit is open. With no messages no cell is sent. Up to
14 messages go in one cell, and a 15th or 16th message goes in a second cell at once.

A cell goes to a plane whose buffer is free, which is live to the destination and
whose link owes control its next slot (``tx_owed_i``), so it leaves in the next owed
control slot of any such plane. Among those it takes the next plane after the one used
last. When no such link is owed, it takes the next free live plane in the same order. The rotation of each adapter is offset by its adapter number
(modulo the planes), so that adapters reset together do not send to one destination on
the same plane in step. Link transmit then sends it within the control share. If every
plane to the destination is down when the cell is to be placed, the cell is dropped,
and the refresh and credit sync send its counts again.

Receive
~~~~~~~

Control cells of all links go into one control receive queue of ``CtrlRxDepth`` cells
(one per link, 8 in the full build). In every cycle in which a link receiver presents a
control cell, the queue takes one cell, choosing the links round robin, so a cell leaves
its link within 8 cycles and a link's control slots never fill behind the engine. A
cell that finds the queue full is dropped whole and counted as a control overrun
(counter 43). Its messages are recovered like lost control cells, by refresh and credit
sync. The queue keeps the source, the message count and the 14 message slots of each
cell.

The engine takes the head of the queue once the last message of the cell before it has
been delivered, or at once when it is idle. It checks every message slot below
``msg_count`` in one cycle. A message is malformed,
dropped and counted in ``msg_malformed`` when:

* Its type is not report, grant, resync request or resync answer, or a resync request
  has step 0, a class other than 0, or the fresh flag set outside a hello.
* ``cls`` is not below ``NumClasses``.
* ``sender`` differs from the cell's source or is not below ``NumAdapters``.
* A reserved bit of its body is set.
* A report's ``backlog`` exceeds ``IngressCells * 236``.

A cell with ``msg_count`` 0 or above 14 is dropped and counted as one malformed message.
Slots at or above ``msg_count`` are not read.

The good messages are delivered one a cycle: grants to the request and credit unit,
reports to the egress scheduler and resync messages to pair resync. A grant or report of
a pair in resync is dropped there. Two grants are never delivered in adjacent cycles, so
that the request and credit unit's grant queue stays within 4 entries. Grants and reports
of one cell reach different units, and they are delivered in this order:

* A resync message goes only when it is the first good message left, so nothing passes
  it and it passes nothing.
* Otherwise the first grant before any resync message goes, when the previous cycle
  delivered no grant.
* Otherwise the first report before any resync message goes.

Grants keep their slot order among themselves, and so do reports. A report is delivered
only while the resequencer's ``rpt_room_o`` is high, which says that its report queue
has room for the report and every report already in flight (resequencer note, section
Timing). While it is low, the cell's grants and resync messages still go and its reports
wait. The next cell is taken from the queue in the cycle its last good message is
delivered and is checked in the cycle after. A cell of ``n`` messages of which ``g`` are
grants therefore takes 1 + max(``n``, 2 ``g`` - 1) cycles while ``rpt_room_o`` stays
high. The unit test ``ctrl_engine:report_room`` holds the room low for 16 cycles of every
32 and checks that no report is delivered unless the room was high in the cycle before,
and that every good message is still delivered.

Receive rates
~~~~~~~~~~~~~

The guaranteed control share is one cell slot in 16 (``ctrl_share`` at its reset value),
which is one cell per 256 cycles on each link and one per 32 cycles over eight links. A
cell built by a transmitter of this design holds at most one grant per class, so a full
cell has at most 8 grants and 6 other messages, and it takes at most 16 cycles. The
engine therefore takes full 14-message cells at twice the guaranteed share of all eight
links. A burst of one full cell on every link at once fills the queue, which holds it
whole even when the engine has just started another cell.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - figure
     - value
   * - control receive queue
     - ``CtrlRxDepth`` cells (8)
   * - cells taken from the links
     - 1 a cycle
   * - longest stay of a checked control cell at its link
     - 8 cycles
   * - full cell of 8 grants and 6 reports
     - 16 cycles
   * - full cell of 7 grants or fewer
     - 15 cycles
   * - control cells from all links taken without overrun
     - 1 per 16 cycles, after a burst of 8

These rates hold while the resequencer has room for reports. It takes reports in turns
with arrivals, so beside data at the full link rate a burst of report cells is delivered
at the rate the resequencer's lane leaves for its other work (at least one cycle in
three, shared with due timers, cascade starts and flushes), and the cells behind it wait
in the queue. Control beyond these rates, for example when data stops on every link and
control takes the idle slots, fills the queue, and the cells that find it full are
counted as control overruns. The unit test ``ctrl_engine:flood`` sends full cells from
every link at once, first at twice the guaranteed share (no overrun allowed) and then in
every slot, and checks that every cell is delivered whole or dropped whole, with the
dropped cells equal to the overrun count.

Pair resync
-----------

Pair resync (``chb_ctrl_resync``) follows the handshake that the credit message model
checked (Protocol models, section Pair resync handshake). The requester may have lost
all its state, so the responder chooses the epoch. Per peer the unit keeps the
requester phase (synced, quiet, hello, commit), the fresh flag, the committed epoch, the
answers taken and finished per class, and on the responder side the offer epoch and
whether it is still open. All of it is in flops and reset.

A pair is synchronized when its requester phase is synced. Only then does the engine
read reports and grants for it, deliver its reports and grants (others are counted in
``resync_ignored``), and pass its data cells to the reassembler (others are dropped
before they take buffer and counted as ``unsynced``).

The drop and ``STATUS.pairs_synced`` are in a small unit of their own,
``chb_resync_gate``, between link receive and the grant check. The unit also gives the
silent-source sweep the sender of each message that the engine delivers.

Requester:

#. After reset every peer is in the quiet phase. When the quiet timer
   (``RESYNC.quiet``) expires, each peer below ``adapter_count`` gets a hello with the
   fresh flag. A silent source also enters the quiet phase (below).
#. An offer in the hello phase is taken, whatever its epoch, and the peer enters the
   commit phase. Its commit is sent once it holds an answer slot (below).
#. An answer for the committed epoch from a peer that holds a slot is taken once per
   class and queued for adoption.
   Adoption of class ``c`` sets, in this order:

   * in the request and credit unit, applied to ``grant_cum``, credit to 0,
     ``credit_cum`` to ``grant_cum * 2048``, ``seq`` to ``rx_next`` and ``report_seq``
     to ``report_seq_kept``, with a report owed;
   * in the egress credit scheduler, ``released`` to ``applied_cum * 2048``, then
     issued to ``applied_cum`` and the kept report to no backlog, ``grant_cum``
     acknowledged, ``report_seq`` and ``next_seq`` of the answer, with a sync grant
     owed so that the peer reports;
   * the resequencer context, moved forward to ``tx_next`` by flushes of at most one
     window each. A context that was synchronized before is never past ``tx_next``,
     because a serve asked for it takes a sequence number (below). Should a fault put it past, it
     stays.

#. The pair is synchronized once every class has finished. Each retry period
   (``RESYNC.quiet``) a peer in the hello or commit phase that sent nothing during the
   whole last period, and has no adoption under way, starts again with a hello. A peer
   whose commit waits for a slot is left alone.

Answers wait for adoption in a queue of ``2 * NumClasses`` entries, and two answer slots
bound what can arrive. A peer waiting to commit takes a free slot, lowest adapter number
first, when the queue has room for the answers already queued, the classes not yet
answered of every held slot and ``NumClasses`` more. It keeps the slot until it leaves
the commit phase. So an answer for the committed epoch always finds room, however many
peers answer at once, and ``resync_ignored`` counts only messages that are not expected
in the pair's state. Class resync answers (below) have a queue of two entries of their
own. That is enough because a class resync ends before its adoption only at a silent
source, whose job starts with no answer queued. Pair answers are adopted first, and the
adoptions run one at a time, which sets the pace. In ``resync_pnr:many_255``
(``make test TESTS=dv/unit/resync_pnr``), whose model answers each credit unit
operation two cycles after taking it, 255 peers were synchronized about 152,000 cycles
after the quiet time.

Responder:

* A hello opens a new epoch unless the last one is still open, and an offer with the
  open epoch is sent. During its own resync with the same peer an adapter answers a
  hello only if it is not fresh and the peer is, or both are alike and its adapter
  number is higher.
* A commit for the open epoch is served once, and the epoch is closed. A commit for the
  closed epoch is answered again from the current state, without serving. Any other
  commit is ignored.
* Serving class ``c``: the egress credit scheduler keeps a report of no backlog with
  every grant acknowledged and ``credit_cum`` at the grants issued, so the pair's
  reservation is released once the context reaches the kept report's ``next_seq``. The
  context is flushed to that ``next_seq``, and the answer waits until it is reached.
  The request and credit unit returns all credit (``credit_cum`` grows by it). After a
  hello with ``skip`` it also takes one sequence number of the VOQ, which the requester's
  context has already skipped. Then the answer
  takes ``rx_next`` from the release position and the other fields from the two units.
* A responder that was in its own resync with the requester counts as synchronized once
  it has served.
* A class commit (below) is served only while the requester is synchronized.

Credit is cleared only while no dequeue token of the VOQ is out, because a token's cell
still departs. An operation that finds tokens out leaves the state alone and is tried
again 16 cycles later. One adoption or serve runs at a time, in the job engine
(``chb_ctrl_resync_job``), while the per-peer handshake stays in ``chb_ctrl_resync``. The
answers of a serve are kept until the engine has read them toward the requester.

A serve moves the context only up to the last report. Cells of the requester above it
were either lost or are stored behind a gap, whose timer skips it within twice
``RSQ.gap_timeout``. The quiet time must cover that, or a new cell of the requester could
meet an old stored cell with its sequence number.

Class resync
~~~~~~~~~~~~

A class resync brings the counts of one flow, from a source to this adapter in one
class, back into agreement while the pair stays synchronized. It is started by a report
too far ahead of the grants issued (section Reports). Only the destination's egress side
of that context and the source's VOQ toward the destination change. The reverse flow of
the class and every other class are left alone.

Requester (the destination):

#. A report too far ahead of a synchronized source starts a class resync when none
   runs. It takes the next tag (1 to 15, in rotation) and sends a class commit with the
   class and tag. A report that finds a class resync running starts nothing, and a
   later report of its flow tries again once the running one has finished.
#. From the start until the adoption has finished, data cells of the source in that
   class are dropped before they take buffer and counted as ``unsynced``. Reports and
   grants are still taken, so a report of the flow stays bad until the adoption.
#. Each retry period (``RESYNC.quiet``) in which nothing was sent and no answer taken,
   the class commit is sent again.
#. An answer with ``single`` set, for the running class, tag and peer, is taken once
   and queued for adoption. The adoption sets ``released`` to ``applied_cum * 2048``,
   then issued to ``applied_cum``, the kept report to no backlog with ``grant_cum``
   acknowledged, ``report_seq`` and ``next_seq`` of the answer, with a sync grant owed.
   The resequencer context moves to ``tx_next`` by flushes of at most one window each,
   and stays when it is already at or past it. The own VOQ toward the source is not
   touched.
#. A pair resync of the source, started by a silent source or a reset, ends the class
   resync, since it covers every class.

Responder (the source): a class commit from a synchronized peer is kept in a one-entry
slot and served once, after any waiting pair serve. The slot holds the commit until the
job engine starts its serve, so a second commit can wait there while the first is
served. The serve returns all credit of the VOQ toward the requester in that class
(``credit_cum`` grows by it), retried every 16 cycles while dequeue tokens are out, and
answers with the VOQ's ``seq`` (``tx_next``), ``credit_cum / 2048`` (``applied_cum``)
and ``report_seq``. Only a class commit from another peer that finds the slot taken is
ignored and counted as ``resync_ignored``, and its requester sends it again. One from the
same peer takes the place of the commit waiting. A repeat of the last class commit
served, with the same peer, class and tag, is answered again from the current state
without a second serve, so a duplicate cannot return credit that the destination has
granted since. An answer with an old tag, or one that comes after the adoption, is
ignored.

After the serve the source holds no credit for the class, so every cell it sent is at or
behind ``tx_next``. Cells still in flight are dropped at the destination while the class
resync runs, or as late once the context has moved, so only the resynced flow loses
cells. The destination grants the context nothing from the far report on (section
Reports). Every grant it issued before counts below the applied count that the far
report showed, so one that reaches the source after its serve is ignored as stale. A
grant issued after the report could count beyond the source's applied count at the
serve, and the source would hold credit that the adoption neither issues nor reserves.

Two limits of the adoption are known and not yet fixed:

* The adoption sets issued to the source's applied count even when that is behind.
  When the far report was forged rather than the grants, grants still in flight to the
  source are applied there after the adoption with no reservation behind them. Their
  cells are dropped by the grant check and counted as ``grant_drop`` until the next
  report of the flow is caught up. Keeping issued when it is ahead would avoid this.
* The release position is set without a release, so the grants that the context had
  reserved before the adoption stay counted against its source's cap and the free
  buffer. The same holds for the adoption of a pair resync whose requester was
  synchronized before (a silent source). Each adoption leaks the grants that were
  reserved for the context at that time.

Silent source: ``SILENT.time`` paces a sweep. A source unheard for two whole periods
while ``src_busy_o`` shows grants of it reserved or a packet of it open has the egress
side of each class served as above, with the context flushed up to the kept report's
``next_seq`` and by at least one sequence number. It is then put in the quiet phase as a
requester that is not fresh, and its hellos carry ``skip`` until the pair is
synchronized. Its quiet phase ends ``RESYNC.quiet + 1`` cycles after the last source
was found silent, timed by one counter for every such peer, and the first hello is owed
then. The engine reads no grant for a pair out of synchronization, so the hello leaves
at least ``RESYNC.quiet`` after the last grant to the source, and every grant still in
flight reaches the source before its serve. Otherwise the answer would carry an applied count behind such a grant, the
adoption would set issued to it, and the cells the grant paid for would be dropped by
the grant check. Its open packets are discarded by the gap. The source's serve of a commit
that followed a hello with ``skip`` takes the next sequence number of each class, so
after the adoption every context is at the number the source sends next, and its first
cell is taken. Other serves take none.

.. list-table:: Resync operations on the credit units
   :header-rows: 1
   :widths: 26 74

   * - port
     - use
   * - ``rsy_op_*`` of ``chb_req_credit``
     - read, serve, serve taking one sequence number (``RsyServeSkip``, a pair serve after
       a hello with ``skip``) or adopt one VOQ in the credit lane, lowest priority after
       report reads. The result two cycles after the op is taken gives ``busy`` and the
       VOQ's ``seq``, ``credit_cum`` and ``report_seq`` after the op.
   * - ``rsy_op_*`` of ``chb_egress_credit``
     - read, serve or adopt one context in the message lane, after reports. The result
       gives the grants issued and the kept report's ``report_seq`` and ``next_seq``.
   * - ``rsy_rel_*`` of ``chb_egress_credit``
     - probe the release position, or set ``released`` without a release, in the
       release lane after done pulses. The result gives ``done_next``.

Configuration and counters
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - field
     - meaning
   * - ``ctrl.hold``
     - cycles an urgent destination waits before its cell is built
   * - ``ctrl.refresh``
     - cycles between refresh sweep steps, 0 off
   * - ``ctrl.report_gap``
     - least time between normal reports of a VOQ, in units of 16 cycles
   * - ``ctrl.spacing``
     - least time between control cells to one destination, in units of 16 cycles, 0 off
   * - ``ctrl.grant_cap``
     - largest grant step a source applies
   * - ``ecs.class_strict``, ``ecs.class_weight``
     - strict classes, and grants per turn of the other classes
   * - ``ecs.port_rate``
     - egress rate per port in 1/64 byte per cycle
   * - ``ecs.source_cap``
     - outstanding grants per source
   * - ``ecs.sync_interval``
     - cycles between credit sync sweeps, 0 off
   * - ``ecs.low_water``
     - low-buffer watermark in granules, 0 off
   * - ``ctrl.resync_quiet``
     - quiet time and retry period of pair resync (cycles)
   * - ``ctrl.silent_time``
     - silent source period (cycles), 0 off

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - ``ctrl_ev_t`` field
     - increment
   * - ``msg_malformed``
     - malformed messages in a checked cell (up to 14 a cycle)
   * - ``grant_stale``
     - grant not ahead of the applied count, sync grants excluded
   * - ``grant_over_cap``
     - grant rejected for its step or for credit overflow
   * - ``report_stale``
     - report not newer than the last kept one
   * - ``report_bad``
     - report acknowledging grants or bytes never issued, also one that catches up, and
       report from a source at or above ``adapter_count``
   * - ``release_bad``
     - data cell ``credit_cum`` beyond the grant bytes issued, at its release
   * - ``grant_drop``
     - data cell ``credit_cum`` beyond the grant bytes issued, dropped on arrival
   * - ``far_resync``
     - class resync started by a report ahead of issued by more than the catch-up limit
   * - ``focus_grant``
     - grant issued below the low-buffer watermark
   * - ``resync_served``
     - resync serve of one class finished, class commits included
   * - ``resync_adopted``
     - resync adoption of one class finished
   * - ``resync_ignored``
     - resync message not expected in the pair's state, or report or grant of a pair in
       resync
   * - ``silent_source``
     - source found silent

Loss and errors
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - recovery
   * - report lost
     - the next report of the VOQ, a refresh, or the report a sync grant asks for
   * - grant lost
     - the next grant message of the context, or credit sync
   * - message duplicated or reordered
     - older counts are ignored and counted as stale
   * - grant beyond demand, grant for a flushed VOQ
     - applied, and the credit returned in the next report
   * - forged grant past the cap, forged or inconsistent report
     - dropped and counted
   * - forged grant within the cap, ahead of the grants issued
     - applied at the source, then the destination catches up with the next report and
       reserves the grants it never issued, counted as ``report_bad``. Cells sent on the
       forged credit before the catch-up are dropped on arrival and counted
       (``grant_drop``)
   * - several forged grants, together further ahead than the catch-up limit
     - the report is bad and cannot be caught up, so the destination starts a class
       resync of the context, counted (``far_resync``), after which both ends hold the
       source's applied count and no credit for that class, and the other classes and
       the reverse flow are untouched
   * - data cell lost
     - the next cell's ``credit_cum`` releases its bytes, and for a flow's last cell the
       report with a larger ``next_seq`` does, once the resequencer has skipped it
   * - peer adapter reset
     - pair resync, with the cells and messages in flight lost and counted
   * - source silent while it holds reservations or an open packet
     - its open packets discarded by a gap, its reservations released, pair resync

Every kept report leaves the scheduler on ``kept_valid_o`` and ``kept_o`` (context and
``next_seq``) two cycles after it was delivered, and the top passes it to the
resequencer, where a ``next_seq`` ahead of every cell seen starts the gap timeout. A
flow's lost last cell is therefore skipped within the timeout of the first report that
shows it, and the report's ``credit_cum`` then releases its reservation. Stale and bad
reports are not passed on.

The resequencer takes no report during its init walk after reset. None is kept then,
because the link receivers store no cell until the init walks of the resequencer, the
reassembler and the VOQ manager have ended, and pair resync and the silent source sweep
act only on received messages or on reservations and open packets, of which there are
none after reset. After it, the engine delivers a report only while the resequencer has
room for it and every report in flight. The top asserts that every kept report is taken
(``a_kept_report_taken``).

Loop budget
-----------

The round trip of the loop runs from a grant decision at the destination to the release
of the reservation of the last cell that the grant paid for. The outstanding grants of a
source must cover it, or the source waits for credit while it holds backlog. The stages,
worst case, in cycles of 575 MHz, are in the table. The planes of the system runs are 50
cycles without skew and spread from 0 to 1,150 cycles (2 us) with skew. A control cell
and the last cell of a grant may each take the slowest plane.

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - stage
     - no skew
     - 2 us skew
   * - grant decision to the urgent pend at the engine
     - 3
     - 3
   * - control hold: spacing of the destination (``hold`` runs beside it)
     - 352
     - 352
   * - builds of the other destinations queued ahead (three in the four-adapter runs)
     - 60
     - 60
   * - cell build
     - 20
     - 20
   * - wait for a control slot (next owed slot of any live plane)
     - 16
     - 16
   * - control cell on the link
     - 16
     - 16
   * - control plane delay
     - 50
     - 1,150
   * - link receive, control intake and grant delivery
     - 20
     - 20
   * - grant applied and dequeue tokens issued
     - 6
     - 6
   * - spray decision, cell read and link FIFO
     - 60
     - 60
   * - the grant's 2,048 bytes leaving at 400 Gb/s (87 bytes a cycle)
     - 24
     - 24
   * - data cell on the link
     - 16
     - 16
   * - data plane delay
     - 50
     - 1,150
   * - link receive, cell writer, resequencer release and reservation release
     - 14
     - 14
   * - round trip
     - 707
     - 2,907

A single flow at 400 Gb/s needs ``2907 * 87 / 2048``, about 124 grants outstanding at
2 us skew, and 31 without skew. With a quarter to spare that is 155, and
``ecs.source_cap`` resets to 160, which covers a round trip of 3,766 cycles at 400 Gb/s.
``ctrl.grant_cap`` also resets to 160, because a source must apply any step a
destination can have outstanding. Both fields are 8 bits wide and hold up to 255, the
grant count on the wire is 16 bits and the per-source reservation count of the egress
credit scheduler is 9 bits (up to 511, a cap plus one catch-up step), so no width and no
message format changes. At the cap a source's grants reserve at most
``160 * 66 = 10,560`` granules. The free-buffer check bounds the sum over sources.

The spacing is the largest stage after the planes. It trades round trip for control
slots. A smaller spacing shortens the loop, and near the reset value every 16 cycles
less gives control about 0.1 % more of the slots in the four-adapter runs.

The system runs print the measured round trip beside the budget
(``RESULT loop``, ``dv/sys``). The measured figure is the mean over the window, by
Little's law from the outstanding grants and the grant rate of each destination, so it
lies below the worst case of the table.

.. list-table::
   :header-rows: 1
   :widths: 30 24 16 30

   * - run
     - mean round trip by destination
     - budget
     - measured by
   * - ``a2a_237``, no skew
     - 660 to 695
     - 707
     - ``sys:a2a_237`` in Verilator
   * - ``a2a_64``, no skew
     - 687 to 701
     - 707
     - ``sys:a2a_64``, the same way
   * - ``a2a_skew_237``, 2 us skew
     - 2,087 to 2,494
     - 2,907
     - ``sys:a2a_skew_237``, the same way
   * - ``a2a_skew_64``, 2 us skew
     - 2,149 to 2,466
     - 2,907
     - ``sys:a2a_skew_64``, the same way
   * - ``single``, no skew, one flow
     - 696
     - 707
     - ``sys:single``, the same way
   * - ``single_skew``, 2 us skew, one flow
     - 2,250
     - 2,907
     - ``sys:single_skew``, the same way
   * - ``load90``, no skew, 8 classes
     - 747 to 836
     - 707
     - ``sys_ci:load90`` run alone in the event-driven simulator

The budget is that of one flow at 400 Gb/s. In ``load90`` 32 flows share each
destination at about 11 Gb/s each, so a flow takes far longer to spend a grant of
2,048 bytes and the mean lies above the budget, while each flow needs only a few grants.
No run put a source at its cap. The most outstanding at one source was 43 grants in the
all-to-all runs and 118 in ``single_skew``.

At 2 us skew the loop does not keep up with the offered load. The full-length runs in
Verilator deliver 96.0 % at 64 bytes, 98.3 % at 65, 97.1 % at 237, 99.5 % at 1,500 and
97.0 % at 9,216 bytes and 98.3 % for the IMIX (``skew``), with no loss, and a single
flow of 1,500-byte packets gets 97.8 %. We read the following from the prints of these runs:

* The shortfall is not the start of the run. With a warm-up of 6,000 cycles instead of
  1,500 the short run of ``a2a_skew_237`` delivers 94.1 % rather than 95.1 %, and the
  mean packet delay keeps growing, so the sources' backlog keeps building.
* The destinations grant all the demand they know of. The system runs print, per
  destination, the cycles in which it wanted to grant and what held it back
  (``RESULT grant_wait``). In the short ``a2a_skew_237`` run in the event-driven
  simulator a destination wanted to grant in 670 to 780 of the 3,000 cycles, and the
  free buffer, the watermark and the pacing never held it back.
* The sources wait for demand that has not reached the destination. Of the cycles in
  which a VOQ held cells without a dequeue token, 94 to 96 % fell where its destination
  had no demand left for that context. No source reached its cap (at most 43 grants
  outstanding), and links were rarely idle while a flow held a token.

So the missing load is demand that has not reached the destination. The grants cover
every byte reported, and the backlog that the sources hold was reported late. A
destination hears of new backlog up to one spacing (352 cycles) and one control plane
delay (up to 1,150 cycles) after it arrives. Why this lag makes the backlog grow rather
than settle has not been found. A fix must let the grants run ahead of the reported
backlog by about the arrivals of one round trip, and none has been built.

Without skew the loop delivers the offered load at every size except 9,216 bytes, where
``a2a_9216`` delivers 97.3 % and one destination issued 1,117 grants against 1,338 to
1,371 at the others. That run has not been looked into further.

The same runs print the control share of every link (``RESULT slots``).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - run
     - control cells per link slot
     - target
   * - ``a2a_64``, ``a2a_237``, ``a2a_imix``, ``a2a_skew_64``, ``a2a_skew_237``, full length
     - 2.13 to 2.24 %
     - under 3.125 % (1 in 32)
   * - ``load90``, short run in the event-driven simulator
     - 2.00 to 2.40 %
     - same

The full-length figures were taken from the runs of ``dv/sys`` in Verilator, one at a
time (``make test TESTS=dv/sys``). With a spacing of 288 cycles four links of
``a2a_64`` carried 6 control cells in their 187 slots, which is over 1 in 32, and so the
spacing resets to 352 cycles.

Hot pair latency
----------------

With 255 destinations always pending at the normal level and one hot pair sending
urgent messages, the engine bounds the hot pair's latency, from its urgent pend to its
cell leaving on a link, to ``hold + 568`` cycles when every link gives control one slot
in 16 under full data load. The bound is the hold, two cell builds of at most 20 cycles
(one in progress and its own), one share period of 256 cycles for a cell buffer to free,
since a buffer frees just after its link used its control slot, one more period for that
link's next control slot, and one cell slot. The bound holds with the spacing off. With
a spacing the hold term becomes the larger of ``hold`` and ``spacing * 16``.

Verification
------------

``dv/unit/ctrl`` joins two sets of the three units through a testbench control channel
with delay per plane, loss and duplication and at most one cell per cell time on a link
(no control overrun is allowed there), a VOQ and spray model, and a resequencer and
egress buffer model, in the proof build. Reference models check every stamp, every report
(``backlog`` plus the credit kept equals the VOQ's bytes, ``report_seq``, ``next_seq``),
the grant and report counters, that no grant goes beyond the demand of a kept report,
that the reservation of each context covers its cells in flight, that no source passes
its cap, that exactly the kept reports are passed on to the resequencer, in order, and
that after the traffic every cell is delivered and every credit and reservation returns
to zero. ``dv/unit/ctrl_engine`` runs the engine alone in the full
build for the hot pair bound, for malformed messages of every kind and for the receive
rates. The ``ctrl`` runs
use ``DepLag`` 0, with each departure in the same cycle as the update of its dequeue or
before it. The ``loop`` runs of ``dv/unit/spray`` join the unit,
with ``DepLag`` 2, to the real spray scheduler and a model of the VOQ manager's timing,
and are described with that unit.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - run
     - stimulus
   * - ``ctrl:loop``
     - bursts of demand on every VOQ of both adapters, flushes
   * - ``ctrl:lossy``
     - 5 % control loss and duplication, 1 % data loss, flushes, source cap 2
   * - ``ctrl:sparse``
     - 25 % control loss and few cells, so final grants are often lost
   * - ``ctrl:outage``
     - every control cell lost for 2,000 cycles after each burst, 2 % data loss
   * - ``ctrl:reset``
     - both adapters reset in mid-traffic, then more bursts
   * - ``ctrl:forged``
     - grants past the cap, reports acknowledging grants never issued, reports with a
       backlog past the ingress buffer and from a source out of range, a data cell count
       beyond the grants
   * - ``ctrl_engine:hot_pair``
     - hot pair beside 255 pending destinations, planes down for a while, reset
   * - ``ctrl_engine:malformed``
     - 400 cells of random good and malformed messages, reset in mid-run
   * - ``ctrl_engine:flood``
     - full cells of 8 grants and 6 reports on all eight links at once, first every 128
       cycles (no overrun allowed) and then every 16 cycles, each cell delivered whole or
       dropped whole and the drops equal to the control overruns counted
   * - ``ecs_water:catch_up``
     - the egress credit scheduler alone: reports ahead past the cap, with bytes past
       their own count and stale, each dropped and counted, then one ahead within the
       cap that is kept, reserves the difference, lets the cells of the forged credit
       release without a bad release, and after which reports are kept and demand is
       granted on top of the new count
   * - ``ecs_water:forged_far``
     - with the grant check: two forged grants putting a source past the cap, each of
       its newer reports bad and asking once for a pair resync of that source, a stale
       repeat asking for none, a catch-up within the cap on another context asking for
       none, and cells at the last granted byte, one byte past it, on forged credit, on
       caught-up credit and of a context never granted, each passed or dropped as the
       grants issued say (3 drops)
   * - ``ecs_water:far_hold``
     - a report further ahead than a catch-up on one context of two that both have
       demand: the context granted nothing after the report, so no grant reaches the
       source's applied count, while the other context goes on being granted
   * - ``ecs_water:forged_pause``
     - with the grant check and every port paused: six cells of a forged grant dropped
       on arrival while six cells of another source's real grants pass, then the
       catch-up reserving the forged grants, their cells passing and one past them
       dropped, and the other source's demand granted exactly once the pause ends
   * - ``ecs_water:past_count``
     - ``adapter_count`` lowered below a source that reports: its newer, stale and
       catching-up reports each counted as bad and not passed on, with nothing granted or
       reserved, a source below the count kept and granted, and the first source's
       reports kept and granted again once the count is raised
   * - ``ecs_water:directed``
     - the egress credit scheduler alone below the watermark: no grant to any context
       but the focus, also when the focus has no demand, grants to the focus only and
       exactly up to its limit, the focus moving in age order and behind the others when
       its packet changes, all contexts granted above the watermark, and the counter of
       grants below it
   * - ``ecs_water:high_water``
     - a watermark of 65,535 with two contexts reporting demand: with no packet open
       both granted, never more than one grant reserved and none counted below the
       watermark, then a jumbo packet opening and its context alone granted up to its
       limit, and both granted again once it ends

The ``ctrl`` and ``ctrl_engine`` runs hold every pair synchronized. ``dv/unit/resync``
joins two pair resync units through a message channel with delay, loss and
duplication, and replaces the credit units and the resequencer contexts by a reference
model of the operations above, written from this note. After each resync it checks,
per direction and class, that the source's next send sequence is the destination's
next expected, that applied grants equal the grants issued, that credit plus
``credit_cum`` is the applied grant bytes, that the reservation equals the source's
credit, and that the report sequence numbers agree. Every adoption event must end
exactly one adoption whose egress op the model took, with none left open after a
resync. It also fails if a serve of a pair commit meets a requester that has finished
its resync. After a class resync it checks the same relations for the resynced flow,
with no credit left at the source and no reservation at the destination, and that every
count of the other classes and of the reverse flow is as it was before. The ``many`` runs
keep one unit out of reset and play every other adapter below ``adapter_count`` as a
responder that offers on a hello and answers a commit with one answer per class. The
``resync`` folder runs the proof build (4 adapters, 2 classes) and ``resync_pnr`` the
pnr build.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - run
     - stimulus
   * - ``resync:basic``
     - both reset together, then each reset in turn after a history of random counts,
       credit held, cells lost in flight and tokens out
   * - ``resync:lossy``, ``lossy_s5``
     - ten resets of either adapter with 20 % loss and 20 % duplication of every
       message and delays of 5 to 150 cycles
   * - ``resync:c1``
     - model case C1: every message duplicated, the responder reset right after its
       answers leave
   * - ``resync:c2``
     - model case C2: the first answer lost, offers duplicated, and the first commit
       delivered again after the pair has finished
   * - ``resync:c3``
     - model case C3: both reset, and the higher adapter reset again right after it
       offered
   * - ``resync:silent``
     - a source that holds reservations stops sending: one silent source, its contexts
       one past its last report when found silent, the reservation released, and after
       the resync each context at the source's next send
   * - ``resync:silent_send``, ``resync_pnr:silent_send``
     - the same with contexts that had lost cells before and after the last report:
       each context at the last report's ``next_seq`` or one past it when found silent,
       and after the resync at the source's next send
   * - ``resync:many``, ``many_gap1``
     - one adapter reset, three peers answering together (answer cells 16 or 1 cycle
       apart): every pair synchronized with one hello and one commit each, one adoption
       per peer and class, nothing ignored, and the counts of the answers taken
   * - ``resync_pnr:many_255``
     - the same in the pnr build (8 classes) with 255 peers
   * - ``resync:c6``, ``resync_pnr:c6``
     - model case C6: the destination grants every class of a source on a plane slower
       than the resync messages (three quarters of the quiet time) until it finds the
       source silent. The hello must leave a quiet time after the last grant, no grant
       may be applied at the source after its serve, and the pair relations above hold
       after the resync
   * - ``resync:far``
     - a report of the last class 40 grants too far ahead: one class resync started
       and counted, none for a report of another class while it runs or for one naming
       the adapter itself, the pair synchronized throughout
   * - ``resync:far_class``
     - a class resync of each class in turn with 20 % loss and 20 % duplication and the
       source's dequeue tokens out, forged grants 17 and 47 ahead

Model cases C4 and C5 concern the resequencer's report input and its late range, and
are covered by its own tests. Every run passes in both simulators. The hot pair runs
measured a latency of at most 412 cycles against the bound of 600 (``hold`` 32, spacing
off), with a mean near 190.

The control share of link slots at full load needs the links and data traffic of the
system test, which prints it (section Loop budget). The unit runs keep the spacing off,
except the ``ctrl`` runs, which space cells by 64 cycles and place them on links that
show an owed slot at random. Two recovery
paths are not told apart by the tests: credit sync of held contexts and the refresh
mark set by departures. Removing either one still passes every run, because other
reports bring the same counts across.
