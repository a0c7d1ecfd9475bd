Protocol models
===============

Two Murphi models check the protocols whose ordering rules carry the design before their
full RTL is written. ``model/credit.m`` is a message model of the credit loop and pair
resync between two adapters over two lossy planes. ``model/reseq.m`` is a cycle model of
the resequencer pipeline with its table, stash, stored count and gap skipping. ``make
model`` builds the verifiers with rumur in ``build/model``. It checks the credit model in
five runs, one per start state (``model-credit_loop``, ``model-credit_resync_out``,
``model-credit_resync_in``, ``model-credit_forged`` and ``model-credit_collision``), and
the resequencer model in one (``model-reseq``). Every run fails on any error and on a run
time over five minutes, and none is part of CI.

Each model is written at the smallest size where requests collide. Every message kind
is handled in every state, since the fabric can repeat or delay any message. A message
is taken, or ignored where the protocol allows it to be stale or repeated, and a
message whose contents the protocol rules out stops the run as an error. Every field that has no meaning
in a state (an empty message slot, a free table way, a pipeline stage without a cell) is
left undefined, which keeps the state count down.

Credit and resync model
-----------------------

Two adapters each have one VOQ toward the other and one resequencer context and egress
credit context for it, in one class. Each adapter sends on two planes, and each plane
holds one message in flight per sender. A plane may lose the message at its head,
deliver it, or copy it to the tail of either plane, so messages are lost, duplicated and
reordered across planes. Data cells, reports, grants, the four pair resync messages and
the class commit and its answer all travel this way.

The loop follows the credit note (section Request and credit unit and section Egress
credit scheduler) with cell charges as the unit of bytes and ``GrantUnits`` (2) charges
per grant:

* A data cell carries its sequence number and ``credit_cum`` after the cell.
* A report carries the uncredited backlog, the applied grant count, ``credit_cum`` after
  returning credit beyond the backlog, and the next send sequence.
* A grant carries the cumulative count. A grant not ahead of the applied count is
  ignored, a step above the cap is rejected, and every other grant is applied.
* The destination grants while the kept report's backlog exceeds the grants in flight and
  its outstanding grants are below the cap. Credit sync re-sends the count while a kept
  report has not acknowledged it.
* The destination releases reservations by ``credit_cum`` differences in sequence order.
  A cell released in order releases up to its own count, a skipped sequence number
  releases nothing, and a report's count is released once every sequence number below
  its ``next_seq`` is released or skipped.
* A report's ``next_seq`` raises the context's highest seen, so a lost last cell forms a
  gap that the timeout skips.
* A VOQ flush empties the backlog and uses up one sequence number. Its credit is
  returned by the next report.
* Up to three forged grants pass every check, each one step further ahead of the
  destination's grants issued than the one before, so the source can end up past the
  cap. The destination catches up with a report ahead of its grants issued by up to
  the cap whose ``credit_cum`` is within the report's own count, and reserves the
  difference. A report further ahead starts a class resync at the destination unless
  one runs, and clears the kept report's backlog, so that nothing more is granted until
  a report is kept after the adoption. A data cell whose count lies beyond the grant
  bytes issued is dropped on arrival and becomes a gap.
* A class resync sends a class commit with the destination's tag, one in flight at a
  time, which stands for the retry timer. A synchronized source returns its credit and
  answers with the tag, its next send sequence and its applied count. The destination
  takes only the answer with its running tag. It sets its grants issued to the applied
  count, clears its reservation and kept report, and moves its context forward to the
  next send sequence when it is behind it. While the class resync runs, the
  destination drops the source's data cells before they are stored, and a pair resync
  ends it. The model has one class, so it checks the counts of the resynced flow and
  not that other classes are left alone, which ``dv/unit/resync`` checks.

The model checks these properties:

* Credit never goes negative, and ``credit + credit_cum = applied * GrantUnits`` at every
  source.
* ``reserved + released = issued * GrantUnits`` at every destination, so a release never
  takes a reservation twice.
* A destination whose context is synchronized holds a reservation for the usable credit
  of its source plus every cell in flight or stored that it will still write, after a
  forged grant once it has caught up.
