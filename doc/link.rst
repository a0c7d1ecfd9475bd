Link layer and plane health
===========================

Every fabric link has a transmitter (``chb_link_tx``) and a receiver
(``chb_link_rx``), and one plane health unit (``chb_plane_health``) watches all eight.
The transmitter fills every 16-beat cell slot of its link with a data, control,
keepalive or idle cell. The receiver frames and checks what arrives, holds each cell
until its checks are done and hands the good ones on. Plane health turns the receive
reports, the fabric reachability cells and the PCS link-up inputs into the spray mask,
the reachability of every destination and the flush requests.

Cells follow the format of the interface specification (section Cell format). All
timing below is in core clock cycles.

Link transmit
-------------

Cell slots
~~~~~~~~~~

``tx_valid_o`` rises after rising edge 2 + L of ``clk_i`` that sees ``rst_ni`` high, so
the first beat of the first cell can move at edge 3 + L. L is (2 x link + 9) modulo 16.
From then on cells go back to back, so ``tx_valid_o`` stays high. A beat moves when ``tx_ready_i`` is high, and a stalled beat holds its data. Beat 0
is the header with ``tx_start_o`` high. Beats 1 to 15 carry the payload and the CRC-32C
trailer.

The delay L puts each link's cell boundary right after the spray scheduler's push for
that link. The scheduler serves link l in the 2-cycle slot that starts at cycle 2l
(modulo 16), and its push comes 2 + ``DeqLatency`` + ``StampLatency`` cycles after the
slot start, so without PCS stalls a pushed data cell is chosen in the first cycle it is
in the queue and its first beat moves 2 cycles after the push, on every link. With all
links starting together it moved 3 to 17 cycles after the push, depending on the link.
On an idle link neither a keepalive nor an owed control cell takes that slot (rules 2
and 3 below), so the first cell of a packet goes at once. A keepalive that has already
let one data cell go first, or control owed on a busy link, makes the data cell wait for
the next boundary.
A PCS stall shifts the boundary for good, and the wait can then be up to 15 cycles
longer.

The next cell is chosen in the cycle the last beat of the current one moves. The first
of these that applies wins:

#. an idle cell while ``init_done_i`` is low;
#. a keepalive cell, when one is due and either no data cell can go (rule 4) or the
   keepalive has already given one slot to data;
#. a waiting control cell that is owed its slot, unless a data cell can go (rule 4) and
   the last slot other than a keepalive carried an idle cell;
#. a queued data cell, unless its class is in xoff, ``plane_live_i`` is low, the link is
   in a long stall or the cell is on offer to the spray scheduler (see Data queue);
#. any waiting control cell;
#. an idle cell.

A waiting control cell is owed its slot once ``ctrl_share`` - 1 data or idle cells
have been sent since control last took a slot in which a data cell could have gone.
While data and control both wait, control therefore gets exactly one slot in
``ctrl_share`` and data takes every other slot. A control cell sent in a slot that no
data cell could use (rule 5) leaves the count as it is, so the next control cell can
still go at once if it is owed. Keepalive slots are not counted. A ``ctrl_share`` of 0
or 1 gives control every slot it asks for.

``ctrl_owed_o`` is high while the next slot would go to a waiting control cell, and the
control-cell engine places its cells on links that show it. The transmitter asserts
(``a_data_not_displaced``) that a sendable queued data cell never loses its slot to an
idle cell or to a control cell that is not owed. Data cells that are held or handed back
take no slot, so control and keepalive cells go on as before.

A keepalive falls due every ``keepalive_interval`` cycles, counted from reset, and goes
in the next slot, or in the one after when a data cell takes the next. The first cell of
a packet on an idle link therefore never waits behind a keepalive. Without PCS stalls a
keepalive starts within 33 cycles of falling due. Dues
that meet before the keepalive is sent are merged. An interval of 0 turns keepalives
off. During init no keepalive is sent, and one that fell due goes out first after init.

Headers and CRCs
~~~~~~~~~~~~~~~~

The header CRC-16 is written for every cell. For control, keepalive and idle cells
the transmitter builds the whole header: the type, ``src`` from ``self_id_i``,
``plane`` equal to the link number, and for control cells ``dest`` and ``msg_count``
from the control-cell engine. Every other field is zero, and so is the payload of
keepalive and idle cells. Their CRC-32C is computed here, one beat at a time as the
beats go out.

