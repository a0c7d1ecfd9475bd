Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in
it. They worked concrete cases through the plan and reported only faults they could
show. A second review of the plan added cases P1 to P5. Each row gives the failing
case, its severity, the fix taken into the design and the test or run that covers it.
"Not run yet" means the covering test is planned and does not exist or does not pass
yet.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - A cell arrives for the sequence whose lookup the release cascade has in flight.
       The lookup misses the entry not yet written, the cascade stops and the good
       cell is later skipped as lost, leaking its entry and granules.
     - high
     - Lookups compare with inserts not yet written and a pending match is a hit. An
       insert whose sequence equals next expected at write time is released.
     - resequencer pipeline model (``make model``); ``reseq:r1`` (back-to-back
       ``m + 1``, ``m`` and an arrival meeting the cascade head) and ``reseq:dup_next``
   * - R2
     - Many contexts each hold part of a jumbo packet. The egress buffer fills with
       incomplete packets, granting stops and nothing completes.
     - high
     - Below a watermark of one maximum packet plus one grant, grant only to the
       context of the oldest open packet, up to its remaining bytes plus one cell
       payload (see P4).
     - ``ecs_water:directed`` in the unit; the top-level jumbo incast in the pnr build is
       not run yet
   * - R3
     - Credit charged on cell payload bytes lets 64-byte packets spend 72 bytes of
       each grant, so pacing delivers 91 % of the rate.
     - high
     - Credit, backlog and pacing count host packet bytes.
     - backlog checks in every ``voq_mgr`` run; system tests at 64 and 65 bytes not
       passing yet
   * - R4
     - In a 256-adapter system one control cell serves one destination in turn, so a
       grant waits about 14 us and the credit loop collapses.
     - high
     - Two urgency levels, urgent destinations served oldest first, cumulative counts
       so one message carries every grant since the last, and control may use any
       slot data leaves idle.
     - ``ctrl_engine:hot_pair`` (452 cycles worst against the stated 600)
   * - R5
     - A second multicast packet starts in the beat that ends a jumbo multicast packet
       and its head is lost.
     - high
     - Replication buffer of one jumbo plus one beat with two packet descriptors, and
       host ready low while a waiting multicast packet has no room.
     - ``segmenter:multicast``; at the top ``sys_ci:mc_r5`` (jumbo multicast packets
       ending at lane 1 with the next multicast packet starting at lane 2 of the same
       segment, every copy delivered once), run in the event-driven simulator
   * - R6
     - A VOQ is flushed while a packet is half sent. The next cell takes the next
       sequence number and the destination completes the packet with another
       packet's bytes.
     - high
     - A flush uses up one sequence number, and the segmenter drops the rest of a
       packet in progress to that VOQ.
     - ``voq_mgr:flush_progress``; ``sys_ci:flush`` (failing, see known issues)
   * - R7
     - A grant is rejected because it exceeds the reported backlog, so the applied
       count never advances and reservations leak until granting stops.
     - high
     - Every grant within the cap is applied and excess credit is returned in the
       next report. Only jumps past the cap are rejected.
     - credit message model (``make model``); ``ctrl:lossy``; ``sys_ci:flush`` checks
       that the flushed VOQ keeps being granted (no register shows reservations)
   * - R8
     - A duplicate, or a cell arriving after its gap was skipped, releases its
       reservation a second time and the buffer later overflows.
     - high
     - Reservations are released by differences of cumulative byte counts in
       sequence order, so a sequence number releases at most once. The resequencer
       gives one ``seq_done`` per released or skipped sequence number, in sequence
       order, and none for a drop.
     - ``reseq:dup`` checks one notice per sequence number in the unit; the top-level
       duplication test is not run yet
   * - R9
     - Software resync overwrites next expected, stranding stored cells and later
       releasing a stale entry into the new stream.
     - high
     - Contexts move to a new next expected only through the skip cascade and start
       unsynchronized after reset.
     - resequencer pipeline model; ``reseq:flush`` drives the resequencer's flush
       through the skip cascade; ``resync:basic`` and ``resync:lossy`` move contexts
       only by flushes; ``sys_ci:reset_one`` (fails, see the known issues)
   * - R10
     - Resync zeroes cumulative grant counts, so a grant sent before the resync later
       gives credit that no reservation covers.
     - high
     - Counters are never zeroed and each side adopts the other's counts from the
       resync answer.
     - credit message model; ``resync:basic``, ``resync:lossy`` and ``resync:c1`` to
       ``c3`` check the adopted counts; ``sys_ci:reset_one`` (fails, see the known
       issues)
   * - R11
     - The spray decision loop with credit and pointer updates does not close in the
       2-cycle slot, so a flow either misses timing or reaches only about 60 Gb/s.
     - high
     - Only arbitration closes in the loop. Updates trail, and a flow wins only against
       a dequeue token of the request and credit unit, which stands for a queued cell
       and credit for its worst-case charge.
     - ``spray:single_flow`` (0.5 cells per cycle), ``spray:exact_credit``; synthesis
       of the unit meets 575 MHz
   * - R12
     - With one plane down and control at its full share, 64-byte traffic stays just
       under 400 Gb/s.
     - medium
     - Data takes idle control slots and control coalesces per destination with a
       hold time, so control stays under 1 in 32 at full load.
     - ``link:share``; plane-pull test not passing yet
   * - R13
     - The 32-entry open-cell pool thrashes when more VOQs receive small packets.
     - medium
     - No change in size. The specification states the active-VOQ figure for full
       packing rate and the rate beyond it.
     - ``segmenter:rate`` (466 to 484 Gb/s up to 32 VOQs, 288 Gb/s at 64)
   * - P1
     - A corrupt cell is dropped, so the destination never learns how many packet
       bytes it carried and cannot release the right reservation. Reservations leak
       or are over-released at 1e-5 loss within seconds.
     - high
     - Data headers carry the flow's cumulative charged bytes and reports carry the
       cumulative bytes used or returned and the next send sequence. Reservations are
       released by differences in sequence order.
     - ``ctrl:lossy`` and ``ctrl:loop`` (reservations return to zero when idle)
   * - P2
     - The last cell of a flow is lost and no later cell shows the gap, so the packet
       stays open with its granules and reservation, and under low buffer the oldest
       open packet blocks every grant.
     - high
     - The next send sequence in refresh reports starts the gap timeout. A source
       whose reports stop for a set time has its open packets discarded and its
       reservations released.
     - ``reseq:report`` and ``reseq:report_burst`` in the unit, ``ctrl:*`` check that
       every kept report is passed on, ``resync:silent`` for the silent source; the
       top-level test of a flow whose last cells are dropped is not run yet
   * - P3
     - A unicast packet starts in the beat that ends a multicast packet and is mixed
       into the replayed copies' VOQ stream, or overtakes them.
     - high
     - Any packet starting in the beat that ends a multicast packet waits in the spare
       beat of the replication buffer until the last copy is written.
     - ``segmenter:multicast``
   * - P4
     - Below the watermark a grant covering only the oldest packet's remaining bytes
       cannot move its packed last cell, which also carries the next packet's head,
       so the egress deadlocks.
     - high
     - Below the watermark grant the remaining bytes plus one cell payload, rounded up
       to whole grants, and raise the watermark to cover that amount.
     - ``ecs_water:directed`` (each focus granted exactly up to its end plus one cell
       payload); not run at the top level
   * - P5
     - The source's own link to one plane fails. The destination keeps that plane in
       its receive-live mask, so every gap waits for the timeout one after another,
       far beyond the 20 us recovery target.
     - high
     - When a gap timer starts it records the highest sequence seen, and on expiry
       every sequence still missing up to that value is skipped in one cascade.
     - resequencer pipeline model; ``reseq:timeouts`` and ``reseq_full:timeouts_default``
   * - V1
     - Separate data and control slots in a two-cell receive buffer leave one data
       slot. At full load a checked data cell waits for the writer's turn while the
       next cell's first beat needs the same slot, so a good cell is lost with no
       fault injected.
     - high
     - Two data slots and two control slots per link, fabric cells taken without a
       slot, and a data or control cell must leave by its 16th cycle of valid. Control
       cells of all links go into one control receive queue of 8 cells that takes a
       cell a cycle, drops and counts a cell that finds it full, and is served at one
       full cell per 16 cycles.
     - ``link:turn`` (no overrun with every cell taken in its 16th cycle),
       ``link:turn_late`` (overruns one cycle later, each counted), ``link:overrun``,
       ``ctrl_engine:flood``, ``rxcheck:*`` (eight receivers with the grant check at
       back-to-back cells), ``reasm:crowded`` and ``reasm:cut_chains`` (the writer's
       turn with free granules in few banks and with the discard queue full),
       ``reseq_full:flood`` (an arrival waits at most one cycle for the resequencer's
       other work); the resequencer's output space still follows rebuild's rate
       (``doc/open_issues.rst``)
   * - V2
     - Reports only when the backlog moves by a grant. A steady flow whose arrivals
       match its grants keeps its demand within a grant of the last report, no report
       goes out, the destination's demand left runs out after one loop of grants and
       the source waits a round trip each time.
     - high
     - A VOQ also reports when a grant was applied since its last report, within the
       least spacing of ``ctrl.report_gap`` (3, 48 cycles). Demand is compared in whole
       grants, and a move to or from zero is urgent.
     - ``single`` and ``a2a_64`` of ``dv/sys_ci`` (delivered against offered, sources
       without dequeue tokens printed); ``ctrl:*`` check every report's contents
   * - V3
     - Control allowed its guaranteed 1 slot in 16 at full load. On 7 planes that
       leaves too few data slots for 64-byte packets at 400 Gb/s, so the plane-pull
       recovery target fails.
     - medium
     - Control cells are spaced per destination (``ctrl.spacing``, 352 cycles) and
       carry every message owed to it, so the four-adapter runs use at most 4 cells per
       352 cycles. The link transmitter asserts that no idle or unowed control cell
       takes the slot of a sendable data cell.
     - ``a2a_64`` and ``a2a_skew_237`` of ``dv/sys_ci`` (control share printed per
       link); the plane pull at full load with 64-byte packets is not run
   * - V4
     - The round-trip budget left out the control hold and the wait for a control
       slot, which bring 2 us skew to about 3,000 cycles and 128 grants, the whole
       proposed cap.
     - medium
     - Hold and slot wait are stages of the budget (credit note, section Loop budget,
       2,907 cycles at 2 us skew). A control cell takes the next owed slot of any live
       plane. ``ecs.source_cap`` and ``ctrl.grant_cap`` reset to 160.
     - ``a2a_skew_237`` and ``single`` of ``dv/sys_ci``, printing the measured round
       trip beside the budget
   * - V5
     - A forged grant within the cap gives a source credit that no reservation covers.
       Behind a paused port its cells take granules reserved for other sources'
       credited cells, which are then dropped.
     - medium
     - A grant check ahead of the cell writer drops and counts a data cell whose
       ``credit_cum`` lies beyond the grant bytes issued to its context, judged from
       the cell's header beat while the cell fills. A report ahead of the grants issued
       by more than the catch-up limit starts a resync of that class alone, counted, so
       the flow returns without software.
     - ``ecs_water:forged_pause``, ``ecs_water:forged_far`` and ``resync:far_class`` in
       the units, ``link:*`` and ``rxcheck:*`` for the check at the header beat, the
       credit message model with three forged grants and the class resync, and
       ``sys_ci:forged``, ``sys_ci:forged_far`` and ``sys_ci:forged_pause`` at the top
   * - V6
     - Every flush uses up a sequence number even while an earlier one is owed, so
       back-to-back flushes make as many gaps, and past 4,096 the next cell is out of
       window.
     - low
     - A flush while a number used up by an earlier flush is still owed, with no cell
       sent since, uses up none.
     - ``spray:flush_twice`` and ``spray:flush_burst`` (40 bursts of 2 to 8 flushes,
       one gap each), ``ctrl:loop`` and ``ctrl:lossy``; ``sys_ci:flush``
   * - V7
     - The two CI limits disagree. Thirty minutes on 8 cores is 240 core-minutes and 90
       minutes on 2 cores is 180, and the CI script took about 70 minutes on 8 cores,
       most of it in the system short set run in both simulators, whose Verilator model
       was compiled at ``-O0``.
     - low
     - One budget of 90 minutes on 2 cores (about 25 on 8), proofs and mutation runs
       included. The system top is built once, at ``-O1`` for its fast code, each short
       system run runs in one simulator in CI and in both in ``make test-system``, and
       runs with short plane delays start traffic sooner after reset
       (``doc/system_test.rst``, section CI budget). Event-driven runs start while the
       Verilator models build, unit models are compiled at ``-O1`` for their fast code,
       and the undecided credit proof has a limit of 120 s (``doc/coverage.rst``,
       section CI run).
     - the CI script run on 2 cores of a clean clone: 88 minutes (``doc/coverage.rst``,
       section CI run)