* Unless a grant was forged, no report acknowledges a grant never issued or returns
  bytes never granted, no cell carries a count beyond the bytes granted, and between
  synchronized adapters no grant is ahead of the grants issued. No cell is at or beyond
  the sender's next sequence.
* A context never passes the sender's next send sequence, and cells are delivered once
  and in order (a ghost position per cell).
* Liveness: from every state, with no further resync started, a state is reachable where
  every reservation is zero, every backlog has left and every adapter is synchronized.
  From every state a state is reachable where no class resync runs.
  A reset clears everything, so the goals are checked only once the resync budget is
  spent, and a rule lets an adapter give the budget up.

Pair resync handshake
~~~~~~~~~~~~~~~~~~~~~

The requester may have lost all its state in a reset, so the epoch that tells one resync
from another is chosen by the responder. The handshake has four messages.

#. Hello, from the requester after its quiet time, with a flag that its context for the
   peer is unsynchronized (fresh).
#. Offer, with the responder's newest epoch for that peer. The responder opens a new
   epoch only when its last one has been served, so repeated hellos get the same offer.
#. Commit, with the offered epoch. The requester takes the first offer it gets in each
   attempt and sends the commit once it holds an answer slot. The model has one peer per
   adapter, so a slot is always free, and the commit leaves after a delay of any length.
   A commit that waits is not restarted by the retry.
#. Answer. The responder serves a commit only for its open epoch and only once. It
   answers a repeated commit for the served epoch again, from its current state and
   without flushing. The requester adopts only the answer for the epoch it committed,
   and only while it waits for it.

To serve a commit the responder:

* moves its context for the requester to the highest sequence seen through the skip
  cascade, or synchronizes an unsynchronized context at its current next expected;
* clears the reservation for the requester (``released = issued * GrantUnits``) and
  forgets the requester's last report, so it grants nothing until a new report;
* returns its own credit toward the requester (``credit_cum`` grows by the credit, which
  becomes zero) and takes one sequence number, which leaves a gap at the requester (the
  design takes it only when the hello carried ``skip``, after a silent source, and the
  model takes it at every pair serve, which covers that case);
* answers with its next expected, its next send sequence, its grants issued to the
  requester, its grants applied from the requester and its ``credit_cum``.

The requester adopts the answer as follows. Applied grants become the grants issued,
credit becomes zero and ``credit_cum`` becomes the grants issued times ``GrantUnits``.
The next send sequence becomes the responder's next expected. On the egress side, grants
issued become the responder's grants applied and ``released`` becomes the responder's
``credit_cum``. Its context moves forward to the responder's next send sequence through
the skip cascade and ends there, or is set there when unsynchronized. A context that
would have to move backwards, or that ends past that sequence, stops the run. No counter
is zeroed, and every grant, report or cell the responder sent before serving is at or
behind the adopted counts.

While an adapter resyncs it sends no data, report or grant, ignores reports and grants,
and drops the peer's data cells before they are stored. Cells stored before the resync
are released as the context moves.

A silent source is found by its destination while the destination holds a reservation
for it and is synchronized, also while the source's last messages are still in flight.
The destination serves its egress side, with the context moved past the highest
sequence seen and by at least one sequence number, and resyncs the pair as a requester
that is not fresh. Like every other requester it waits a quiet time first, in which it
grants nothing, so a grant sent before is applied at the source before its serve. The
source is alive and goes on as before. The reservation check is left aside from this
point until the adoption, since the source may still hold credit that only its serve
returns.

When both adapters resync at once, an adapter that receives the peer's hello while its
own resync is open answers it only if it kept its state and the peer did not, or if both
are alike and its adapter number is higher. It then serves the peer's commit and
counts as synchronized once it has. Otherwise it ignores the hello.

Resequencer pipeline model
--------------------------

One context is modelled cycle by cycle. Arrivals come from two planes, each a FIFO that
keeps its cells in sending order, and at most one arrival enters the pipeline per
cycle. The table has two banks chosen by the low sequence bit, one set per bank and two
ways per set, and a one-entry stash. Other contexts are represented by their occupancy.
They hold both ways of bank 0 for the whole run and take and free the stash at any time,
so even sequence numbers go to the stash and are dropped when it is full.

