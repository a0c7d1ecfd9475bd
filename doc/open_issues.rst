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

None of the full-length runs of ``make test-system`` (``dv/sys``) was run on this RTL.
Their last results, all in the event-driven simulator and on earlier RTL, were:

* ``sys:a2a_64`` lost packets of 2->1 from cycle 11,125 with no fault injected.
* ``sys:a2a_1500`` delivered 94.3 % and refused 32 packets at admission.
* ``sys:host_errors``, ``sys:faults``, ``sys:fault_mix`` and ``sys:ctrl_loss`` counted
  receive overruns with no fault injected (1, 3, 8 and 1), which became gaps. Control
  cells could then take the slot a data cell needed, which the separate data and
  control slots now rule out, but the runs were not repeated.
* ``sys:seq_wrap`` (Verilator) counted 30 receive overruns at adapter 1 after the wrap
  and lost three packets sent just after it. The cause is not isolated. A crowded bank
  of the egress buffer and stalls of the resequencer's arrival port are the suspects.
* ``sys:skew`` and ``sys:a2a_skew_1500`` refused packets at admission at 2 us skew in
  the pnr build, before the caps were raised.
* ``sys:xoff`` refused 136 packets at admission with 40 % receive bubbles on two planes.
* ``sys:share`` counted receive overruns on every adapter before the third receive slot.
* ``sys:plane_pull`` and ``sys:load90`` were ended by the machine's memory limit.
* The multicast runs (``sys:mc_*``), ``sys:flap``, ``sys:forged``,
  ``sys:grant_beyond``, ``sys:flush_grant``, ``sys:pull_jumbo``, ``sys:fault_pull``,
  the skewed all-to-all runs at 64, 65, 237 and 9,216 bytes, and the runs of the
  builds without packing or multicast in Verilator were never run at full length.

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

* **Reassembler intake.** The cell writer takes a data cell within 8 cycles in the
  reassembler's directed runs (``reasm:turn64``, ``reasm:turn1500``), against the 16 of
  the receive slots, but by rate and not by construction. The free-buffer check counts
  every free granule rather than the worst bank, the writer waits on the resequencer's
  arrival port, and rebuild waits on discard reclaim. There is no test at the fullest
  fill that credit allows with free granules crowded into few banks, or with more cut
  multi-piece open packets than the reclaim queues hold. Taking granules from the banks
  with the most free granules and reporting eight times the smallest bank's free count
  to credit would keep every bank usable while a grant is reserved. Not built.
* **Control intake.** The control receive queue holds 8 cells and is served at one full
  cell per 16 cycles, twice the guaranteed share of the eight links. A longer flood
  drops cells, each counted as a control overrun (``ctrl_engine:flood``,
  ``sys_ci:ctrl_flood``). The flood run checks the overrun count by bounds, because the
  stale-message counters also count real messages reordered across planes.
* **Pair resync.** One serve or adoption runs at a time, class by class, so a reset
  adapter in a 256-adapter system needs about 255 times 8 operations after the quiet
  time. A fresh context moves to the peer's next send sequence through skip cascades of
  up to a window each and holds the resequencer's lookup lane meanwhile. A resync
  started by a report too far ahead covers the whole pair.
* **Resequencer lookup lane.** One cascade runs at a time, so a context whose next
  expected cell is stored waits while another context cascades, up to 4,096 cycles
  behind a skip across the whole window. Contexts do not yet keep a stored-cell count,
  so an empty stretch is walked rather than set in one step.
* **Catch-up step.** A report ahead of the grants issued is caught up by at most 16
  grants (``CatchMax``), independent of the cap of 160. Cells that spend forged credit
  are dropped on arrival by the check against the grants issued.
* **Forged grants at the top.** ``forged_far`` ran only in the event-driven simulator,
  and ``forged_pause`` and ``ctrl_flood`` in both. No bound is stated for how long a flow takes to
  return after a pair resync started by a report too far ahead.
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
