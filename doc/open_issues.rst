Open issues
===========

These notes hold the detail behind the known issues of the README: the runs that fail or
were not run, the targets still missed and the weaknesses found by tests, probes or
reasoning. Each figure names the run that measured it. A run listed here stays in its
suite, and the test runner reports it as an expected failure.

Short system runs
-----------------

The short set (``dv/sys_ci``) runs in ``make test``, each run in one simulator, and in
both simulators in ``make test-system``.

``sys_ci:a2a_64``
   All-to-all at 64 bytes over four adapters. In the CI script's Verilator run of the
   merged RTL, adapter 1 counted one receive overrun with no fault injected, which became
   a gap and lost four packets of 2->1 (1,590.2 of 1,600 Gb/s). The arrival grant check
   then sat in series between the receive slots and the writer and added 3 to 10 cycles
   to a cell's wait. The bench ``dv/unit/rxcheck``, wired to that check in a copy, lost
   257 of 3,200 cells as overruns with eight aligned links and the writer at its latest
   turn (slot wait up to 18 cycles against 16). The check now judges each cell from its
   header while the cell fills (``doc/link.rst``), and the same bench passes with a wait
   of at most 15 cycles. In the event-driven simulator, an instrumented copy of the
   testbench on the RTL before the fix counted no overrun but saw slot waits of up to
   15 cycles at adapter 1, most cells waiting 10, so the margin was one cycle. The
   event-driven simulator's run of ``a2a_64`` with the fix
   passed with 1,601.4 Gb/s delivered, no loss and no overrun, and an instrumented copy
   of the testbench saw a longest slot wait of 12 cycles, at adapter 1 after 11 cycles of
   writer stalls. The Verilator run has not been repeated, because the system model could
   not be built in the time available.

``sys_ci:mc_refuse``
   Copies to uncongested destinations were refused at admission in the CI script's
   Verilator run of the merged RTL. With the grant check moved to the header beat, the
   run passes in the event-driven simulator (119 copies refused, all to the congested VOQ
   of adapter 3, no receive overrun). The Verilator run has not been repeated, and its
   cause was not shown by a run, so whether the receive path caused it is not known.

``sys_ci:single`` and ``sys_ci:flap``
   These passed on their own branches and fail in Verilator in the CI script's run of the
   merged RTL. With the grant check moved to the header beat, they still fail in the
   event-driven simulator, and neither counts a receive overrun.

   * ``single`` delivers 393.3 of 400 Gb/s with no loss. The source's VOQ had cells but no
     dequeue token in 19.7 % of its cycles, so the flow waits for credit. The longest
     receive slot wait was 13 cycles.
   * ``flap`` sees one cell at adapter 3 skipped as a gap and then arriving late
     (``dup_late`` 1, ``gap_skip`` 28 against 27 cells lost in the planes). The longest
     receive slot wait was 13 cycles, so the late cell was not held in a receive slot.

``sys_ci:a2a_skew_237``
   All-to-all at 237 bytes with plane delays spread from 0 to 1,150 cycles (2 us). No
   loss and no admission refusal, but 1,521 of 1,600 Gb/s (95.1 %) over the 3,000-cycle
   window in Verilator. No source reached its cap (at most 34 outstanding grants against
   160), and on the credit-loop branch 54 to 73 % of the VOQ-cycles with cells had no
   dequeue token, so the missing load is sources waiting for credit. The measured mean
   round trip is 1,769 to 2,103 cycles against 2,907 in the budget of the credit note.
   The backlog is likely still building toward the round trip inside the short window; a
   longer warm-up was not tried. Second attempt at this figure.

``sys_ci:load90``
   At 90 % uniform load the p99 delay above the ideal output-queued switch is 2.19 to
   2.77 us in six classes, 3.11 us in class 3 and 3.25 us in class 7, against 3 us
   (Verilator, about 420 packets a class). Alone in the event-driven simulator on the
   credit-loop branch only class 7 missed, at 3.09 us.

``sys_ci:fault_pull``
   With 1e-5 corrupt cells, control-cell loss and plane 5 pulled at full load, 400 Gb/s
   is not back within 20 us, and the rate before the pull (1,550 Gb/s) was regained
   4.8 us after it. The run also reports 12 sequence numbers that never reached a plane
   against 8 cells dropped by the links and none flushed, an accounting mismatch that is
   not analysed.

``sys_ci:forged``
   A forged report past the grants issued now starts a pair resync, as the specification
   asks of a report too far ahead. The resync covers the whole pair rather than the class
   of the report, so cells of 0->1 in flight in other classes are dropped as
   unsynchronized (35 in Verilator), and the test, which expects no loss, fails. A resync
   of one class is not built.

