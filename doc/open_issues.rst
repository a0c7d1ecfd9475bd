Open issues
===========

These notes hold the detail behind the known issues of the README: the runs that fail or
were not run, the targets still missed and the weaknesses found by tests, probes or
reasoning. Each figure names the run that measured it. A run listed here stays in its
suite, and the test runner reports it as an expected failure.

Short system runs
-----------------

The short set (``dv/sys_ci``) runs in ``make test``, each run in one simulator, and in
both simulators in ``make test-system``. On this landing's RTL ``make test`` passed every short
run but those listed in the README, each a target miss with no loss.

``sys_ci:single``
   One flow delivers 392.8 of 400 Gb/s in Verilator with no loss. On an earlier landing
   the source's VOQ had cells but no dequeue token in 19.7 % of its cycles, so the flow
   waits for credit. The full-length run passed in both simulators on the last landing.

``sys_ci:load90``
   At 90 % load the p99 delay above the ideal switch of classes 4 and 5 is 3.10 and
   3.01 us in Verilator against 3 us, with no loss. The class that misses moves from run
   to run and the mean over the classes has not risen, so the figure sits at the target
   rather than moving with one change. The full-length run misses in both simulators
   (Full-length system runs).

``sys_ci:a2a_skew_237``
   All-to-all at 237 bytes with plane delays spread from 0 to 1,150 cycles (2 us)
   delivers 1,526.1 of 1,600 Gb/s (95.4 %) with no loss or refusal. A probe of the
   destinations on an earlier landing showed them wanting to grant in only 670 to 780 of
   3,000 cycles, while in 94 to 96 % of the cycles in which a VOQ held cells without a
   token its destination had no demand left for that context. The loop is short of
   demand, not of grants (credit note, section on the 2 us skew shortfall).

``sys_ci:pull_jumbo``
   With plane 5 pulled at full load under 9,216-byte packets, 1,169.8 of 1,200 Gb/s
   (97.5 %) is delivered from 20 us after the pull to the end of the short window, with
   no loss, against 99 %. The run passed at 100.4 % on the last landing. Which of this
   landing's changes moved it was not analysed.

Full-length system runs
-----------------------