Both directions step the CRC-32C with ``chb_link_crc``. A step is linear in the CRC
state and the beat, so each bit of the next state is a fixed XOR over the 32 state bits
and the data bits. We keep two such matrices, one for a full beat of 16 bytes and one
for the 12 payload bytes of the last beat, and work them out at elaboration from the
package's byte-wise CRC function. The deepest XOR tree has fewer than 100 inputs.

A data cell keeps the header built by the spray scheduler, but for ``no_evidence`` (see
Xoff and plane down), and the CRC-32C that the segmenter stored with it. A payload
corrupted in the ingress buffer is therefore caught at the destination.

Data queue
~~~~~~~~~~

Data cells wait in a queue of two entries (``data_ready_o`` is high while one is free).
The cell on the wire is held in its own register, so two more can wait behind it. Either
entry can start: the older one goes first unless its class is in xoff, and then the
younger one may pass it. Two cells of one class are in xoff together, so a flow's cells
start in push order unless the older one is on offer to the spray scheduler. A control cell is taken from ``ctrl_cell_i`` in the cycle it is
chosen, when ``ctrl_ready_o`` is high.

Xoff and plane down
~~~~~~~~~~~~~~~~~~~

``xoff_i`` is registered, and a data cell of a class in xoff is not chosen. Such a cell
waits while control, keepalive and idle cells and the data cells of other classes go. A
data cell of that class can start no later than the cycle after xoff rises, well inside
``XoffBound`` (64 cycles).

A data cell that its link cannot send is handed back to the spray scheduler, which sends
it on another link (``doc/voq_spray.rst``, Output). Its sequence number belongs to its
flow, not to the plane, so it may leave on any plane. The link never drops a data cell.
A queued cell is blocked in any of these cases:

* ``plane_live_i`` is low;
* its class has been in xoff for 64 cycles (``XoffHold``) while it was queued;
* no beat has moved for 32 cycles (``StallHold``) while a beat waited for
  ``tx_ready_i``, which we call a long stall. It ends when a beat moves.

The older blocked entry is offered on ``ret_valid_o`` and ``ret_cell_o`` from registers,
and it leaves the queue in a cycle with ``ret_ready_i`` high. With both entries blocked,
an offer left standing for 16 cycles gives way to the other entry, and the two take turns
until one is taken. The spray scheduler takes no cell whose class no link can carry, so a
cell of another class behind such a cell is not held there. An entry on offer cannot
start. The offer is withdrawn in the next cycle when the cause has gone, so a cell whose
link can send it again stays. ``data_open_o`` is low during a long stall, and the spray
scheduler then treats the link as outside the live set and makes no decision for it.

A cell already on the wire is completed, during a long stall too. A data cell whose
first beat is held by a low ``tx_ready_i`` while ``plane_live_i`` is low or the stall is
long is taken back: ``tx_valid_o`` falls in the next cycle and rises again one cycle
later with the first beat of the next cell, and the cell returns to the queue as the
older entry, to be offered like the others. It waits until both entries are free,
because the spray scheduler may still have a push on the way into an entry that
``data_ready_o`` showed free, and until then the beat stays on offer and may still be
taken. This is the one case in which a beat leaves
``tx_valid_o`` before ``tx_ready_i``. Control, keepalive and idle cells stay and go when
the PCS takes them.

A handed-back cell reaches its destination on another plane, often behind later cells of
its flow, and the flow soon sends on this link again. So that the destination does not
infer the cell lost from those later cells (spray note, section Handed-back cells), a
data cell that starts in a cycle with ``ret_valid_o`` high, or within ``gap_timeout_i``
cycles after the last such cycle, is sent with ``no_evidence`` set. Every other data
cell is sent with it clear, and the header CRC covers it. ``gap_timeout_i`` is the
resequencer's gap timeout (``RSQ.gap_timeout``), which must be the same on every adapter.
A start taken back returns to the queue with the bit clear, so ``ret_cell_o`` always
shows the header as it was pushed.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - port
     - dir
     - behaviour
   * - ``gap_timeout_i``
     - in
     - cycles data cells are flagged after the last cycle with a cell on offer
   * - ``data_open_o``
     - out
     - low during a long stall
   * - ``ret_valid_o``, ``ret_cell_o``
     - out
     - a blocked data cell on offer, registered
   * - ``ret_ready_i``
     - in
     - the offered cell is taken in this cycle

Reset and init
~~~~~~~~~~~~~~