The pipeline, with only the stalls and bypasses of the plan, follows the timing of the
resequencer specification (sections Release cascade, Gap recovery and Timing) with two
ways per bank:

* An arrival is taken in cycle ``t`` and reads its table set in ``t + 1``. In ``t + 2`` it
  is classified against next expected as it is after this cycle's release: late or out
  of window is dropped, a key found by its read or in the write register is dropped as
  a duplicate, and a cell equal to next expected is released when no lookup for next is
  issued in that cycle. Any other cell is written to a free way, to the stash, or
  dropped when both are full. A store adds one to the context's stored count
  (``count``), raises the highest seen and sets the evidence bit of the arrival's plane.
* A release at arrival makes the following cycle issue a lookup of the new next
  expected when the count is above zero. A hit, or a skip with cells stored, issues the
  next lookup in the cycle it is found, so the cascade moves one sequence number per
  cycle. A lookup reads the table in its issue cycle and compares in the next one.
* The compare also looks at the write register (the insert written in the issue cycle,
  which the read could not see) and at the insert in its write stage. A match there is a
  hit, and the insert is taken out of the pipeline. A hit in the table or the write
  register lowers the count.
* The cascade ends at a miss while no skip is pending, and at a compare that leaves the
  count at zero. A skip still pending then moves next expected to its target in one
  step. Otherwise a miss with a skip pending skips that sequence number and the cascade
  goes on. A skip runs up to an exclusive target and is ignored unless the target is
  ahead of next expected.
* A skip that finds no lookup of the context issued or about to be issued moves next
  expected to its target at once when the count is zero, and starts a cascade
  otherwise. The model has one context, so it is the lane context exactly while a lookup
  is on its way.
* Loss inference: when a store leaves the evidence bits of both planes set, the skip
  target is next expected plus one. Every bit clears when next expected moves.
* Gap timer: it starts when something above next expected has been seen and no skip is
  running, and records the highest sequence seen. It stops when next expected reaches
  or passes the recorded value or no gap remains. On expiry every sequence number still
  missing up to the recorded value is skipped in one move.
* A flush moves the context to the source's next send sequence in the same way. A
  report's next send sequence raises the highest seen at any time.

The model checks these properties:

* Every release is the cell at next expected, so releases are strictly increasing per
  context and no stale entry is released after a wrap.
* In every cycle the cells in the table and stash or in the pipeline equal those at the
  start of the cycle plus the arrival, less releases and counted drops.
* The stored count equals the cells in the table and stash.
* A lookup is issued only while the count is above zero or a skip is pending, so a
  cascade ends when the count reaches zero.
* A skip with nothing stored waits at most two cycles (one lookup and its compare) and
  then moves next expected in one step, so no move spends cycles on sequence numbers
  that hold nothing.
* Every entry lies in the window at its own position, so no entry is stranded behind
  next expected.
* An entry at next expected always has its lookup issued or starting.
* A skip never discards the cell in the write stage.
* Liveness: from every state the stored cells can drain and next expected can reach the
  source's next send sequence.

Sizes and what is left out
--------------------------

Both models were cut down until each run ended well under five minutes on a loaded
machine.

The credit model with all five start states in one run took 697 s on a machine shared
with seven other heavy jobs, and 115 s at a load average of about 30 on 8 cores. Its
start states are therefore checked in separate runs, which leaves each run a wide margin
on a loaded machine.
``model/credit.m`` picks one with the constant ``Start`` (0 to 4), and ``make model``
writes a copy of the model for each value. A state reached from several start states is
explored in each run that reaches it, and every invariant and liveness property is a
property of a state and of the states reachable from it. The five runs therefore check
the same properties over the same states as one run, with no behaviour left out.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - model
     - sizes
   * - credit
     - 2 adapters, 2 planes, 1 class. Grant of 2 cell charges, outstanding cap 2,
       sequence numbers 0 to 4, epochs 1 to 4 in rotation, 2 pair serves per adapter
       that take a sequence number. Five start states, each checked in its own run:

       * ``loop``: node 0 sends 2 cells with one flush and no resync;
       * ``resync_out``: node 0 resyncs once while its own cell is in flight;
       * ``resync_in``: node 0 resyncs once, or finds node 1 silent, while node 1's
         cell is in flight;
       * ``forged``: node 0 sends one cell while up to three forged grants of node 1,
         each one step further ahead of its count, enter the fabric on either plane,
         and the class resync that follows runs;
       * ``collision``: both nodes may resync once each (reset or software) with no
         traffic.
   * - resequencer
     - 1 context, 2 planes of one cell each, sequence space 6 with window 3, 7 cells
       (one wrap), 2 banks of 1 set with 2 ways, stash of 1, one flush.

