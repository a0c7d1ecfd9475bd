Open issues
===========

These notes hold the detail behind the known issues of the README: the runs that fail or
were not run, the targets still missed and the weaknesses found by tests, probes or
reasoning. Each figure names the run that measured it. A run listed here stays in its
suite, and the test runner reports it as an expected failure.

Short system runs
-----------------

The short set (``dv/sys_ci``) runs in ``make test``, each run in one simulator, and in
both simulators in ``make test-system``. On this RTL ``make test`` passed every short
run but the four below. The runs that failed after the last landing's merges now pass.
``flap`` lost its late cells when the link transmitter began to take back a data cell
whose first beat a pulled plane had not taken (``doc/link.rst``). ``forged`` passes with
the class resync and ``load90`` in Verilator. ``mc_refuse`` passes with the test's VOQ
limit raised above the backlog a copy VOQ holds while it waits for credit. ``a2a_64``,
``flap``, ``forged``, ``host_errors``, ``load90`` and ``mc_refuse`` also passed alone in
the event-driven simulator.

``sys_ci:a2a_64``
   All-to-all at 64 bytes over four adapters delivers 1,582.0 of 1,600 Gb/s (98.9 %) in
   Verilator, with no loss, no receive overrun and no control overrun, against 99 %. The
   same run passes in the event-driven simulator, and the full-length run passes in
   Verilator at 1,600.8 Gb/s. The receive overrun that lost four packets on the last
   landing is gone: the grant check now judges a cell from its header beat while the
   cell fills, and ``dv/unit/rxcheck``, wired to the old check in a copy, lost 257 of
   3,200 cells as overruns. Where the missing 1.1 % goes in the short window was not
   analysed.

``sys_ci:single``
   One flow delivers 391.6 of 400 Gb/s in Verilator with no loss (393.3 in the
   event-driven simulator before the last fixes). The source's VOQ had cells but no
   dequeue token in 19.7 % of its cycles, so the flow waits for credit. The full-length
   run passes at 399.7 Gb/s.

``sys_ci:a2a_skew_237``
   All-to-all at 237 bytes with plane delays spread from 0 to 1,150 cycles (2 us)
   delivers 1,520 of 1,600 Gb/s (95.0 %) with no loss or refusal. A probe of the
   destinations showed them wanting to grant in only 670 to 780 of 3,000 cycles, never
   held back by the free buffer, the watermark or pacing, while in 94 to 96 % of the
   cycles in which a VOQ held cells without a token its destination had no demand left
   for that context. The loop is short of demand, not of grants: a destination hears of
   new backlog up to one spacing (352 cycles) plus one control plane delay after it
   arrives. A warm-up of 6,000 cycles instead of 1,500 gave 94.1 %. Third attempt at
   this figure, with no RTL change (credit note, section on the 2 us skew shortfall).

``sys_ci:fault_pull``
   With 1e-5 corrupt cells, control-cell loss and plane 5 pulled at full load, the rate
   before the pull is 1,550 Gb/s in the short window and is back 4.8 us after the pull,
   but 99 % of 1,600 Gb/s is not reached, and the window ends about 7 us after the pull,
   short of the 20 us the target allows. The full-length run passes, back at 99 % of
   1,600 Gb/s 5.45 us after the pull. The mismatch of the last landing (12 sequence
   numbers that never reached a plane against 8 cells dropped) came from a data cell
   held in a pulled link's beat register, neither sent nor counted. The link now takes
   it back and counts it (``link:plane_held``), and the run reports no mismatch.

Full-length system runs
-----------------------

We ran every full-length run of ``dv/sys/runs`` in Verilator on this RTL, five at a time,
with each run's own seed and ``+verilator+rand+reset+2``, and ``host_errors`` later on its
own. None counted a receive overrun, a control overrun or a packet lost with no fault
injected. The runs in the event-driven simulator follow the first table.

