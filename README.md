# Chambeshi-FA

Chambeshi-FA is a 400 Gb/s fabric adapter for an 8-plane cell-switched fabric, written
in SystemVerilog. It sits between a packet processor and the SerDes toward the fabric
element chips, and serves systems of up to 256 adapters. Packets are cut into 256-byte
cells, queued in 2,048 virtual output queues, sent against end-to-end credit, sprayed
cell by cell over the live planes and put back in order at the destination.

```
            +-----------+   +-------------+   +-----------------+   +-------------+
host rx --->| segmenter |-->| VOQ manager |-->| spray scheduler |-->| link tx x8  |---> planes
            +-----------+   +-------------+   +-----------------+   +-------------+
                                  | backlog          ^ credit              ^ control cells
                                  v                  |                     |
                           +----------------+   +------------------------+ |
                           | request/credit |<->| control-cell engine    |-+
                           +----------------+   +------------------------+
                                                  ^ grants          ^ messages
            +-----------+   +-------------+   +--------------+   +-------------+
host tx <---| egress    |<--| reassembler |<->| resequencer  |<--| link rx x8  |<--- planes
            | scheduler |   | (egress buf)|   +--------------+   +-------------+
            +-----------+   +-------------+          |                 | errors, keepalives,
                               | free buffer          v                 v reachability
                               +--> egress credit scheduler     plane health --> masks
registers (APB4): configuration, counters and interrupts of every unit
```

## Features

- Host bus of 1,024 bits in two segments with lane starts and two packet starts per beat,
  in both directions.
- Eight fabric links of 128 bits, one per plane, with per-class xoff.
- Cell of a 16-byte header with CRC-16, 236 bytes of payload and a CRC-32C trailer.
- Segmenter with packing of packets into per-VOQ cells and ingress-replicated multicast
  (4,096 groups), each removable at build time.
- 4 MB ingress cell buffer with 2,048 linked-list VOQs, class reservations and tail drop.
- End-to-end byte credit with idempotent reports and cumulative grants, and a low-buffer
  watermark below which only the oldest open packet is granted.
- Pair resync after the reset of one adapter, with counts adopted from the peer, and
  recovery from a source that falls silent.
- Per-flow spraying over the live planes, strict class priority, dynamic threshold and
  round robin.
- Per-source resequencing, 2 MB egress buffer, reassembly and an egress scheduler with
  strict classes, DWRR, port shaping and pause.
- Plane health with error windows, keepalives and reachability.
- APB4 registers with a counter for every drop and error cause.

The interface is specified in [doc/interface.rst](doc/interface.rst), and each unit has
a short note in `doc/`.

## Builds

| build | file list | sizes |
|---|---|---|
| full | `rtl/chb_full.f` | 256 adapters, 8 classes, 8 planes, 16K ingress cells, 16K egress granules |
| without packing | `rtl/chb_nopack.f` | full sizes, `CHB_NO_PACKING` |
| without multicast | `rtl/chb_nomc.f` | full sizes, `CHB_NO_MULTICAST` |
| without both | `rtl/chb_nopack_nomc.f` | full sizes, both options |
| pnr | `rtl/chb_pnr.f` | 1K-cell buffers |
| proof | `rtl/chb_proof.f` | 4 adapters, 2 classes, 4 planes, 64-cell buffers |

Large RAMs map to PDK macro tiles when `CHB_MACROS` is defined (layout only).

## Build and test

```
make lint     # Verilator -Wall and slang on every build
make test     # unit and system tests in both simulators
make elab     # design read for synthesis: no latch, loop, undriven or multiply driven net
make coverage # line, branch and cover point coverage of the last make test
make formal   # proofs of the five properties at the proof size
make mutants  # deliberate one-line faults, each run against its unit test
make model    # protocol models (outside CI)
```

`make test TESTS=dv/unit/NAME` runs one test folder. `make test` also runs a short set
of the system testbench (`dv/sys_ci`), four adapters joined through eight plane models,
and `make test-system` runs its full-length runs (`dv/sys`). The test command used by CI
is `make test`. The tools that run each step are listed in [tools/README.rst](tools/README.rst).

## Measured results

The top-level targets of 400 Gb/s at zero loss and the 3 us delay target have not been
measured yet, because those system runs fail (see known issues). Recovery after a plane
pull was measured and misses its 20 us target.
Unit-level figures, measured by the unit testbenches at the sizes their file lists set,
and the figures of the system runs that finished. The top-level targets of 400 Gb/s at
zero loss in all-to-all traffic, the 3 us delay target and recovery within 20 us are not
met or not measured, because those system runs fail (see known issues).