``data_ready_o`` and ``ctrl_ready_o`` are low in reset and in the first cycle after
it. While ``init_done_i`` is low only idle cells are sent. The queue still accepts data
cells, and they wait for init to end.

Link receive
------------

Framing
~~~~~~~

A beat is taken in every cycle ``rx_valid_i`` is high, and bubbles are ignored.

* A beat with ``rx_start_i`` begins a cell, which is complete at its 16th beat.
* A start before the 16th beat is a framing error. The partial cell is dropped and the
  new cell begins.
* A beat without start outside a cell is discarded. The first such beat after a
  complete cell is one framing error, and the rest of the run is not counted again.
* Beats before the first start after reset are discarded without counting.

Checks
~~~~~~

The header is checked as beat 0 arrives and the payload CRC-32C is computed beat by
beat. A complete cell is judged two cycles after its last beat. A cell that fails is
dropped and counted by the first failing check, in this order:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - order
     - pulse
     - check
   * - 1
     - ``framing_o``
     - framing, as above
   * - 2
     - ``hdr_crc_o``
     - CRC-16 over header bits 127 to 16
   * - 3
     - ``bad_type_o``
     - type one of idle, data, control, fabric and keepalive
   * - 4
     - ``bad_plane_o``
     - ``plane`` equal to the link number, for every type
   * - 5
     - ``not_self_o``
     - ``dest`` equal to ``self_id_i``, for data and control cells
   * - 6
     - ``bad_src_o``
     - ``src`` below ``adapter_count``, for data and control cells
   * - 7
     - ``pay_crc_o``
     - CRC-32C of the 236 payload bytes equal to the trailer

Each failing cell gives exactly one cause pulse and one ``error_o`` pulse. A framing
pulse comes one cycle after the beat that shows the error, and the other causes two
cycles after the last beat. A framing error and a bad cell can be found in the same
cycle (junk right after a bad cell), and then the second ``error_o`` pulse follows one
cycle later. Overruns are not reported on ``error_o``, because they say nothing about
the plane.

Receive buffer
~~~~~~~~~~~~~~

The receiver keeps data and control cells apart. It has two data slots and two control
slots, each pair filled and emptied in arrival order, and the type field of beat 0 decides
which pair a cell goes to. A data or control cell takes a free slot of its kind at its
first beat and keeps it while it is checked. A good cell keeps its slot until it leaves on
``data_*`` or ``ctrl_*``, and a cell that fails a check or is cut frees its slot at once. A
slot freed by a handshake or a verdict can take a cell starting in the same cycle. Fabric
cells need no slot, because their bitmap is taken from the first payload beats as they
arrive. Idle and keepalive cells need none either. A control cell can therefore never take
a slot that a data cell needs, and a data cell held at ``data_ready_i`` never holds back a
control cell.

The fabric cannot be held back on the receive side, so no good cell is lost only while
each consumer takes its cells in time. With two slots of a kind, one cell can wait while
the next is received. Each consumer must therefore keep this rule:

* A data cell must leave (``data_valid_o`` and ``data_ready_i`` high) no later than the
  16th cycle of ``data_valid_o`` for that cell, counting the cycle it rises. Cells that
  arrive back to back then lose nothing, and a cell taken one cycle later costs the next
  data cell but one its slot. The reassembler's writer must take a cell from every link
  within this bound (``doc/reassembler.rst``).
* A control cell must leave within the same bound. The control-cell engine takes a cell
  from some link in every cycle in which one waits, and drops it in its own control
  receive queue when that queue is full (``doc/credit.rst``), so a control cell leaves
  within 8 cycles.

An overrun with no fault injected is therefore a consumer that broke its rule.

Grant check while a cell fills
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The egress credit scheduler's grant check (``doc/credit.rst``) judges every data cell
from its header, while the rest of the cell is still arriving, so the check adds nothing
to the time a cell waits in its slot. A data cell that takes a slot raises
``check_valid_o`` one cycle after its first beat, with its context, ``credit_cum`` and a
2-bit tag that counts the data cells started on the link. ``check_o`` holds until the
next data cell starts. A verdict on ``verdict_valid_i`` and ``verdict_i`` is kept only
while the tag matches the cell still filling, and a failing one is stored with the cell
and shown on ``data_beyond_o`` while the cell is at the head. A cut cell gets no verdict
and the cell that replaced it waits for its own.