The full-length runs were not run on this landing's RTL, and the runs added with it
(``plane_rejoin`` and the port tests) have no full-length figure. The table is of the
last landing. We ran every full-length run of ``dv/sys/runs`` in both simulators on that RTL, six at a time, through the runner of ``make test-system`` with each run's own
seed (``+verilator+rand+reset+2`` in Verilator) and a wall-clock limit of 3,600 s. A run
took 35 to 128 s. No run counted a receive overrun, a stash overflow or a lost packet
with no fault injected, and the only control overruns were those of the flood in
``ctrl_flood`` (418 and 364 against floors of 378 and 326). Every run that fails misses a
throughput or delay target with no loss.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - run
     - Verilator
     - event-driven simulator
     - cycles (Verilator, event-driven)
   * - ``sys:a2a_64``
     - pass
     - pass
     - 26,885, 26,885
   * - ``sys:a2a_65``
     - pass
     - pass
     - 26,885, 26,885
   * - ``sys:a2a_237``
     - pass
     - pass
     - 26,629, 26,885
   * - ``sys:a2a_1500``
     - pass
     - 1,538.5 of 1,600 (96.2 %)
     - 27,141, 29,445
   * - ``sys:a2a_9216``
     - 1,552.3 of 1,600 (97.0 %)
     - 1,438.4 of 1,600 (89.9 %)
     - 44,701, 50,077
   * - ``sys:a2a_imix``
     - pass
     - pass
     - 26,885, 26,885
   * - ``sys:converge``
     - pass
     - pass
     - 26,885, 26,885
   * - ``sys:latency``
     - pass
     - pass
     - 27,354, 27,354
   * - ``sys:reset_one``
     - pass
     - pass
     - 43,170, 43,426
   * - ``sys:rand_init``
     - pass
     - pass
     - 26,760, 26,929
   * - ``sys:host_errors``
     - pass
     - pass
     - 26,885, 26,885
   * - ``sys:xoff``
     - pass
     - pass
     - 29,177, 31,548
   * - ``sys:pause``
     - pass
     - pass
     - 27,653, 29,189
   * - ``sys:faults``
     - pass
     - pass
     - 53,426, 53,682
   * - ``sys:fault_mix``
     - pass
     - pass
     - 30,986, 28,426
   * - ``sys:ctrl_loss``
     - pass
     - 1,569.0 of 1,600 (98.1 %)
     - 28,682, 29,450
   * - ``sys:plane_pull``
     - pass
     - pass
     - 43,426, 43,938
   * - ``sys:skew``
     - 1,572.3 of 1,600 (98.3 %)
     - 1,582.6 of 1,600 (98.9 %)
     - 34,900, 34,900
   * - ``sys:load90``
     - p99 class 7 3.172 us
     - p99 class 6 3.548 us, class 7 3.937 us
     - 52,141, 52,141
   * - ``sys:single``
     - pass
     - pass
     - 26,885, 26,885
   * - ``sys:single_skew``
     - 391.0 of 400 (97.7 %)
     - 391.0 of 400 (97.7 %)
     - 34,900, 34,900
   * - ``sys:flush``
     - pass
     - pass
     - 29,194, 29,194
   * - ``sys:overload``
     - pass
     - pass
     - 32,517, 62,213
   * - ``sys:pack_edge_228``
     - pass
     - pass
     - 26,629, 26,885
   * - ``sys:pack_edge_110``
     - pass
     - pass
     - 26,885, 26,885
   * - ``sys:fault_pull``
     - pass
     - pass
     - 44,642, 45,922
   * - ``sys:pull_jumbo``
     - pass
     - pass
     - 35,669, 37,461
   * - ``sys:flap``
     - pass
     - pass
     - 74,703, 74,444
   * - ``sys:forged``
     - pass
     - pass after the testbench fix below (failed before it)
     - 34,410, 34,410
   * - ``sys:flush_grant``
     - pass
     - pass
     - 35,154, 35,666
   * - ``sys:grant_beyond``
     - pass
     - pass
     - 34,386, 35,154
   * - ``sys:a2a_skew_64``
     - 1,541.8 of 1,600 (96.4 %)
     - 1,561.1 of 1,600 (97.6 %)
     - 35,412, 34,900
   * - ``sys:a2a_skew_65``
     - 1,570.4 of 1,600 (98.2 %)
     - 1,573.8 of 1,600 (98.4 %)
     - 34,900, 34,900
   * - ``sys:a2a_skew_237``
     - 1,553.2 of 1,600 (97.1 %)
     - pass
     - 35,156, 34,644
   * - ``sys:a2a_skew_1500``
     - pass
     - 1,546.7 of 1,600 (96.7 %)
     - 34,900, 35,924
   * - ``sys:a2a_skew_9216``
     - 1,548.0 of 1,600 (96.7 %)
     - 1,415.6 of 1,600 (88.5 %)
     - 52,716, 60,652
   * - ``sys:share``
     - pass
     - pass
     - 34,489, 34,233
   * - ``sys:seq_wrap``
     - pass
     - pass
     - 62,303, 62,815
   * - ``sys:mc_mix``
     - pass
     - pass
     - 27,965, 27,965
   * - ``sys:mc_r5``
     - pass
     - pass
     - 27,965, 27,965
   * - ``sys:mc_rewrite``
     - pass
     - pass
     - 27,965, 27,965
   * - ``sys:mc_refuse``
     - pass
     - pass
     - 65,648, 36,208
   * - ``sys:mc_pull``
     - pass
     - pass
     - 29,506, 29,506
   * - ``sys:mc_rate_64``
     - pass
     - pass
     - 28,477, 28,477
   * - ``sys:mc_rate_1500``
     - pass
     - pass
     - 31,549, 31,549
   * - ``sys:ctrl_flood``
     - pass
     - pass
     - 26,648, 27,928
   * - ``sys:forged_far``
     - pass
     - pass
     - 34,386, 34,898
   * - ``sys:forged_pause``
     - pass
     - pass
     - 48,466, 48,466