| figure | measured | target | measured by |
|---|---|---|---|
| single flow through the spray scheduler, 8 planes | 0.5 cells per cycle (543 Gb/s of payload) | 400 Gb/s | `make test TESTS=dv/unit/spray` (`single_flow`) |
| the same with 7 planes | 0.4375 cells per cycle (475 Gb/s) | | same |
| 24 flows through the spray scheduler and the real credit unit | 0.499 decisions per cycle | 0.5 | same (`many_flows`) |
| latest data cell start after xoff | 26 cycles | 64 | same (`xoff`) |
| packing of 64-byte packets, up to 32 active VOQs | 475 to 483 Gb/s | | `make test TESTS=dv/unit/segmenter` (`rate`) |
| packing of 64-byte packets, 64 active VOQs | 293 to 298 Gb/s | | same |
| segmenter, start of packet in to first cell out | 15 cycles | 8 (plan share) | same (`latency`) |
| reassembler, 64-byte packets, sustained | 1.46 packets per cycle | 1.36 | `make test TESTS=dv/unit/reasm` (`perf64`) |
| reassembler, 64-byte packets, burst | 1.44 packets per cycle | 2 | same (`perf64_burst`) |
| reassembler, 1,500-byte packets | 214 bytes per cycle | 128 | same (`perf1500`) |
| host transmit, 1,500-byte packets | 127.7 bytes per cycle | 128 | `make test TESTS=dv/unit/egress_sched` (`tput1500`) |
| host transmit, 64-byte packets | 2.00 packets per cycle | 2 | same (`tput64`) |
| latest start after pause | 40 cycles | 64 | same (`pause`, `pause_mix`) |
| latest start after pause, behind jumbo packets | 37 cycles | 64 | same (`pause_jumbo`) |
| control message latency of a hot pair, 255 destinations pending | 452 cycles worst | 600 (stated bound) | `make test TESTS=dv/unit/ctrl_engine` (`hot_pair`) |
| start of a 1,500-byte packet in to first cell on a link, empty system, credit held | 23 to 39 cycles (8 packets) | 48 | `make test TESTS=dv/sys_ci` (`latency`, both simulators) |
| last cell in on a link to end of packet out, same packets | 40 to 41 cycles (Verilator) | 64 plus the plane skew (0) | same |
| all-to-all over four adapters, 64-byte packets, 400 Gb/s offered by each | 1,541 Gb/s of 1,600 delivered (event-driven simulator), no loss | 99 % of offered | `make test TESTS=dv/sys_ci` (`a2a_64`) |
| one flow, 1,500-byte packets, 8 planes | 397.6 Gb/s delivered of 400 offered (event-driven simulator), no loss | 400 Gb/s | same (`single`) |
| control cells on every link, all-to-all at 580 Gb/s per source, 8 classes, IMIX | 12.8 to 14.2 % of slots (data 69.5 to 70.7 %, idle 14.0 to 15.5 %), at most 15 data or idle cells between two control cells | at least 1 slot in 16 while control waits | `make test-system` (`share`, event-driven simulator, RTL before the third receive slot) |
| control cells on every link, the same load over a 3,000-cycle window | 13.9 to 17.7 % of slots (data 63.1 to 70.6 %), at most 15 data or idle cells between two control cells, no loss | at least 1 slot in 16 while control waits | `make test TESTS=dv/sys_ci` (`share`, event-driven simulator) |
| control cells on every link, all-to-all at 400 Gb/s, 1,500 bytes | 8.9 to 10.8 % of slots (data 71.3 to 71.8 %) | | `make test-system` (`a2a_1500`, event-driven simulator, RTL before the third receive slot) |
| all-to-all at 400 Gb/s per source, 1,500 bytes, equal plane delays | 1,509.3 Gb/s delivered of 1,600 (94.3 %), 32 packets refused at admission | 99 %, zero loss | `make test-system` (`a2a_1500`, event-driven simulator) |
| p99 delay above the ideal first-come first-served switch, 90 % uniform load, 8 classes, Poisson IMIX, 4,000-cycle window | 1.94 to 4.70 us by class (class 0 1.94, classes 1 to 7 3.28 to 4.70), no loss | 3 us per class | `make test TESTS=dv/sys_ci` (`load90`, event-driven simulator, RTL before control kept its owed slot) |
| three sources converging on one port at 120 Gb/s each, IMIX | 359.1 Gb/s delivered of 360, no loss; p99 delay above the ideal switch 1.38 us | 99 %, zero loss | `make test-system` (`converge`, event-driven simulator, RTL before the third receive slot) |
| start of a 1,500-byte packet in to first cell on a link, credit held, full-length run | 23 to 39 cycles (8 packets) | 48 | `make test-system` (`latency`, event-driven simulator, RTL before the third receive slot) |
| last cell in on a link to end of packet out, same packets | 40 cycles | 64 plus the plane skew (0) | same |
| one flow, 1,500-byte packets, full-length run | 400.1 Gb/s delivered of 400, no loss | 400 Gb/s | `make test-system` (`single`, event-driven simulator, RTL before the third receive slot) |
| RTL line coverage, Verilator runs of `make test` | 98.8 % | 90 % | `make coverage` |
| RTL branch coverage, same runs | 94.1 % | 90 % | same |
| mutants killed | 24 of 30, 1 shown equivalent, 2 waived, 3 surviving (listed) | 30, at most 2 waived | `make mutants` (the run of the CI script on this landing, and `mutants.py run --ids 12` for row 12 after its line moved) |
| credit message model | 1,054,184 states, no error | | `make model` |
| resequencer pipeline model | 1,149,713 states, no error | | `make model` |
| resequencer, in-order and swapped-pair arrivals and releases | 1.000 per cycle | 1 per cycle (burst) | `make test TESTS=dv/unit/reseq` (`tput`) |
| resequencer cascade from the table, full build | 512 releases in 513 cycles | 1 per cycle | `make test TESTS=dv/unit/reseq_full` (`tput`) |
| 99 % of 1,600 Gb/s delivered again after plane 5 is pulled at full load, with 1e-5 corrupt cells and 1e-3 control loss | 14,328 cycles (24.9 us) | 20 us | `make test-system` (`fault_pull`, event-driven simulator) |
| the rate delivered before that pull (1,535 Gb/s) regained | 4,056 cycles (7.1 us) | | same |
| cells lost by that pull and skipped at the destinations, all counted | 24 inside the plane, 6 never sent (3 transmit drops, 3 cut entering the plane) | every loss counted | same |
| 99 % of 1,200 Gb/s delivered again after plane 5 is pulled under a 9,216-byte packet | 3,113 cycles (5.4 us) in the event-driven simulator, not within 20 us in Verilator | 20 us | `make test TESTS=dv/sys_ci` (`pull_jumbo`) |
| plane rejoin after its link returns, `PH_CLEAN` 200, four failures soon after a rejoin and one after a long run | 205, 406, 805, 1,606, 1,606 and 205 cycles at every adapter | 1, 2, 4, 8, 8 and 1 times `PH_CLEAN` | `flap` run of `dv/sys_ci`, event-driven simulator, RTL before the merges of this landing (the Verilator run of this landing passes with 204 and 402 cycles for the first two) |
| forged control cells counted | 7 cells (bad source, message counts 0 and 15, four bad slots, grant past the cap, report past the grants) counted exactly by cause, the stale grant and stale report among the stale counts | every one counted | shortened `forged` run (seed 31, 6,000-cycle window, event-driven simulator) |