The times below count from the first beat of a data cell that arrives back to back
with the next one on the same link, with eight links aligned and the writer at its
latest turn.

.. list-table::
   :header-rows: 1
   :widths: 46 18 36

   * - stage
     - cycle
     - bound from
   * - first beat, cell takes a slot
     - 0
     -
   * - header offered to the grant check
     - 1
     - register in link receive
   * - header picked by the check
     - 1 to 8
     - round robin, one header a link
   * - verdict back at the link
     - 3 to 10
     - two check stages
   * - last beat
     - 15
     -
   * - cell valid on ``data_valid_o``, offered to the writer
     - 17
     - two cycles after the last beat
   * - taken by the writer
     - 17 to 24
     - writer's turn of 8 cycles (``doc/reassembler.rst``)
   * - latest take, the next cell's slot needed
     - 32
     - 16th cycle of ``data_valid_o``

A data cell therefore waits at most 8 cycles of ``data_valid_o`` in its slot against
the 16 allowed, and the verdict is back 5 cycles before the cell completes. A cell
with a failing verdict is taken by the check within 8 cycles, one a cycle across the
links. The unit bench in ``dv/unit/rxcheck`` runs this case with all eight links aligned
and the writer model holding every cell to its 8th cycle, where it measures a wait of at
most 15 cycles, and with random phases between the links.

A good data or control cell that found no free slot of its kind at its first beat is
dropped and counted on ``overrun_o``. Fabric, idle and keepalive cells are never overrun.
A cell that fails a check is counted by its cause, with or without a slot.

Good cells leave two cycles after their last beat:

* data and control cells on their valid and ready outputs;
* fabric cells as a ``reach_valid_o`` pulse, with payload bits ``NumAdapters``-1 to 0
  on ``reach_o.reach`` and the link number on ``reach_o.plane``;
* keepalive cells as a ``keepalive_o`` pulse;
* idle cells are discarded.

A cell whose first beat arrives while ``init_done_i`` is low is discarded without any
count, and so are junk beats seen while it is low.

Plane health
------------

Every output is registered, so a change of the inputs shows on the outputs in the next
cycle. Each plane is either up or failed, and after reset every plane is failed.

Failure and rejoin
~~~~~~~~~~~~~~~~~~

* Keepalives are present on a plane during the ``keepalive_timeout`` cycles that follow
  each ``rx_keepalive_i`` pulse. After reset they are absent.
* Errors are counted per plane in windows of ``err_window`` cycles that run back to
  back from the first cycle after reset. The count includes the current cycle.
* A plane fails in a cycle in which its link is down (``link_up_i`` low), its
  keepalives are absent, or its error count in the current window exceeds
  ``err_threshold``.
* A failed plane counts consecutive clean cycles. A clean cycle has the link up,
  keepalives present, the window count within the threshold and no error. Any other
  cycle restarts the count. The plane rejoins in the cycle the count reaches its clean
  interval (a clean interval of 0 acts as 1).
* The clean interval starts at ``clean_interval``. A plane that fails after being up
  for at most ``flap_hold`` cycles (its first join after reset included) doubles it,
  up to 8 times ``clean_interval``. A later failure restores ``clean_interval``.

``ev_o.plane_down`` and ``ev_o.plane_up`` pulse for each failure and each rejoin, in
the cycle after it. With ``plane_down`` the cause bits show which conditions held in the
failing cycle, and more than one can be set:

* ``down_errors``, the window count over the threshold;
* ``down_keepalive``, keepalives absent;
* ``down_link``, link down.

``ev_o.unreach_flush`` pulses with each ``flush_valid_o``. The register block counts
each of these (see the register map).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - output
     - value for plane ``p`` in the next cycle
   * - ``spray_mask_o[p]``
     - ``plane_enable[p]`` and ``link_up_i[p]`` and plane ``p`` up
   * - ``rx_live_o[p]``
     - ``link_up_i[p]`` and keepalives present
   * - ``reach_o[d][p]``
     - bit ``d`` of the last fabric bitmap of plane ``p``, held for ``reach_age``
       cycles after that fabric cell and zero after (zero after reset; an age of 0
       acts as 1)

``plane_enable`` only masks a plane. Its health is tracked whether it is enabled or
not.

Flush requests
~~~~~~~~~~~~~~