The three losses with no fault injected of the last landing's event-driven runs are
fixed:

* ``sys:a2a_64`` and ``sys:load90`` each lost packets after one receive overrun. A probe
  of ``a2a_64`` showed the cell writer held in the 160 cycles before the overrun, by
  rebuild's output space (0.45 items a cycle taken) and by runs of up to 9 reports that
  went ahead of arrivals in the resequencer's select stage. Arrivals now take two turns
  for each report, due timer, cascade start or flush while both wait, reports wait in a
  16-entry queue, and the control-cell engine delivers a report only while that queue
  has room (resequencer note, section Timing). ``reseq_full:flood`` fails with the old
  select in a copy (an arrival waited 14 cycles, a link burst 117) and passes on the new
  (1 and 11 cycles).
* ``sys:a2a_skew_9216`` lost 2 jumbo packets when a set of the resequencer's table and
  its stash were full. The four contexts of a destination start together, and the old
  set function moved their windows apart by only 64 or 128 sets. The table now has four
  ways a bank and a set function that spreads every context bit, so up to four contexts
  holding cells within 2,044 numbers of next expected never fill a set (resequencer
  note, section Table and stash). ``reseq_full:skew_fill`` fails on the old table at
  about 270 cells per context and passes on the new with the stash empty.

``sys:forged`` failed in the event-driven simulator on the testbench as it stood: a packet
of the flow named by the forged report past the grants (0->1 class 1) was lost while
already in the fabric, which the credit note allows (class resync, adoption after a
forged report), but the testbench tolerated only that flow's packets not yet accepted.
It now also tolerates the flow's packets in the fabric, and the run passes with its own
seed (34,410 cycles).

The throughput misses at 1,500 and 9,216 bytes, at 2 us skew and in ``ctrl_loss`` in the
event-driven simulator show the same pattern: the destinations lack the demand that the
waiting sources hold (credit note, section on the 2 us skew shortfall). A probe copy of
the testbench in ``ctrl_loss`` showed VOQs with cells and no dequeue token in 35 to 40 %
of VOQ-cycles, with the destination holding no demand for that context in 85 to 91 % of
them, never short of buffer and never paced, and the same seed without control faults
delivered the same rate. The two simulators draw different random streams from one seed,
so the gap between them at one seed is not explained by the RTL. The p99 delay of
``load90`` sits at the target: seven classes at 2.25 to 2.94 us and class 7 at 3.17 us in
Verilator, and classes 6 and 7 at 3.55 and 3.94 us in the event-driven simulator.

``sys:host_errors`` hung on the testbench of the last landing. A source whose last packet
had no end left it open with no start after it, as the interface specification requires
(section Host errors), so the tail of the packet before it waited in the same open cell.
A source that stops after such a packet now sends one good packet to close it.

Two runs check less than their names say. At 1e-5 per cell ``sys:faults`` expects fewer
than one corrupt cell in its window, and ``sys:ctrl_loss`` at 1e-3 draws one or two
control drops and corruptions. Neither rate was changed. ``sys:xoff`` checks the xoff
bound and loss, not throughput. The multicast runs count every copy as delivered, so they
deliver more than the sources offer.

Proofs, coverage and mutants
----------------------------