The credit model leaves out:

* a flow with two cells both ways at once, and traffic during a collision of two
  resyncs (each alone took the model past the time limit when its start states still
  ran together);
* ``report_seq``. Reports are accepted in any order, which includes every order the
  real check allows;
* more than one report of a flow in flight. A refresh, a credit sync, a repeated hello or
  commit waits until no message of its kind from that adapter is in flight, as if every
  timer were longer than the fabric delay;
* malformed messages, forged messages other than grants ahead of the grants issued,
  pacing, the source cap across classes, the low-buffer watermark and packing;
* a flush merged into one still owed, since the model sends one flush per run;
* a second cell beside three forged grants (the ``forged`` run with it passed 5.6
  million states and was stopped at the time limit). With one cell of backlog the
  destination grants at most one grant past the last kept report, so it cannot pass the
  forged lead during a class resync, and the hold of grants after a far report changes
  no outcome here. ``ecs_water:far_hold`` tests that hold;
* the other classes of a pair that a resync started by a report also resyncs;
* a flush during resync, and more than one resync per adapter;
* a sequence number taken by the third and later pair serves of an adapter. A requester
  may restart its attempt any number of times, and each restart can lead to a serve, so
  without a bound the responder's next send sequence would leave the model's range. The
  first two serves take one, which covers the first serve after a silent source;
* a wait for an answer slot behind other peers, and the room the slots keep in the
  answer queue.

The resequencer model leaves out:

* more than one context, so a context never waits for the lookup lane and the rows of
  the lane's hold bound that concern a waiting context are not checked;
* hashing over several sets, and more than two ways a bank;
* a plane leaving the receive-live mask, output backpressure and the output items (a
  one-step move is checked as next expected reaching its target in one cycle, not as one
  gap item);
* the pending-gap FIFO (one context has one timer);
* the select order of the arrival lane. A flush or a timer expiry acts in any cycle,
  also beside an arrival in its classify stage, where the RTL takes one operation a
  cycle, so the model allows more orders than the RTL and none of its select waits;
* port conflicts between an insert read and a lookup read in one bank, which the plan's
  one insert and one lookup per cycle rules out.

The RTL departs from the model where many contexts share the pipeline, and these parts
are not model-checked:

* One lookup lane serves all contexts. Its context's state sits in registers beside a
  second register for the context that waits for the lane, and further contexts wait in
  a start queue. The model's context never waits for the lane.
* The table keeps two copies of each way, one read by inserts and one by lookups, so an
  insert read and a lookup read never meet on one port.
* A timer does not stop when its gap closes. It stays in the timer queue, and on expiry
  the context skips only if next expected is still behind the recorded target, then
  starts a new timer if a gap is open. The model stops and restarts its one timer in
  place.
* A report's next send sequence raises the highest seen only when it is at most one
  window ahead of next expected, as the model assumes of every report.

Assumptions the design must keep
--------------------------------

* The quiet time of a resync covers a fabric round trip, so every message in flight when
  it starts, and every answer to one, is gone before the hello (counterexample C1). This
  holds for the resync that follows a silent source as well, whose pair grants nothing
  from the start of its quiet time (C6).
* A resync attempt is retried only once none of its offers, commits or answers can be in
  flight, which also takes a round trip (C2, C3).