.. list-table::
   :header-rows: 1
   :widths: 22 10 30 14 12

   * - run (Verilator)
     - result
     - delivered of offered (Gb/s)
     - cycles
     - cycles per second
   * - ``sys:a2a_64``
     - pass
     - 1,600.8 of 1,600
     - 26,885
     - 101
   * - ``sys:a2a_65``
     - pass
     - 1,600.3 of 1,600
     - 26,885
     - 94
   * - ``sys:a2a_237``
     - pass
     - 1,602.3 of 1,600
     - 26,629
     - 99
   * - ``sys:a2a_1500``
     - pass
     - 1,600.8 of 1,600
     - 27,141
     - 100
   * - ``sys:a2a_9216``
     - fail
     - 1,553.8 of 1,600
     - 44,701
     - 130
   * - ``sys:a2a_imix``
     - pass
     - 1,602.9 of 1,600
     - 26,885
     - 307
   * - ``sys:converge``
     - pass
     - 361.8 of 360
     - 26,885
     - 322
   * - ``sys:latency``
     - pass
     - -
     - 27,354
     - 317
   * - ``sys:reset_one``
     - pass
     - -
     - 43,426
     - 415
   * - ``sys:rand_init``
     - pass
     - -
     - 26,571
     - 641
   * - ``sys:host_errors``
     - pass, after a testbench fix
     - -
     - 26,885
     - 871
   * - ``sys:xoff``
     - pass
     - -
     - 29,433
     - 600
   * - ``sys:pause``
     - pass
     - -
     - 27,653
     - 568
   * - ``sys:faults``
     - pass
     - 1,600.4 of 1,600
     - 53,426
     - 496
   * - ``sys:fault_mix``
     - pass
     - -
     - 28,426
     - 500
   * - ``sys:ctrl_loss``
     - pass
     - 1,594.8 of 1,600
     - 28,682
     - 489
   * - ``sys:plane_pull``
     - pass
     - -
     - 43,426
     - 474
   * - ``sys:skew``
     - fail
     - 1,572.5 of 1,600
     - 34,900
     - 519
   * - ``sys:load90``
     - fail
     - -
     - 52,141
     - 351
   * - ``sys:single``
     - pass
     - 400.3 of 400
     - 26,885
     - 616
   * - ``sys:single_skew``
     - fail
     - 391.0 of 400
     - 34,900
     - 428
   * - ``sys:flush``
     - pass
     - -
     - 28,682
     - 404
   * - ``sys:overload``
     - pass
     - -
     - 33,029
     - 310
   * - ``sys:pack_edge_228``
     - pass
     - -
     - 26,629
     - 281
   * - ``sys:pack_edge_110``
     - pass
     - -
     - 26,885
     - 354
   * - ``sys:fault_pull``
     - pass
     - -
     - 44,642
     - 357
   * - ``sys:pull_jumbo``
     - pass
     - -
     - 35,413
     - 473
   * - ``sys:flap``
     - pass
     - -
     - 74,447
     - 432
   * - ``sys:forged``
     - pass
     - -
     - 34,410
     - 473
   * - ``sys:flush_grant``
     - pass
     - -
     - 35,154
     - 445
   * - ``sys:grant_beyond``
     - pass
     - -
     - 34,386
     - 428
   * - ``sys:a2a_skew_64``
     - fail
     - 1,541.5 of 1,600
     - 35,412
     - 410
   * - ``sys:a2a_skew_65``
     - fail
     - 1,573.1 of 1,600
     - 34,900
     - 396
   * - ``sys:a2a_skew_237``
     - fail
     - 1,553.2 of 1,600
     - 35,156
     - 384
   * - ``sys:a2a_skew_1500``
     - pass
     - 1,591.6 of 1,600
     - 34,900
     - 426
   * - ``sys:a2a_skew_9216``
     - fail
     - 1,551.3 of 1,600
     - 52,716
     - 419
   * - ``sys:share``
     - pass
     - -
     - 33,977
     - 400
   * - ``sys:seq_wrap``
     - pass
     - -
     - 61,791
     - 465
   * - ``sys:mc_mix``
     - pass
     - -
     - 27,965
     - 451
   * - ``sys:mc_r5``
     - pass
     - -
     - 27,965
     - 474
   * - ``sys:mc_rewrite``
     - pass
     - -
     - 27,965
     - 519
   * - ``sys:mc_refuse``
     - fail
     - -
     - 29,808
     - 443
   * - ``sys:mc_pull``
     - pass
     - -
     - 29,506
     - 380
   * - ``sys:mc_rate_64``
     - pass
     - -
     - 28,477
     - 348
   * - ``sys:mc_rate_1500``
     - pass
     - -
     - 31,549
     - 330
   * - ``sys:ctrl_flood``
     - pass
     - -
     - 26,648
     - 287
   * - ``sys:forged_far``
     - pass
     - -
     - 34,130
     - 358
   * - ``sys:forged_pause``
     - pass
     - -
     - 48,466
     - 462

The runs that fail:

* ``sys:a2a_9216`` (97.1 %), the skewed all-to-all runs at 64, 65, 237 and 9,216 bytes
  (96.3 to 98.3 %), ``sys:skew`` (IMIX at 2 us skew, 98.3 %) and ``sys:single_skew``
  (391.0 of 400 Gb/s) miss 99 % with no loss. At 2 us skew the cause is the shortage of
  demand at the destinations described above. At 9,216 bytes destination 0 issued
  fewer grants than the others on the credit-loop branch, which was not looked into.
* ``sys:load90`` has class 7 at 3.16 us above the ideal switch against 3 us, the other
  classes at 2.18 to 2.91 us.
* ``sys:mc_refuse`` refused copies to the uncongested adapters 1 and 2 (group 9, class
  1) in the run of the table. Each refusal matched one admission refusal of VOQ 0->1 or
  0->2 class 1 with 57 to 63 cells queued against the test's VOQ limit of 64, as the
  admission rule of ``doc/voq_spray.rst`` requires: a VOQ at about 61 Gb/s holds about
  60 cells while it waits one report spacing and one loop round trip for credit. The
  test now sets the limit to 256, and the full-length run then passes in both
  simulators (456 and 460 copies refused, all to adapter 3).

In the event-driven simulator we ran the twenty throughput and recovery runs on the same
RTL, four at a time (``a2a_*``, ``converge``, ``single``, ``single_skew``, ``load90``,
``skew``, ``fault_pull``, ``pull_jumbo``, ``plane_pull`` and ``latency``). ``a2a_65``,
``a2a_237``, ``a2a_imix``, ``a2a_skew_237``, ``converge``, ``single``, ``latency`` and
the three pull runs passed. The throughput misses were 96.2 % for ``a2a_1500``, 89.9 %
for ``a2a_9216``, 96.7 to 98.9 % for the other skewed runs and 391.0 Gb/s for
``single_skew``, all with no loss.

Two runs lost packets with no fault injected after one receive overrun each:
``sys:a2a_64`` at adapter 1 (4 packets of 1->1) and ``sys:load90`` at adapter 3 (2
packets of 0->3 class 6). So the receive slots can still overflow in the event-driven
simulator, although the grant check no longer adds to the wait. The suspect, found by
reading and not shown by a run, is the resequencer's arrival port. Its select stage
takes every report into a holding register that goes ahead of arrivals in the next
cycle, and a control cell can carry 14 reports, so a burst of reports can hold the
writer's arrivals for up to 14 cycles on top of its own turn. The writer absorbs about 8
cycles of such a stall, and the receive slots cover 16. A bound needs the reports to
yield to arrivals (a small report queue with arrivals first), sized from the control
engine's rate of one full cell per 16 cycles. Not built.

A third run, ``sys:a2a_skew_9216``, lost 2 jumbo packets at adapter 3 in the
event-driven simulator with no fault injected and no receive overrun: the resequencer's
store was full twice (``stash_full``), so two cells were dropped and skipped as gaps.
At 2 us skew a flow's cells can arrive far out of order, and with 9,216-byte packets the
store did not hold them. Its sizing against the skew was not analysed.

We ran the other 27 full-length runs in the event-driven simulator on the RTL of the
main branch, before the resequencer changes of this landing, two at a time on a shared
machine, with the seed and plusargs that ``make test-system`` gives each run. A run took
71 to 418 s. None counted a receive overrun, a stash overflow, a buffer or handle
shortage or a lost packet with no fault injected, and the only control overruns were
those of the flood in ``ctrl_flood`` (141 against a floor of 100).