``formal:credit-prove``
   Undecided. The harness states the per-VOQ invariants (the lane's credit covers the
   first tokened cells, the token counts agree, the mirror and the held updates are a
   prefix of the VOQ's cells), which pass as concurrent SVA in both simulators, and the
   base case of the induction passes in about 10 s. The one-step induction query did not
   finish in 15 minutes with Yices or 24 with Bitwuzla, and abc pdr reached frame 10 in
   30 minutes with 5 of the 15 assertions proved (``doc/formal.rst``). Whether an
   invariant is missing or the query is only too slow is not known. The task has a limit
   of 120 s in ``make formal`` and ends as a time-out.

Every cover point but ``c_ret_class_moved`` of ``chb_spray`` is hit in ``make test``. That
one needs a link to turn its offer to its other blocked cell in the cycle in which the
spray takes it, and no Verilator run, nor seeds 21 to 26 of three hand-back runs of
``dv/unit/spill``, reached it. ``c_split_write`` (``chb_reasm_writer``, a
cell written over two cycles) is reached only by cells beyond the credit figure
(``reasm:split_beyond``), and ``reasm:split_credit`` checks that no cell within the
figure is split (``doc/coverage.rst``). The cover point that the sizing of the
reassembler's queues rules out is an assertion with its reason (``a_spare_before_head``).

Mutation rows 20, 31 and 32 are shown equivalent by the equivalence check of ``make
mutants``, and rows 17 and 19 are waived (``doc/coverage.rst``).

Timing and layout
-----------------

``synth:block``
   ``make synth`` of the whole block at full size misses the clock by 162 ps, in the VOQ
   manager's admission decision (``u_voq_mgr.u_admit.req_q`` to the class counts
   ``priv_q`` and ``shr_q`` and the reservation counts ``pend_cnt_q``). The decision takes
   the reserve left to a request's class, the fit of both lanes and the new counts in one
   cycle, and its counts are 15 bits wide at full size against 11 in the pnr build,
   where the unit meets. From a port, ``host_tx_ready_i`` into the egress scheduler's
   round-robin base misses by 10 ps. Synthesis shows four paths of each kind, so smaller
   misses are not known. Neither path was changed (``doc/timing.rst``, Whole block).

``pnr:units``
   ``chb_reasm`` misses in ``make pnr``: its last layout routed every net with no DRC
   violation but missed setup at the slow corner by 5.3 ps (the cell writer to the write
   pins of a buffer RAM tile, across a die of 667 um) and hold at the fast corner by
   1.1 ps, and its proof did not finish. A trial with a write register in front of each
   buffer bank missed setup by 91.9 ps, from the writer's cell register through the byte
   shift and bank select to those registers, and was not kept. Splitting the byte shift
   into its own stage, or a placement that keeps the buffer's tiles beside the writer,
   was not tried. ``chb_ctrl_engine`` misses setup at the slow corner by 441.5 ps and
   hold at the fast corner by 1.5 ps, in the receive queue's writes and the transmit
   side's message decision. A change that registered those writes and chose the
   destinations a cycle ahead passed layout, but let links send up to 19 cells between
   two control cells in ``sys_ci:share`` against the share of one in 16, and was taken
   back. The other 14 units pass (``doc/timing.rst``, Layout).

Weaknesses
----------

* **Grant messages sent again, and a sync bit set after a new grant.** The message
  checks at fabric entry (``sys:ctrl_pack``, ``sys_ci:ctrl_burst``) see a grant count go
  out a second time without ``sync`` about once in a short run, in every run that has
  the checks on. A receiver counts the repeat as a stale grant and nothing else changes.
  The credit note says that each context with a new grant gets one grant message, but not
  what happens to a grant issued while the engine reads its context, so the repeat is
  printed and not failed. In ``sys:ctrl_pack`` a sync grant also carried a count that no
  grant message had carried, which the definition of ``sync`` rules out. The sync bit only
  keeps a repeated count out of ``grant_stale``, so no credit is lost. Not analysed in the
  RTL.