Full-length system runs
-----------------------

We ran the full-length runs of ``dv/sys/runs`` below one at a time in Verilator, with
the model that ``make test`` builds (fast code at ``-O1``, line and user coverage on),
``+verilator+rand+reset+2`` and each run's own seed. The machine was shared at a load
average of 25 to 45 and its memory was full, so the model took 54 minutes to build and
the wall times are those of a loaded machine. Delivered and offered
are summed over the four adapters for the run's measurement window. Packets lost where
tolerated are those in flight at a plane pull or an adapter reset, or cut by a flush.

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 10 10 10 10 9 9

   * - run (Verilator)
     - result
     - delivered of offered (Gb/s)
     - packets lost to faults
     - packets lost where tolerated
     - receive overruns
     - cycles
     - cycles per second
     - wall (s)
   * - ``sys:seq_wrap``
     - pass
     - 512.5 of 560.0
     - 2
     - 0
     - 0
     - 61,791
     - 522
     - 119
   * - ``sys:faults``
     - pass
     - 1600.5 of 1600.0
     - 1
     - 0
     - 0
     - 53,426
     - 337
     - 160
   * - ``sys:fault_mix``
     - pass
     - 1198.7 of 1200.0
     - 16
     - 0
     - 0
     - 28,426
     - 246
     - 117
   * - ``sys:ctrl_loss``
     - pass
     - 1601.1 of 1600.0
     - 0
     - 0
     - 0
     - 28,682
     - 213
     - 136
   * - ``sys:host_errors``
     - pass
     - 569.1 of 1200.0
     - 0
     - 0
     - 0
     - 26,885
     - 250
     - 109
   * - ``sys:share``
     - pass
     - 1814.8 of 2320.0
     - 0
     - 0
     - 0
     - 33,977
     - 290
     - 118
   * - ``sys:xoff``
     - pass
     - 1021.4 of 1200.0
     - 0
     - 0
     - 0
     - 29,433
     - 407
     - 74
   * - ``sys:pause``
     - pass
     - 1212.0 of 1200.0
     - 0
     - 0
     - 0
     - 27,653
     - 345
     - 82
   * - ``sys:plane_pull``
     - pass
     - 1591.9 of 1600.0
     - 0
     - 52
     - 0
     - 43,426
     - 263
     - 167
   * - ``sys:pull_jumbo``
     - pass
     - 1182.6 of 1200.0
     - 0
     - 7
     - 0
     - 35,413
     - 325
     - 110
   * - ``sys:flap``
     - pass
     - 1189.5 of 1200.0
     - 0
     - 91
     - 0
     - 74,447
     - 295
     - 254
   * - ``sys:reset_one``
     - pass
     - 1172.2 of 1200.0
     - 0
     - 190
     - 0
     - 43,426
     - 380
     - 115
   * - ``sys:rand_init``
     - pass
     - 313.3 of 316.0
     - 0
     - 0
     - 0
     - 26,571
     - 502
     - 53
   * - ``sys_ci:mc_r5`` (short)
     - pass
     - 733.0 of 450.0
     - 0
     - 0
     - 0
     - 16,245
     - 478
     - 36
   * - ``sys:flush``
     - pass
     - 700.4 of 680.0
     - 0
     - 4
     - 0
     - 28,682
     - 491
     - 59
   * - ``sys:flush_grant``
     - pass
     - 699.5 of 680.0
     - 0
     - 4
     - 0
     - 35,154
     - 525
     - 68
   * - ``sys:forged``
     - fail
     - 1196.0 of 1200.0
     - 3
     - 0
     - 0
     - 34,410
     - 441
     - 78
   * - ``sys:grant_beyond``
     - pass
     - 1196.4 of 1200.0
     - 0
     - 1
     - 0
     - 34,386
     - 486
     - 72
   * - ``sys:overload``
     - pass
     - 395.4 of 750.0
     - 0
     - 2067
     - 0
     - 33,029
     - 435
     - 77
   * - ``sys:pack_edge_228``
     - pass
     - 1197.4 of 1200.0
     - 0
     - 0
     - 0
     - 26,629
     - 419
     - 65
   * - ``sys:pack_edge_110``
     - pass
     - 1196.1 of 1200.0
     - 0
     - 0
     - 0
     - 26,629
     - 422
     - 64
   * - ``sys:mc_mix``
     - pass
     - 982.7 of 800.0
     - 0
     - 0
     - 0
     - 27,965
     - 448
     - 63
   * - ``sys:mc_r5``
     - pass
     - 584.0 of 450.0
     - 0
     - 0
     - 0
     - 27,965
     - 538
     - 53
   * - ``sys:mc_rewrite``
     - pass
     - 926.5 of 800.0
     - 0
     - 0
     - 0
     - 27,965
     - 577
     - 50