.. list-table::
   :header-rows: 1
   :widths: 22 10 30 14 12

   * - run (event-driven simulator)
     - result
     - delivered of offered (Gb/s)
     - cycles
     - cycles per second
   * - ``sys:reset_one``
     - pass
     - -
     - 43,426
     - 124
   * - ``sys:rand_init``
     - pass
     - -
     - 26,996
     - 306
   * - ``sys:host_errors``
     - pass, after a testbench fix
     - -
     - 26,885
     - 372
   * - ``sys:xoff``
     - pass
     - -
     - 32,060
     - 133
   * - ``sys:pause``
     - pass
     - -
     - 29,189
     - 127
   * - ``sys:faults``
     - pass
     - 1,599.6 of 1,600
     - 53,682
     - 230
   * - ``sys:fault_mix``
     - pass
     - -
     - 28,682
     - 157
   * - ``sys:ctrl_loss``
     - fail
     - 1,571.9 of 1,600
     - 29,450
     - 80
   * - ``sys:flush``
     - pass
     - -
     - 28,938
     - 132
   * - ``sys:overload``
     - pass
     - -
     - 62,469
     - 377
   * - ``sys:pack_edge_228``
     - pass
     - -
     - 26,885
     - 265
   * - ``sys:pack_edge_110``
     - pass
     - -
     - 26,885
     - 191
   * - ``sys:flap``
     - pass
     - -
     - 74,444
     - 181
   * - ``sys:forged``
     - pass
     - -
     - 34,666
     - 211
   * - ``sys:flush_grant``
     - pass
     - -
     - 35,410
     - 174
   * - ``sys:grant_beyond``
     - pass
     - -
     - 35,154
     - 402
   * - ``sys:share``
     - pass
     - -
     - 33,977
     - 190
   * - ``sys:seq_wrap``
     - pass
     - -
     - 61,535
     - 317
   * - ``sys:mc_mix``
     - pass
     - -
     - 27,965
     - 208
   * - ``sys:mc_r5``
     - pass
     - -
     - 27,965
     - 412
   * - ``sys:mc_rewrite``
     - pass
     - -
     - 27,965
     - 291
   * - ``sys:mc_pull``
     - pass
     - -
     - 30,018
     - 330
   * - ``sys:mc_rate_64``
     - pass
     - -
     - 28,477
     - 230
   * - ``sys:mc_rate_1500``
     - pass
     - -
     - 31,549
     - 325
   * - ``sys:ctrl_flood``
     - pass
     - -
     - 27,928
     - 310
   * - ``sys:forged_far``
     - pass
     - -
     - 34,898
     - 324
   * - ``sys:forged_pause``
     - pass
     - -
     - 48,466
     - 321

``sys:ctrl_loss`` misses 99 % with no loss and exact counters. Its rate per destination
ran from 362.6 to 431.1 Gb/s and the mean packet delay was 1,482 cycles. The run drew
one corrupted control cell toward adapter 3 at cycle 12,182 and one dropped control cell
toward adapter 1 at cycle 23,366, while adapter 1 had been short from about cycle
12,300. Run as ``a2a`` at 1,500 bytes with the same seed and no control fault, the
system delivered 1,569.4 Gb/s with the same spread (360.5 to 431.6), so the control
faults play no part, and the miss is that of ``sys:a2a_1500`` in this simulator. The
credit-loop probes of that run, and of a copy of the testbench that adds them to
``ctrl_loss``, showed VOQs with cells and no dequeue token in 35 to 40 % of VOQ-cycles,
with the destination holding no demand for that context in 85 to 91 % of them, never
short of buffer and never paced: the shortage of demand described above. The mean loop
round trip was 725 to 764 cycles against the budget's worst case of 707. In Verilator
the same ``a2a`` run delivers 1,593.6 Gb/s and passes, with a similar share of waiting
VOQ-cycles (37 to 42 %) and a mean delay of 1,124 cycles against 1,491. The simulators
draw different random streams from one seed, so the gap between them is not explained.

``sys:host_errors`` hung on the testbench as it stood. Source 1's last packet had no
end, so with no start after it the segmenter kept it open (interface specification,
section Host errors), and the tail of the packet before it waited in the same open cell.
A source that stops after such a packet now sends one good packet to close it. With that
change the run passes with its own seed in both simulators (26,885 cycles, 871 cycles
per second in Verilator). Before it, the Verilator run failed for the same reason at
source 0, as far as its counters show: missing ends and packets accepted at adapter 0
and bad packets discarded at adapter 2 were each one short.

Two runs check less than their names say. At 1e-5 per cell ``sys:faults`` expects fewer
than one corrupt cell in its window, and with its own seed it drew none.
``sys:ctrl_loss`` drew one control drop and one corruption at 1e-3. Neither rate was
changed.

``sys:xoff`` checks the xoff bound and loss, not throughput. The multicast runs count
every copy as delivered, so they deliver more than the sources offer. The builds without
packing or multicast run their short ``mc_mix`` in the event-driven simulator only.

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

``coverage:cover``
   79 of 80 cover points are hit in ``make test``. ``c_split_write``
   (``chb_reasm_writer``) marks a cell written over two cycles because fewer banks are
   usable than it needs. Since granules come from the fullest banks and credit counts
   the smallest bank, no run reaches it. The three points missing on the last landing
   are hit by ``ctrl_engine:spacing``, ``ecs_water:catch_issue`` and
   ``ecs_water:pass_all``. The cover point that the sizing of the reassembler's queues
   rules out is an assertion with its reason (``a_spare_before_head``).