## Known issues

The runs listed here fail today and stay in the suite, and the test runner reports them as
expected failures. Proof tasks (`formal:`), coverage shortfalls (`coverage:`) and surviving
mutants (`mutant:`) listed here are unmet checks that their make targets report as such.
A run that is listed but passes is reported as a pass.

| test | reason |
|---|---|
| `segmenter:latency` | Start of a 1,500-byte packet in to its first cell out takes 15 cycles in the segmenter against the plan's 8-cycle share of the 48-cycle budget; most of it is the admission round trip, and the cell buffer's RAM read and the pool's allocation stage add one each. |
| `reasm:perf64_burst` | The reassembler sends 1.44 packets per cycle in bursts of packed 64-byte packets against the target of 2; about a third of them take two granules and two granule reads a cycle cap the output. Sustained rate is 1.46 against 1.36. Reaching 2 needs about 2.7 granule reads a cycle and chunks that carry more than two granules a cycle to the egress scheduler; no design change has been tried yet. |
| `reasm:perf64_burst_nopack` | The same burst target missed without packing, at 1.8 packets per cycle, from bank and queue RAM conflicts. |
| `sys_ci:a2a_64` | All-to-all at 64 bytes delivers 1,541 Gb/s of the offered 1,600 (96.3 %, target 99 %) in the event-driven simulator over its short window, with every packet byte-exact and in order (single run of seed 1, RTL in which control sent in a slot without data keeps the owed slot). It was 1,501 Gb/s before that change, and 1,476 Gb/s in Verilator then. Control now takes about 8 % of link slots with 1.7 messages a cell and waits 45 to 61 cycles at the link, against 74 to 95 before. Testbench probes of the same run, over a 3,000-cycle window that ends about 750 cycles after the test's own, show where the rest goes: the spray scheduler finds no flow with a dequeue token in 20 to 21 % of its link turns, and tokens only on flows pointed at other links in another 11 to 13 %, while the egress credit schedulers have no reported demand left to grant in 43 to 68 % of cycles and meet the source cap in 12 to 20 %. Grant pacing is never the limit, since the port rates add up to 1,920 Gb/s. The sources are therefore short of credit, which comes in 2 KB grants answering reports, and with four flows an adapter a link turn is lost whenever no credited flow points at it. The full-size build (16K-cell buffers) gave the same rate as the pnr build before this change. |
| `sys_ci:a2a_1500` | All-to-all at 1,500 bytes delivers 1,446 Gb/s of the 1,600 offered (90 %, target 99 %) in the event-driven simulator over its short window, with no loss (single run of seed 4, RTL in which control sent in a slot without data keeps the owed slot). Before that change it was 1,435 Gb/s, and 1,534 Gb/s in Verilator. The limit is the credit at the sources, as for `sys_ci:a2a_64`. |
| `sys_ci:a2a_imix` | All-to-all IMIX delivers 1,581 Gb/s of the offered 1,600 (98.8 %, target 99 %) in the event-driven simulator over its short window, with every packet byte-exact and in order (single run of seed 6, RTL in which control sent in a slot without data keeps the owed slot). Before that change it was 1,535 Gb/s, and 1,554 Gb/s in Verilator. The limit is the credit at the sources, as for `sys_ci:a2a_64`. |
| `sys_ci:reset_one` | Traffic to and from the reset adapter resumes after pair resync, but the reset adapter's `pkts` counter reads 1,037 (event-driven simulator) and 1,087 (Verilator) where the testbench expects every packet its source sent in the whole run (about 1,950); the counter restarts at the reset, so the expectation of the testbench is in doubt. In the event-driven simulator a packet of adapter 1 that the testbench recorded as dropped at ingress around the reset was delivered. Not analysed further. |
| `sys_ci:fault_pull` | With 1e-5 corrupt cells, control-cell loss and plane 5 pulled at full load, every loss counter is exact, but throughput is not back at 99 % of the offered 1,600 Gb/s within 20 us in either simulator; the rate before the pull (1,403 and 1,526 Gb/s) is itself under 99 %. The event-driven simulator saw the rate before the pull back after 2,901 cycles (5.0 us). |
| `sys_ci:pull_jumbo` | The spanning 9,216-byte packet is discarded and counted. In the event-driven simulator adapter 1 counted 12 receive overruns with no fault injected beyond the pull, which became 11 extra gaps, and the rate came back after 3,113 cycles (5.4 us); in Verilator the rate did not come back to 99 % of the offered 1,200 Gb/s within 20 us. |
| `sys_ci:flap` | Passes in Verilator (rejoin after 1, 2, 4, 8, 8 and 1 times the clean interval). In the event-driven simulator three packets were lost after the flaps (not delivered, overtaken by later packets of their flow) and one was never delivered. Not analysed. |
| `sys_ci:grant_beyond` | A forged grant within `grant_cap`, ahead of the grants issued, stops flow 2->3 class 1 for good in both simulators (no packet delivered for 20,000 cycles, packets held in the VOQ), as described under forged grant within the cap below. |
| `sys:a2a_64` | Full-length run of `make test-system`. In the event-driven simulator packets of 2->1 were lost (not delivered, overtaken by later packets of their flow) from cycle 11,125, with no fault injected; the run was then ended by the machine's memory limit before the counters were read. These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:a2a_65` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:a2a_237` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:a2a_1500` | Full-length run of `make test-system`. On the current RTL, in the event-driven simulator, it delivers 1,509.3 Gb/s of the 1,600 offered (94.3 %, target 99 %), and 32 packets were refused at admission (counted exactly) although no loss is allowed at 400 Gb/s per source. Not run in Verilator, because the four-adapter Verilator runs did not finish on the shared machine. |
| `sys:a2a_9216` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:a2a_imix` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:converge` | Full-length run of `make test-system`. Passes in the event-driven simulator (359.1 Gb/s delivered of 360, no loss). These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:latency` | Full-length run of `make test-system`. Passes in the event-driven simulator. These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:reset_one` | Full-length run of `make test-system`. Not run since pair resync was built; the short run fails as listed for `sys_ci:reset_one`. Before pair resync, in the event-driven simulator (seed 9), the `ID` read and the host start presented in the first cycle after adapter 1's reset were answered and taken (the start once init ended, 2,049 cycles later), and then no packet was delivered for 20,000 cycles; adapter 1 counted 206 bad reports and 36 grants past the cap. |
| `sys:rand_init` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:host_errors` | Full-length run of `make test-system`. In the event-driven simulator (seed 11) every host error counter was exact and 636 bad packets were carried and discarded, but one receive overrun at adapter 3 with no fault injected became a gap and lost one packet. Not run in Verilator (see below). |
| `sys:xoff` | Full-length run of `make test-system`. In the event-driven simulator (seed 12) the planes raised xoff 42 times and no data cell started late, but 136 packets were refused at admission (tail drop, 28 to 37 per source, each counted exactly) against zero loss: with 40 % receive bubbles on planes 0 and 1 the VOQs filled to their limit. Not analysed further. Not run in Verilator (see below). |
| `sys:pause` | Full-length run of `make test-system`. Not run on the current RTL: the fault runs of this landing were run one or two at a time on a shared machine, and this one was not reached. |
| `sys:faults` | Full-length run of `make test-system`. In the event-driven simulator (seed 14) three receive overruns with no fault injected (two at adapter 0, one at adapter 3) became three gaps and lost five packets, against zero loss; every other counter was exact, and 1,597.6 of 1,600 Gb/s was delivered. The 1e-5 rate injected no corrupt cell in this run's 40,000 cycles. Not run in Verilator (see below). |
| `sys:fault_mix` | Full-length run of `make test-system`. In the event-driven simulator (seed 15) every one of the 14 faults injected (4 drops, 3 duplicates, 1 header and 4 payload flips, 2 misroutes) was counted exactly, but 8 receive overruns with no fault injected (4 at adapter 0, 1 at adapter 1, 3 at adapter 3) became extra gaps and lost 18 packets against zero loss. Not run in Verilator (see below). |
| `sys:ctrl_loss` | Full-length run of `make test-system`. In the event-driven simulator (seed 16) the 4 dropped and 7 corrupted control cells were counted exactly, but one receive overrun at adapter 2 with no fault injected became a gap and lost one packet, and 1,558.9 of 1,600 Gb/s was delivered (97.4 %, target 99 %). Not run in Verilator (see below). |
| `sys:plane_pull` | Full-length run of `make test-system`. Its run in the event-driven simulator (seed 17) was ended by the machine running out of memory at cycle 14,600, before the pull; by then three packets had been lost with no fault injected, and its counters were not read. Not run in Verilator (see below). |
| `sys:skew` | Full-length run of `make test-system`. In the event-driven simulator packets were refused at admission from cycle 13,958 until the run stopped at 1,000 errors, although no loss is allowed at 400 Gb/s (as `sys:a2a_skew_1500`). These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:load90` | Full-length run of `make test-system`. In the event-driven simulator packets were lost (not delivered, overtaken by later packets of their flow) from cycle 8,331 with no fault injected, 40 by cycle 13,311; the run was then ended by the machine's memory limit (4.3 GB) before the delay figures were printed. These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:single` | Full-length run of `make test-system`. Passes in the event-driven simulator (400.1 Gb/s delivered of 400). These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:flush` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:overload` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:pack_edge_228` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:pack_edge_110` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:fault_pull` | New. In the event-driven simulator (seed 25) every loss counter matched the faults injected and the cells the pull lost (gaps skipped 4, 7, 11 and 8 at adapters 0 to 3, all 8 corrupted control cells counted, plane 5 counted down once with its link down at each adapter), but 400 Gb/s was not back within 20 us: delivery reached 99 % of the 1,600 Gb/s offered 14,328 cycles (24.9 us) after the pull. From about 15,000 cycles after the pull the sources refused 61 packets at admission, most of them to adapter 2, against zero loss, each counted. Delivery before the pull was 1,535 Gb/s (96 %), and that rate was back 4,056 cycles (7.1 us) after the pull. No data cell was corrupted at 1e-5 in this run. Not run in Verilator (see below). |
| `sys:pull_jumbo` | New; the full-length run was not run. In the short run (`sys_ci:pull_jumbo`) the packet that spanned the plane was discarded and counted. |
| `sys:flap` | New; the full-length run was not run. See `sys_ci:flap` for the short run. |
| `sys:forged` | New; the full-length run was not run. See `sys_ci:forged`. |
| `sys:grant_beyond` | New; the full-length run was not run. See `sys_ci:grant_beyond`. |
| `sys:flush_grant` | New; the full-length run was not run. See `sys_ci:flush_grant` for the shortened run. |
| `sys:share` | Full-length run of `make test-system`. In the event-driven simulator every adapter counted 30 to 50 receive overruns with no fault injected, which became 26 to 41 skipped gaps and lost the packets they touched. The control share checks passed (control 12.8 to 14.2 % of slots on every link, longest data run 15). These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:a2a_skew_64` | Full-length run of `make test-system`. New run (all-to-all with plane delays spread to 2 us); not run yet on the shared machine. |
| `sys:a2a_skew_65` | Full-length run of `make test-system`. New run (all-to-all with plane delays spread to 2 us); not run yet on the shared machine. |
| `sys:a2a_skew_237` | Full-length run of `make test-system`. New run (all-to-all with plane delays spread to 2 us); not run yet on the shared machine. |
| `sys:a2a_skew_1500` | Full-length run of `make test-system`. In the event-driven simulator, with plane delays spread from 0 to 1,150 cycles, packets were refused at admission from cycle 12,950 (about 6,600 cycles into the traffic) until the run stopped at 1,000 errors, although no loss is allowed at 400 Gb/s. The cause is not analysed; the 1K-cell ingress buffer of the pnr build may be short of the credit round trip at this skew. These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:a2a_skew_9216` | Full-length run of `make test-system`. New run (all-to-all with plane delays spread to 2 us); not run yet on the shared machine. |
| `sys:seq_wrap` | Full-length run of `make test-system`. In the event-driven simulator the source's 9,216-byte packets at 450 Gb/s to one port rated 450 Gb/s were refused at admission now and then (for example at cycles 8,838 and 11,670), although no loss is allowed. It was stopped at cycle 26,726, before the flow reached the wrap (near cycle 46,000), so the wrap gap and the late duplicate were not exercised. These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys_ci:a2a_skew_237` | With plane delays spread from 0 to 1,150 cycles (2 us), packets are refused at admission from cycle 19,398 (Verilator) and 20,166 (event-driven simulator), about 8,000 cycles into traffic, until the run stops at 40 errors (`make test`, this landing). A possible cause is the pnr build's 1K-cell ingress buffer against the credit round trip at this skew; not analysed. |
| `sys_ci:load90` | No packet is lost, but the p99 delay above the ideal switch over the 4,000-cycle window is over 3 us in classes 1 to 7. An intermediate RTL that also held control cells in the engine until a link would send them gave 1.87 us in class 0 and 3.06 to 4.50 us in classes 1 to 7 (event-driven simulator, seed 19), against 1.94 and 3.28 to 4.70 before. The final RTL was not run on it in time, and Verilator gave up to 4.3 us before and was not run again. |
| `formal:credit-bmc` | Undecided. The simulation twin's failure (case F3 in `doc/formal.rst`) was the harness's: it let the charges of queued cells change. The corrected harness, which takes departures from any scheduler that keeps the token rule, passes in simulation, but the bounded proof stops at step 16, the first step at which a departure reaches the check: abc bmc3, Yices and Bitwuzla did not finish that step (the longest run 13 minutes on that step), so the property is not established by proof. |
| `formal:reseq-cover` | Passed in 373 s (depth 16) in the last run of the CI script on an idle machine, against the 600 s limit, and ran past the limit on a shared machine before, so it stays listed until it has a margin. |
| `formal:spray_progress-prove` | Undecided: abc pdr reached the 2,400 s limit without a proof or a counterexample. Its last counterexample (case F4 in `doc/formal.rst`) was the harness's fault, which counted cycles in which a higher class holding tokens won the flow's plane as waiting; the harness now counts such a class as competing. The simulation twin `props:spray_progress_s1` passes in both simulators. |
| `coverage:cover` | 7 of 61 cover points not hit in the last run (`c_dep_takes_flush`, `c_serve_busy`, `c_spare_sets_next`, `c_five_results`, `c_split_write`, `c_sw_two_waiting`, `c_enq_drop`), listed in `doc/coverage.rst`. Lines (98.8 %) and branches (94.1 %) meet the 90 % target. |
| `mutant:32` | Row 32 (`chb_seg_parse.sv`, a stop flag of the parse loop cleared instead of set) survives the segmenter tests; not analysed yet. |
| `mutant:31` | Row 31 (`chb_seg_crc.sv`, the payload bound of the CRC chunk loosened by one bit) survives the segmenter tests. The extra bit lies past the payload, so the mutant may be equivalent; this has not been shown with an equivalence check. |
| `mutant:36` | Row 36 (`chb_ctrl_resync.sv`, the reset value of the adoption event set instead of cleared) survives `dv/unit/resync`: its testbench counts serves but not adoption events, so one extra count of `resync_adopted` after reset is not seen. It needs a check of the adoption events against the model. |