* **Readies that follow valids of other ports.** In ``chb_egress_credit``,
  ``rsy_op_ready_o`` follows ``rsy_op_valid_i`` and ``report_valid_i``, and
  ``rsy_rel_ready_o`` follows ``rsy_rel_valid_i`` and ``done_valid_i``, in the same cycle,
  because reports and dones take their lanes first. Such a path spends the budgets of
  both ports in one cycle. It meets timing in the unit's layout (``doc/timing.rst``,
  Layout). Found in layout, not changed.
* **Reassembler intake.** Bank choice and discard reclaim can no longer hold the cell
  writer while credit holds. The six-granule step is an argument checked at one fill
  (``reasm:crowded``, ``reasm:cut_chains``), not a proof. Rebuild's pace no longer
  reaches the writer: the intake queue takes the resequencer's items every cycle and
  holds every handle plus one gap item per context (``reasm:turn_packed``), and the
  resequencer's lookup lane stops one item before arrivals do on output space
  (``reseq_full:cascade``). The queue could still fill after a long run of lost cells
  while rebuild is far behind. Found by reasoning, and no run reaches it.
* **Resequencer valid bits.** The table's valid bits (``u_table.valid_q``) are flops,
  8,192 of them at full size, read by index. Storage of that size should be a RAM behind
  the wrapper. They are flops so that reset clears them at once and a lookup reads them
  in its compare cycle. Not changed.
* **Credit in the proof build.** The worst-bank figure of the proof build is 48
  granules, below one grant of 66, so a proof-size top could never issue a grant. No test
  runs a proof-size top; the proofs take units alone.
* **Control intake.** The control receive queue holds 8 cells and is served at one full
  cell per 16 cycles, twice the guaranteed share of the eight links. A longer flood
  drops cells, each counted as a control overrun (``ctrl_engine:flood``,
  ``sys_ci:ctrl_flood``). The flood run checks the overrun count by bounds, because the
  stale-message counters also count real messages reordered across planes.
* **Pair resync.** One serve or adoption runs at a time, class by class, so a reset
  adapter in a 256-adapter system needs about 255 times 8 operations after the quiet
  time. Commits go to two peers at a time through answer slots, so no answer is dropped,
  and the serial adoptions set the pace: about 152,000 cycles for 255 peers
  (``resync_pnr:many_255``). A report too far ahead now resyncs its own class alone, one class resync at a
  time per adapter.
* **Adoption after a forged report.** Found by reasoning, not fixed (credit note, Class
  resync). When the report itself was forged, adoption moves the grants issued back to
  the source's real count, so grants still in flight arrive with no reservation behind
  them and their cells are dropped as ``grant_drop`` until the next report catches up.
  Setting the release position at adoption releases nothing at the reservation unit, so
  the grants the context had reserved stay counted against the source's cap and the
  free buffer, which also holds for the resync of a silent source.
* **Resequencer lookup lane.** A move of a context with nothing stored now takes one
  step, and a cascade ends when the stored count reaches zero (``reseq:move_flush``,
  ``reseq:move_timer``, and the pipeline model ``model/reseq.m``). With cells stored far
  ahead, a skip cascade still walks up to the last stored cell and holds the lane for up
  to 4,098 cycles (the bound table of ``doc/resequencer.rst``). The pipeline model has
  one context, so the waits of other contexts for the lane, and with them the rows of
  that table for a waiting context, are not model-checked. It also leaves out the
  select order of the arrival lane (``doc/protocol_models.rst``).
* **Urgent report order.** Found while writing ``ctrl:urgent_order``. A normal build can
  take an urgent destination's messages while its urgent entry stays queued, and in its
  spacing that stale entry holds back the next urgent destination until a refresh lets a
  normal build serve it. With refresh on, 6 of 40 seeds waited 184 to 211 cycles, within
  the one spacing that the loop budget allows.