* A cell is delivered or dropped by the fabric before its flow has sent another
  ``2^14 - SeqWindow`` (12,288) cells. A cell later than that is classified in the
  window and stored as a future cell (C5).
* The resequencer learns each report's ``next_seq`` (C4). ``chb_reseq`` takes it on
  ``rpt_i``, which the top level does not drive yet.
* The answer needs the responder's grants issued to 21 bits, because the requester sets
  ``credit_cum`` to that count times 2,048 modulo ``2^32``. The hello needs the fresh
  flag, and the offer must not share a message type with the answer, since a stale
  answer read as an offer would be answered again without a flush. The built formats
  (credit note, section Messages) have all three: hello, offer and commit are steps of
  type 3 and the answer is type 4.

Where the pair resync RTL departs from the model
-------------------------------------------------

The credit model was changed to send the answer as built, with the responder's applied
count in place of its ``credit_cum``. The two are the same once the responder has
returned its credit, and the requester takes ``credit_cum`` as that count times
``GrantUnits``. The results below are from the changed model. These parts of
``chb_ctrl_resync`` are not model-checked:

* Report sequence numbers, which the model leaves out, are taken from the answer in both
  directions (``report_seq_kept`` and ``report_seq``).
* The responder moves its context only up to the ``next_seq`` of its last kept report,
  where the model moves it to the highest sequence seen. Cells above it are stored
  behind a gap whose timer skips it, and the quiet time must cover that.
* A serve or an adoption is a series of operations on the credit units and the
  resequencer, one class at a time and one pair at a time. An operation that would
  clear credit while dequeue tokens are out is retried. The model does each at once.
* A fresh context is moved to the peer's next send sequence through flushes of at most
  one window each, not set.
* The retry waits for a whole quiet time in which the attempt sent no hello or commit,
  and one with an adoption under way is not retried.
* The quiet time after a silent source is ``RESYNC.quiet + 1`` cycles from the last
  source found silent, where the model waits until every message in flight when the
  pair left synchronization is gone.
* When both ends resync at once, the end that answers the other's hello stays in its
  own commit phase and can still send a commit that waits for a slot. The model moves
  it to a responder phase that drops the waiting commit.
* More than two adapters, with resyncs of several pairs at once.

Results
-------

Measured by one ``make model`` run with 2 verifier threads, each model run alone, on a
machine shared with other jobs (1-minute load average 19 to 41 on 8 cores). Compiling
each verifier took up to a few minutes more at that load. ``make model`` passed.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - model
     - states
     - rules fired
     - run time
     - result
   * - credit, ``loop``
     - 187,620
     - 1,581,856
     - 68 s
     - no error
   * - credit, ``resync_out``
     - 525,168
     - 4,729,475
     - 151 s
     - no error
   * - credit, ``resync_in``
     - 541,630
     - 4,961,224
     - 99 s
     - no error
   * - credit, ``forged``
     - 487,482
     - 3,981,912
     - 81 s
     - no error
   * - credit, ``collision``
     - 716,312
     - 6,731,482
     - 191 s
     - no error
   * - resequencer
     - 551,363
     - 4,857,997
     - 115 s
     - no error

Before the forged grants and class commits were let onto both planes, the five credit
runs explored 1,634,690 states together, against 1,629,959 in one run, since a few
states are reached from more than one start state. The resequencer model has fewer
states than before its stored count (1,149,713). Moves over numbers that hold nothing
now take one step, and only stored cells set evidence bits and the highest seen.