Every run in the table but ``sys:forged`` passed its checks, with no receive overrun, no
control overrun and no packet lost with no fault injected. The results that need a note:

* ``sys:forged`` fails as ``sys_ci:forged`` does. The forged report 300 grants ahead
  from adapter 0 to 1 in class 1 starts a pair resync at adapter 1 (one counted), which
  covers the whole pair, so 53 data cells of 0->1 in both classes are dropped as
  unsynchronized and 55 gaps are skipped against the 2 that the planes caused. Nine
  packets of 0->1 are lost from cycle 17,247.
* ``sys:host_errors`` passed, but source 0 took nothing in the window and sources 1
  and 2 stopped inside it (0, 123 and 157 of 300 Gb/s accepted, with 16,321, 8,579
  and 6,800 offers held back). The testbench itself was at fault. Its generator could
  make a short packet of 16 bytes, which fills one lane and so cannot start and end in
  one segment (interface specification, section Host receive bus), and the source
  then waited on it for good. A short packet now keeps at least two lanes, and the run
  fails when a source cannot offer its load. The changed testbench has not been run,
  because the model could not be rebuilt in the time left.
* ``sys:xoff`` delivered 1,021 of 1,200 Gb/s inside its window, and every packet in the
  drain, with p99 excess delays of 5.4 and 14.2 us in classes 0 and 1. The run checks
  the xoff bound and loss, not throughput.
* The multicast runs count every copy as delivered, so they deliver more than the
  sources offer. In ``sys:mc_r5`` and ``sys_ci:mc_r5`` a jumbo packet ended and the next
  multicast packet started in one segment 11 times, 4 of them at lanes 1 and 2.

Not run on this RTL at full length: ``sys:mc_refuse``, ``sys:mc_pull``,
``sys:mc_rate_64``, ``sys:mc_rate_1500``, ``sys:ctrl_flood``, ``sys:forged_far``,
``sys:forged_pause``, ``sys:latency`` and ``sys:fault_pull``. The Verilator models of
``dv/sys_nopack``, ``dv/sys_nomc`` and ``dv/sys_nopack_nomc`` were not built, so their
``mc_mix`` runs were not run in Verilator either. The throughput runs (``a2a_*``,
``converge``, ``single``, ``load90`` and ``skew``) are run apart and are not in this
table.

Proofs, coverage and mutants
----------------------------

``formal:credit-prove``
   Undecided. The harness states the per-VOQ invariants (the lane's credit covers the
   first tokened cells, the token counts agree, the mirror and the held updates are a
   prefix of the VOQ's cells), which pass as concurrent SVA in both simulators, and the
   base case of the induction passes in about 10 s, but the one-step induction query did
   not finish with Yices (15 minutes in a trial) or Bitwuzla, so the property is not
   established by proof. Whether an invariant is still missing or the query is only too
   slow is not known. The task takes its full 600 s in CI.

``coverage:cover``
   69 of 72 cover points are hit. ``c_recent_full`` (``chb_ctrl_tx``, the spacing list
   full), ``c_grant_after_catch`` (``chb_egress_apply``) and ``c_pass_all``
   (``chb_egress_check``) are new and have no case in the Verilator runs. The top-level
   flood and paused-port runs, which could reach the last two, now run in Verilator in
   CI; whether they hit them was not measured. The cover point that the sizing of the reassembler's queues rules
   out is now an assertion with its reason (``a_spare_before_head``). Mutation
rows 20, 31 and 32 are shown equivalent by the equivalence check of ``make mutants``.

Timing and layout
-----------------

``synth:segmenter``
   The segmenter misses 1,739 ps alone by 1,546 ps, from the pool's stage pointer
   (``u_pool.u_stage.rd_ptr_q``) through placement's three operations to the free list.
   Each operation's fill must be worked out a stage ahead, with the flush kept in order
   with the operations. Fourth attempt; every path to and from a port now meets. The
   whole block misses by 1,665 ps on the same path (``doc/timing.rst``).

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
  proof. The resequencer's arrival port, which the writer also waits on, has no stated
  bound, so that part of the 16-cycle bound still rests on rate.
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
  ``reseq:move_timer``). With cells stored far ahead, a skip cascade still walks up to
  the last stored cell and holds the lane for up to 4,098 cycles (the bound table of
  ``doc/resequencer.rst``). The pipeline model (``model/reseq.m``) still steps through
  skips one number at a time and has no stored count.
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