Mutation rows 20, 31 and 32 are shown equivalent by the equivalence check of ``make
mutants``, and rows 17 and 19 are waived (``doc/coverage.rst``).

Timing and layout
-----------------

``synth:segmenter``
   The segmenter misses 1,739 ps alone by 740 ps (``make synth TOP=chb_segmenter
   SYN_TOP_LIST=rtl/chb_pnr.f``, two threads). Placement is now planned a cycle ahead
   (Segmenter planning in ``doc/timing.rst``) and is off the worst paths, which gave
   -1,547, -1,069, -859 and -740 ps in turn. The worst path left runs in parse, from the
   input buffer through a beat's pieces to the address of the replication RAM. A further
   attempt, not merged, chose the replay read from registered state and worked out the
   request stage's three starts side by side. It left a path of -840 to -868 ps from the
   request stage's table through allocation's choice of victims into the group queue's
   read, which needs the busy entries and candidates registered a cycle ahead. Fifth and
   sixth attempts. The whole-block figure (-1,665 ps) is from before the planning stage.

``pnr:units``
   ``make pnr`` lays the block out unit by unit. ``chb_link_tx``, ``chb_link_rx``,
   ``chb_plane_health`` and ``chb_regs`` pass. ``chb_reseq`` does not route: detailed
   routing ends with 9,022 violations at the pin edges of its 88 register-file macros,
   also with a wider halo and a lower utilization. The other units were not laid out.

``gate-sim:top``
   The netlist test of the top (``syn/tb_gate.sv``) passes on the RTL but has not run on
   a netlist of the top. The unit test ``regs:map`` passed on the synthesized and routed
   netlists of ``chb_regs`` from unknown state.

Weaknesses
----------

* **Reassembler intake.** Bank choice and discard reclaim can no longer hold the cell
  writer while credit holds (``doc/reassembler.rst``): granules come from the banks with
  the most free granules, credit is given six times the smallest bank's free count above
  8, and discards wait in a queue that cannot fill (``reasm:crowded``,
  ``reasm:cut_chains``). The six-granule step is an argument checked at one fill, not a
  proof. The resequencer's arrival port now takes 8 waiting arrivals within 12 cycles
  whatever its reports, timers, starts and flushes do (``reseq_full:flood``), but it also
  holds arrivals while its output queue could overflow, and that queue is emptied by
  rebuild at two results a cycle. With packing a cell of 64-byte packets gives up to
  four results, so at the links' full cell rate rebuild has no margin, and that part of
  the 16-cycle bound still rests on the egress rate that credit allows. Found by a probe
  of ``sys:a2a_64``, where rebuild took 0.45 items a cycle in the 160 cycles before the
  receive overrun that the old select let through.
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
  time. A report too far ahead now resyncs its own class alone, one class resync at a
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
* **Segmenter latency at the top.** ``sys_ci:latency`` waits 258 to 288 cycles for each
  grant, so its start-of-packet to first-cell figure runs from the grant and does not
  show the segmenter's 16 to 21 cycles in the worst case of packing hold and multicast.
* **Fault rate of the system runs.** At 1e-5 corrupt cells per link a full-length run
  sees about one corrupt cell, so exact counting of corrupt cells rests mostly on
  ``fault_mix`` (1e-4 of each kind) and on the forged and pulled cells of the fault
  tests.
* **Resequencer loss inference.** Evidence bits clear whenever next expected moves, so a
  gap whose later cells all arrived before next expected reached it, from a source whose
  window is then full, is skipped only by its gap timeout.
* **Egress length bound.** The egress scheduler charges a requested packet at the
  longest packet its queue has held since it was last empty, so a queue that mixes short
  and long packets and never empties gets fewer packets in flight (110 bytes per cycle
  in ``egress_sched:imix``).
* **Reassembler bursts.** Packed 64-byte packets leave in bursts at 1.44 packets per
  cycle against 2 (``reasm:perf64_burst``), 1.8 without packing, because a third of them
  take two granules and two granule reads a cycle cap the output.
* **Low-buffer watermark.** Tested in the egress credit scheduler alone
  (``ecs_water:directed``). The jumbo incast of design review R2 has not been run at the
  top level.