To show that the checks can fail, we ran small changes of the models, each on a copy
that is not kept. Each was caught. The first four credit rows were run on the credit
model before its start states were split, the next three on its ``resync_in`` start, and
the six resequencer rows on the model with its stored count.

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - change
     - caught by
   * - requester keeps its own applied count when it adopts an answer
     - source balance of credit and ``credit_cum`` (R10)
   * - a report's ``credit_cum`` released before its cells are released
     - reservation check
   * - a report ahead of the grants issued dropped, with no catch-up
     - liveness: reservations return to zero, and every backlog leaves
   * - a commit served without its epoch matching the open offer
     - reservation check
   * - a pair serve that takes no sequence number
     - context moved backwards, at the adoption after a silent source
   * - the same, with a context past the answer's next send left where it is
     - context never passes the sender
   * - a silent source's hello sent at once, with no quiet time (C6)
     - usable credit and cells in flight are reserved, after the adoption
   * - lookup compare without the write register
     - entry in its window
   * - no release of an insert equal to next expected at write time (R1)
     - entry at next has its lookup
   * - lookup compare without the insert in its write stage
     - skip never discards the write stage
   * - stored count not lowered on a hit
     - stored count equals the cells stored
   * - cascade goes on after a hit that leaves the count at zero
     - lookup issued only with cells stored or a skip pending
   * - a skip with nothing stored steps through its run one number a cycle
     - a skip with nothing stored waits at most two cycles

Without the pending match of the last row, the release at write time still catches an
arrival equal to next expected, but a running skip cascade passes that cell and it is
dropped as late. The pending match is what keeps it.

Counterexamples
---------------

Each counterexample below was found by a model run and led to the fix given, and each
is a directed test. C1 to C3 and C6 are the runs ``resync:c1`` to ``resync:c3`` and
``resync:c6`` of ``dv/unit/resync``, against a reference model of the credit units
(credit note, section Verification). C4 is ``reseq:report`` in the resequencer's unit
test, since the report path to the resequencer is not built at the top level, and C5 is
part of ``reseq:edges``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 24 30

   * - id
     - case
     - fix
     - directed test
   * - C1
     - Adapter B answers A's resync and resets while its answer and a duplicated offer
       are in flight. A commits to the old offer during B's quiet time. The commit
       reaches B's new life, matches its restarted offer counter and B serves a resync
       A never adopts, so B's next send sequence falls behind A's context.
     - quiet time covers a round trip
     - reset one adapter right after it answers, with a duplicated offer and a late
       commit in flight; check the pair resyncs and no context moves backwards
   * - C2
     - A retries its resync while its commit is in flight. It commits to epoch 1, then
       2, then 1 again from a duplicated offer, and finishes on the answer for 1. Its
       commit for 2 arrives later, matches B's open offer, and B flushes the finished
       pair and clears its reservation while A holds credit.
     - retry only after a round trip with nothing of the attempt in flight
     - lose one answer, duplicate the offer, retry early, then send traffic and deliver
       the old commit; check no flush and reservations cover credit
   * - C3
     - With epochs kept increasing within one resync as the first fix of C2, B resets
       after offering epoch 2 to A. B's new offers start at 1, A refuses them, and the
       pair never resyncs.
     - epochs not kept across attempts, C2 fixed by the retry rule
     - both adapters reset, one right after it has offered; check both resync
   * - C4
     - A flow's last cells are all lost. Nothing above them arrives, so no gap forms,
       the window stays closed and their reservation is held.
     - a report's ``next_seq`` raises the highest seen and the gap timer skips the tail
     - drop the last cells of a flow; check the skip after the gap timeout and every
       reservation back to zero
   * - C5
     - A duplicate delivered more than ``SeqCount - Window`` sequence numbers late falls
       in the window again and is stored as a future cell.
     - assumption on the fabric delay above
     - duplicate a cell so it arrives just inside the late range (``d = 2^14 - W``);
       check it is dropped as late
   * - C6
     - A grants B, and the grant is held on one plane. A finds B silent, clears its
       reservation and sends its hello at once, with no quiet time. B serves and answers
       with its applied count, and A adopts it. The old grant then reaches B, which
       applies it. B holds credit that A has neither issued nor reserved, and B's cells
       are dropped by the grant check until a report of B catches A up.
     - the pair of a silent source leaves synchronization at once and its hello
       waits a quiet time
     - grant a source on a plane slower than the resync messages until it is found
       silent; check that the hello leaves a quiet time after the last grant, that no
       grant is applied at the source after its serve, and that applied grants equal the
       grants issued and the reservation covers the credit after the resync

The plan's own case for R1, back-to-back ``m + 1`` and ``m`` with an arrival matching
the cascade head, also needs a resequencer unit test once the hashed form is built.