A destination is unreachable when ``reach_o[d] & spray_mask_o`` is zero. Plane health
looks at one destination per cycle, so destination ``d`` is sampled in cycles ``d``,
``d + NumAdapters`` and so on, counting the first cycle after reset as 0. Let R be
``unreach_flush_time`` divided by ``NumAdapters``, rounded up. The sample that finds
a destination unreachable for the R+1th time in a row raises ``flush_valid_o`` with
``flush_dest_o`` two cycles later, and the run is counted from one again. Only
destinations below ``adapter_count`` are flushed.

A destination that stays unreachable is therefore flushed between
``unreach_flush_time`` and ``unreach_flush_time`` + 2 x ``NumAdapters`` cycles after it
became unreachable, and again every R x ``NumAdapters`` cycles while it stays so.
Reachability that comes and goes between two samples is not seen. Requests can come in
consecutive cycles for different destinations, so the VOQ manager must take one every
cycle.

Plane health tests
~~~~~~~~~~~~~~~~~~

The testbench in ``dv/unit/plane_health`` runs plane health alone in the proof build (4
adapters, 4 planes) against a cycle model written from the rules above, and compares
every output in every cycle. The stimulus is applied at the falling edge, and keepalives
arrive every 16 cycles on each plane unless a test stops them.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - what it drives and checks beyond the model
   * - ``err_burst``
     - bursts of exactly the threshold (plane stays up) and one more (plane fails),
       three failures counted as error rate
   * - ``keepalive``
     - keepalives stopped and resumed three times, receive-live and mask low
   * - ``link_down``
     - link down for 1 to 30 cycles, three times
   * - ``flap``
     - failures soon after each rejoin give clean intervals of 1, 2, 4, 8 and 8 times
       the setting and 1 after a long run, and a failure exactly ``flap_hold`` cycles
       after a rejoin doubles while one a cycle later does not
   * - ``reach``
     - bitmaps leaving one destination unreachable (flushed), aging out, one plane
       covering every destination (no flush), and destinations above
       ``adapter_count`` never flushed
   * - ``random``, ``random_s2``
     - random errors, keepalive loss, link changes, bitmaps and plane enables
   * - ``reset_mid``
     - five resets in mid-operation, each followed by a fresh join

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - field
     - bits
     - meaning
   * - ``link.keepalive_interval``
     - 16
     - cycles between keepalives, 0 for none
   * - ``link.ctrl_share``
     - 5
     - control is owed one slot in this many
   * - ``ph.plane_enable``
     - 1 per plane
     - planes allowed in the spray mask
   * - ``ph.err_window``
     - 16
     - error window in cycles
   * - ``ph.err_threshold``
     - 8
     - errors allowed in one window
   * - ``ph.keepalive_timeout``
     - 16
     - cycles keepalives stay present after one arrives, must be above
       ``keepalive_interval`` of the far end
   * - ``ph.clean_interval``
     - 20
     - clean cycles before a failed plane rejoins
   * - ``ph.flap_hold``
     - 20
     - a failure within this many cycles of a rejoin doubles the clean interval
   * - ``ph.reach_age``
     - 20
     - cycles a fabric bitmap is held
   * - ``ph.unreach_flush_time``
     - 16
     - cycles a destination is unreachable before it is flushed

Verification
------------

The unit testbench in ``dv/unit/link`` loops one transmitter (link 1) through a channel
model into one receiver and runs plane health beside them, in the pnr build (256
adapters, 8 classes, 8 planes). Plane health takes the receiver's reports on plane 1
and stimulus from the testbench on the others. The channel can flip any header or
payload bit, change the type, destination, source or plane with a correct header CRC,
forge a whole header with a correct CRC, cut a cell short, remove or add a start flag,
add junk beats, insert fabric cells in place of idle cells, stall the PCS ready and put
bubbles on the receive valid.
The grant check is modelled by the testbench, which passes every header and returns its
verdict 9 cycles after ``check_valid_o``, the latest that the check allows.

We check against models in the testbench, each with its own table-driven CRCs:

* every transmitted cell against what was pushed, field by field, with both CRCs;
* the receiver against a reference framer and checker that sees the same beats, so
  each cause pulse, keepalive and ``error_o`` pulse is matched to one expected event
  within 4 cycles, and good cells come out in order with every missing one covered by
  an overrun count;
* the xoff bound as a concurrent assertion per class, the control share slot by slot,
  the keepalive interval, and ``data_open_o`` against the stall;
* every data cell's ``no_evidence`` against the last cycle with a cell on offer (the
  transmitter gets a ``gap_timeout_i`` of 700);