* **Catch-up step.** A report ahead of the grants issued is caught up by at most 16
  grants (``CatchMax``), independent of the cap of 160. Cells that spend forged credit
  are dropped on arrival by the check against the grants issued.
* **Forged grants at the top.** No bound is stated for how long a flow takes to return
  after the class resync that a report too far ahead starts (2,424 cycles in
  ``forged_far``, event-driven simulator).
* **Control share.** At full load in the four-adapter runs control stays under 1 slot in
  32 in the runs measured alone (2.0 to 2.7 %), and four links of ``a2a_64`` carried
  3.2 % at the earlier spacing of 288 cycles.
* **Fault rate of the system runs.** At 1e-5 corrupt cells per link a full-length run
  sees about one corrupt cell, so exact counting of corrupt cells rests mostly on
  ``fault_mix`` (1e-4 of each kind) and on the forged and pulled cells of the fault
  tests.
* **Resequencer loss inference.** Evidence bits clear whenever next expected moves, so a
  gap whose later cells all arrived before next expected reached it, from a source whose
  window is then full, is skipped only by its gap timeout.
* **Inference after a hand-back.** A link flags all its data cells for one gap timeout
  after it hands back a cell, whatever their flow, so a cell lost in that time from any
  flow that uses the plane is skipped by its gap timeout rather than by inference. A
  handed-back cell that waits longer than the flag window for a link to take its class
  can still be inferred lost.
* **Egress length bound.** The egress scheduler charges a requested packet at the
  longest packet its queue has held since it was last empty, so a queue that mixes short
  and long packets and never empties gets fewer packets in flight (110 bytes per cycle
  in ``egress_sched:imix``).
* **Reassembler bursts.** Packed 64-byte packets leave in bursts at 1.44 packets per
  cycle against 2 (``reasm:perf64_burst``), 1.8 without packing, because a third of them
  take two granules and two granule reads a cycle cap the output.
* **Low-buffer watermark.** Tested in the egress credit scheduler alone
  (``ecs_water:directed``, ``ecs_water:high_water``) and, for watermarks above the idle
  buffer, at the top (``sys_ci:low_water_12175``, ``sys_ci:low_water_65535``). The jumbo incast of design review R2 has not been run at the
  top level.
* **Stall of a silent source's flows.** The resync of a silent source now waits a quiet
  time before its hello, so the source's flows to this adapter get no grant for about
  one quiet time longer than before (``sys_ci:silent_resync`` resynced 5,776 cycles
  after the silent source was seen, against 1,102 without the wait). A source that
  resumes with heavy backlog meanwhile can fill its VOQ and drop at ingress, where
  the drops are counted.
* **Spread of handed-back cells.** Each cell a link hands back leaves on another plane
  than its decision, so after h hand-backs of a flow its cells on the wire per live plane
  differ by up to 1 + 2h (``doc/voq_spray.rst``). The balance property holds for
  decisions. The path from a link's hand-back through the spray's held cell into another
  link's queue crosses units and is timed only by the synthesis of the whole top. The control-cell engine still places control cells on a link in a long stall,
  where they wait for the PCS. With the link transmitters driving the hand-back ports,
  the progress proof finds a wait of 74 cycles, in which a handed-back cell takes one
  turn of the flow's link (``doc/formal.rst``, case F5). A bound of 74 is checked only
  to depth 82 and no unbounded proof was found, so a flow's wait behind handed-back cells
  has no proven bound. The proved bound of 67 holds only with the hand-back ports tied
  off.
* **Strict preference and rounds.** A flow that is not preferred, with one or two planes
  left in its round, waits as long as a preferred flow keeps requesting those links
  (eight lost decisions in a row in ``spray:flush``). The specification allows it; no
  bound on that wait is stated.
* **Round state in flops.** The spray's round sets (``used_q``) are 16,384 flops at full
  size. Every slot reads one bit of every flow, so they are not read by index and cannot
  sit in a RAM behind the wrapper.