Weaknesses found by tests, probes or reasoning, and features not built yet:

| area | issue |
|---|---|
| pair resync | One serve or adoption runs at a time, class by class, so a reset adapter in a 256-adapter system needs about 255 times 8 operations of some tens of cycles each after the quiet time. A fresh context moves to the peer's next send sequence through skip cascades of up to a window each, up to 16,383 cycles per context, and holds the resequencer's lookup lane meanwhile. A serve moves the context only up to the last report and relies on the quiet time of at least twice the gap timeout for stored cells above it (the specification states the rule). Software-started resync is not built. Found by reasoning; `resync:*` runs exercise the handshake against a reference model of the units, not the units themselves. |
| control receive rate | The control-cell engine takes one received cell at a time and delivers one message a cycle, so control cells that arrive on one link faster than that fill its receive buffer (three cells since the receive change, two when this was seen) and the next cell is an overrun. After a reset of the whole system the adapters resynced in step and picked the same plane, so three 14-message cells arrived on one link of adapter 0 16 cycles apart and `sys_ci:single` counted an overrun in both simulators. Each adapter's plane rotation is now offset by its number and a serve no longer owes reports; a debug run of `sys_ci:single` in the event-driven simulator then showed no overrun during the resync. The receive rate itself is unchanged, and the Verilator runs of the system set were not repeated after this change. |
| silent source | A silent source is found from the reservations it holds (`src_busy_o`), not from open packets, so a source that dies with a packet open and no reservation left keeps that packet's granules until its pair resyncs. |
| resequencer lookup lane | One cascade runs at a time. A context whose next expected cell is stored waits while another context cascades, up to 4,096 cycles behind a skip across the whole window, and under heavy reordering the lane, not the table, limits the sustained arrival rate. Found by reasoning and a directed run in the proof build, not by a committed test. |
| report path | Every report kept by the egress credit scheduler goes to the resequencer, at up to one a cycle, and takes the arrival lane ahead of timers, cascade starts, flushes and arrivals, so a run of reports delays them by its length. Reports kept during the resequencer's init walk are not passed on. The top-level case of a flow whose last cells are dropped and skipped by the gap timeout has not been run yet. |
| reports from sources past the adapter count | The link receiver drops cells from a source at or above `adapter_count` (`bad_src`), and the control-cell engine drops messages from a sender at or above the built adapter count. A report from a source below the built count but at or above `adapter_count`, which reaches the egress credit scheduler only when `adapter_count` is lowered with cells in flight, is kept and passed to the resequencer, though that source is never granted. Found by reading, not tested. |
| receive rate | The link receive buffers cannot hold the fabric back, so a cell is safe only while the reassembler and the control-cell engine keep up (rule in `doc/link.rst`). The reassembler keeps up by rate, not by a bound: a cell whose granules find few usable banks (free granules left in only one or two banks) is written over several cycles, and more than about ten control cells arriving within two cell times still overrun a link. Found by reasoning, not by a committed test. |
| link slot share | The system testbench checks the control share only in `share`, where control is offered well above 1 slot in 16, by its count per link and the longest data run between control cells. That data takes every slot control leaves unused is not checked at the system level: the ports do not show whether a credited data cell waited at a link, and in `share` 14 to 15 % of slots stayed idle while sources were refused at admission, so credit, not the link, limited the data. Idle and early control slots are printed per link. |
| low-buffer watermark | Built in the egress credit scheduler (design review R2 and P4) and tested there alone with directed cases (`ecs_water:directed`). The reassembler's notices of open packets, which name the focus, are not checked by the reassembler's testbench, and the jumbo incast of R2 has not been run at the top level. A context whose packet completes and that opens another while it waits in the age queue keeps its place, so the focus can be a later packet of an old context rather than the oldest open packet. |
| forged grant within the cap | A grant ahead of the grants issued but within `grant_cap` is applied at the source, as the credit note says. From then on the source's reports acknowledge more grants than the destination issued and its cells carry `credit_cum` beyond the grant bytes, so the destination drops every report of that VOQ as bad and counts bad releases. Demand can stop reaching it, and the VOQ is then never granted again (seen once, in a run of seed 31, see `sys_ci:grant_beyond`). The specification has no way back for a count that is ahead at the source, so a forged or corrupted grant that passes the message checks stops its flow for good. |
| fault rate of the system runs | At 1e-5 corrupt cells per link a full-length run sees about one corrupt cell (none in `sys:faults`, seed 14), so exact counting of corrupt cells rests mostly on `fault_mix` (1e-4 of each kind) and on the forged and pulled cells of the fault tests. |
| system runs in Verilator | The Verilator build of the system top was started for the fault runs and stopped after 25 minutes at 9 of its 155 C++ files, on a machine with a load above 40, so the full-length fault runs and the new short runs were run in the event-driven simulator only. They ran on the RTL before the merge that brought the changes of the link receive rate, and were not run again after it. |
| timing | Synthesis of each unit alone at the slow corner (`make synth-units`, layout estimate) misses 1,739 ps in the segmenter alone, by 9.7 ns, on the multicast destination search in parse, which the pool's path had hidden. The pool is now split into allocation and placement stages and misses by 1.4 ns to a register when synthesized alone (1.8 ns between its ports); both stages still take their ops of a cycle in series. This is the second attempt at the segmenter's clock. `make synth` of the whole block completes (2.06 million cells, 2,939 macros, 16 minutes, 8.2 GB) and misses by 9.7 ns on the same segmenter path. `doc/timing.rst` has the paths. |
| module size | `chb_ctrl_resync` has 663 lines of logic and `chb_egress_credit` 614, past the house limit of about 600; neither has been split yet. |
| resequencer loss inference | Evidence bits clear whenever next expected moves, so a gap whose later cells all arrived before next expected reached it, from a source whose window is then full, is skipped only by its gap timeout. An exploratory run with an 8-context, 12-cell source window saw this for 3 of 375 lost cells; `reseq:inference` (4 contexts, 16-cell window) needed no timeout. |
| egress length bound | The egress scheduler charges a requested packet at the longest packet its queue has held since it was last empty, until the packet's length arrives. A queue that mixes short and long packets and never empties gets fewer packets in flight (110 bytes per cycle in the unit's `imix` run, against 120 with the earlier running estimate, which did not hold the pause bound). |
| system testbench | Written from the specification and run against the RTL by `make test` (short set) and `make test-system`. The short set was run on the current RTL except for the round-robin pointer per link of the spray scheduler; of the full-length runs only the fault runs listed above were, and only in the event-driven simulator. The top-level targets of throughput at 99 % of offered load, the 3 us delay target and recovery within 20 us are not met or not measured. The specification exposes no register for reservations or outstanding credit, so the flush test cannot check that they return to their idle values (design review R7), only that the flushed VOQ keeps being granted. |
| system build time | The Verilator build of the four-adapter top generates 131 MB of C++ in 124 files. The largest models (the system top, the spray and VOQ manager testbenches) compile their C++ at `-O0` through `verilator.flags`, because at `-Os` the VOQ manager testbench alone took over 20 minutes to compile and the system top 13 minutes. |
| coverage, formal, mutants | `make coverage`, `make formal` and `make mutants` run in CI. The figures of this landing in `doc/coverage.rst`, `doc/formal.rst` and the measured results come from one run of the CI script on a clean clone; that run found mutation row 12 on a line that had moved, which was then followed to its new line and killed in a run of its own. |
| layout | Not run. |