* every data cell handed back against the queue, with one of the three causes held in
  the last 3 cycles, and every cell of a blocked link on offer within 4 cycles (64 + 3
  for xoff), while the testbench refuses some of the offers as a busy spray would;
* plane health cycle by cycle against a model of the rules above, flush requests
  included.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - what it drives
   * - ``basic``
     - mixed traffic on a clean channel, no overrun and no error allowed
   * - ``faults``, ``faults_b``
     - every fault kind, stalls, bubbles and receive backpressure, two seeds
   * - ``share``
     - saturated data and control at shares 16, 4, 1 and 0, then each alone
   * - ``xoff``
     - saturated data with random xoff per class
   * - ``xoff_long``
     - one class held in xoff for 5,200 cycles, four times: its cells handed back, and
       the other classes passing it and delivered meanwhile
   * - ``plane_down``
     - ``plane_live_i`` toggled under load, queued cells handed back
   * - ``plane_held``
     - the same with the PCS mostly stalled and ready low while the plane is down, so
       that held first beats are taken back and handed back
   * - ``stall_long``
     - ready held low for 2,000 cycles, four times, with a cell started
   * - ``overrun``
     - the data output held while control cells flow at a share of 4, exactly two data
       cells kept and the rest counted, and every control cell delivered
   * - ``turn``
     - back-to-back data cells, with and then without control cells at a share of 16,
       each taken in its 16th cycle of valid, and no overrun allowed
   * - ``turn_late``
     - the same with each cell taken in its 17th cycle, where about one data cell in
       three is lost, and every loss must be counted as an overrun
   * - ``reset``
     - twelve resets in mid-traffic, offers in the first cycle after each
   * - ``init``
     - a reset followed by a long init under traffic and faults
   * - ``health``
     - link down, error threshold, keepalive loss, flap doubling to 8 times and back,
       enable, reachability aging and flushes
   * - ``health_random``
     - random link, keepalive, error, reachability and enable changes with resets

The testbench in ``dv/unit/spill`` runs the spray scheduler with all eight transmitters
in the pnr build, with models of the VOQ manager and the credit unit that keep 24 flows
(3 destinations, every class) supplied at 36 cells per 100 cycles. It follows every
stamped cell to the wire and requires that each leaves exactly once, with its plane field
equal to its link, and that no cell waits more than 300 cycles from its push to its first
beat on the wire, counting only cycles in which some live link that is not stalled could
carry its class. The resequencer's gap timeout is 2,300 cycles at reset.

Every cell then crosses a plane model with its own delay to a model of the destination's
loss inference, which must release every cell of every flow in order. No cell is lost
in this bench, so a loss inferred for a cell whose gap is younger than the gap timeout
fails the run. In the ``handback`` runs plane L has a delay of 40 cycles and the others
340, and a plane that takes a handed-back cell slows to 1,140 from that cell on, so the
later cells of the flow on every other plane and on L arrive first. Each such run must
also see a cell's flags hold back at least one inference that the later cells would
otherwise have made, and every gap must close within the gap timeout.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - run
     - what it drives
   * - ``xoff_long``
     - one class in xoff on one link for 5,200 cycles, a few cycles after one of its
       cells left there, three times
   * - ``plane_down``
     - a plane out of the spray mask for 500 to 1,000 cycles, four times, twice with the
       first beat of a data cell held by the PCS
   * - ``stall``
     - ready held low for 3,000 cycles on one link with a cell started, three times
   * - ``all_blocked``
     - one class in xoff on every link for 2,800 cycles with one plane down and one link
       stalled, twice: that class waits and then leaves, the others keep their bound
   * - ``phase``
     - no stall, control cell or keepalive from reset on: every data cell's first beat
       moves exactly 2 cycles after its push
   * - ``handback_xoff``, ``handback_stall``, ``handback_down``, ``handback_mixed``
     - bursts of 700 cells of one flow, eight times: just after one of its cells is pushed
       to a link L, L's class goes into xoff for 80 to 600 cycles, its PCS stalls for 40
       to 600 or its plane goes down for 40 to 600 (one of the three at random each time in
       the mixed run)

Every run passes in Verilator and in the event-driven simulator, the Verilator runs
with all flops starting from random values. The proof build (4 adapters, 2 classes,
4 planes) and link numbers other than 1 are linted but not simulated, and the three
units have not been through synthesis or timing yet.
