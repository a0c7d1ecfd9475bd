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

Unit-level figures, measured by the unit testbenches at the sizes their file lists set,
and the figures of the system runs that finished. The 3 us delay target is met by the
short run at 90 % load in the event-driven simulator and missed by 0.33 us in one class
in Verilator. The top-level targets of 99 % of offered load in all-to-all traffic and
recovery within 20 us are not met, because those system runs fail (see known issues).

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
| all-to-all over four adapters, 64-byte packets, 400 Gb/s offered by each, full build | 1,534 Gb/s (event-driven simulator) and 1,538 Gb/s (Verilator) of 1,600 delivered, no loss | 99 % of offered | `make test TESTS=dv/sys_ci` (`a2a_64`, run of the CI script on this landing) |
| all-to-all at 400 Gb/s per source, 237 bytes, plane delays spread from 0 to 1,150 cycles, full build | no admission refusal, no loss; 1,316 Gb/s (event-driven simulator) and 1,354 Gb/s (Verilator) of 1,600 delivered over the 3,000-cycle window shifted by the mean delay (about 2,750 cycles) | 99 %, zero loss | same (`a2a_skew_237`) |
| cost of the system set in the full build against the pnr build (machine load 25 to 40) | Verilator build 571 s against 623 s (C++ 188 MB in 179 files), `a2a_64` 293 s against 291 s in Verilator and 325 s against 188 s in the event-driven simulator (449 s against 296 s of CPU, 4.2 GB against 3.0 GB), `a2a_skew_237` 266 s in Verilator and 340 s in the event-driven simulator | | same (`a2a_64`, `a2a_skew_237`, both builds) |
| one flow, 1,500-byte packets, 8 planes, full build | 397.6 Gb/s (event-driven simulator) and 397.5 Gb/s (Verilator) delivered of 400 offered, no loss | 400 Gb/s | same (`single`) |
| control cells on every link, all-to-all at 580 Gb/s per source, 8 classes, IMIX | 12.8 to 14.2 % of slots (data 69.5 to 70.7 %, idle 14.0 to 15.5 %), at most 15 data or idle cells between two control cells | at least 1 slot in 16 while control waits | `make test-system` (`share`, event-driven simulator, RTL before the third receive slot) |
| control cells on every link, the same load over a 3,000-cycle window | 13.9 to 17.7 % of slots (data 63.1 to 70.6 %), at most 15 data or idle cells between two control cells, no loss | at least 1 slot in 16 while control waits | `make test TESTS=dv/sys_ci` (`share`, event-driven simulator) |
| control cells on every link, all-to-all at 400 Gb/s, 1,500 bytes | 8.9 to 10.8 % of slots (data 71.3 to 71.8 %) | | `make test-system` (`a2a_1500`, event-driven simulator, RTL before the third receive slot) |
| all-to-all at 400 Gb/s per source, 1,500 bytes, equal plane delays | 1,509.3 Gb/s delivered of 1,600 (94.3 %), 32 packets refused at admission | 99 %, zero loss | `make test-system` (`a2a_1500`, event-driven simulator) |
| p99 delay above the ideal first-come first-served switch, 90 % uniform load, 8 classes, Poisson IMIX, 4,000-cycle window, full build | 2.05 to 2.64 us by class (event-driven simulator); 2.10 to 2.34 us in classes 0 to 6 and 3.33 us in class 7 (Verilator); about 420 packets a class, no loss | 3 us per class | `make test TESTS=dv/sys_ci` (`load90`, run of the CI script on this landing) |
| three sources converging on one port at 120 Gb/s each, IMIX | 359.1 Gb/s delivered of 360, no loss; p99 delay above the ideal switch 1.38 us | 99 %, zero loss | `make test-system` (`converge`, event-driven simulator, RTL before the third receive slot) |
| start of a 1,500-byte packet in to first cell on a link, credit held, full-length run | 23 to 39 cycles (8 packets) | 48 | `make test-system` (`latency`, event-driven simulator, RTL before the third receive slot) |
| last cell in on a link to end of packet out, same packets | 40 cycles | 64 plus the plane skew (0) | same |
| one flow, 1,500-byte packets, full-length run | 400.1 Gb/s delivered of 400, no loss | 400 Gb/s | `make test-system` (`single`, event-driven simulator, RTL before the third receive slot) |
| RTL line coverage, Verilator runs of `make test` | 98.9 % | 90 % | `make coverage` (run of the CI script on this landing) |
| RTL branch coverage, same runs | 94.4 % | 90 % | same |
| mutants killed | 25 of 30, 2 shown equivalent, 2 waived, 1 surviving (listed) | 30, at most 2 waived | `make mutants` (run of the CI script on this landing) |
| credit message model | 1,329,841 states, no error | | `make model` |
| resequencer pipeline model | 1,149,713 states, no error | | `make model` |
| resequencer, in-order and swapped-pair arrivals and releases | 1.000 per cycle | 1 per cycle (burst) | `make test TESTS=dv/unit/reseq` (`tput`) |
| resequencer cascade from the table, full build | 512 releases in 513 cycles | 1 per cycle | `make test TESTS=dv/unit/reseq_full` (`tput`) |
| 99 % of 1,600 Gb/s delivered again after plane 5 is pulled at full load, with 1e-5 corrupt cells and 1e-3 control loss | 14,328 cycles (24.9 us) | 20 us | `make test-system` (`fault_pull`, event-driven simulator) |
| the rate delivered before that pull (1,535 Gb/s) regained | 4,056 cycles (7.1 us) | | same |
| cells lost by that pull and skipped at the destinations, all counted | 24 inside the plane, 6 never sent (3 transmit drops, 3 cut entering the plane) | every loss counted | same |
| 99 % of 1,200 Gb/s delivered again after plane 5 is pulled under a 9,216-byte packet | 3,124 cycles (5.4 us) in the event-driven simulator, no receive overrun; not reached in Verilator, where the rate before the pull was 1,114 Gb/s | 20 us | `make test TESTS=dv/sys_ci` (`pull_jumbo`, run of the CI script on this landing) |
| plane rejoin after its link returns, `PH_CLEAN` 200, four failures soon after a rejoin and one after a long run | 205, 406, 805, 1,606, 1,606 and 205 cycles at every adapter, no loss | 1, 2, 4, 8, 8 and 1 times `PH_CLEAN` | `make test TESTS=dv/sys_ci` (`flap`, both simulators, run of the CI script on this landing) |
| forged grant within the cap, ahead of the grants issued to 2->3 class 1 by 12 | caught up by the next report (one `report_bad` at adapter 3, and 3 `release_bad` in the event-driven simulator, 0 in Verilator); all 1,312 packets delivered, flow 2->3 class 1 among them | flow recovers, every fault counted | `grant_beyond` of `dv/sys_ci`, run alone in both simulators with the commands of `dv/run_tests.sh` |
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
| `spray:flush_twice` | New. The request and credit unit lets two flushes of one VOQ use up a single sequence number when the second flush arrives while the first one's number is still owed, although every VOQ flush uses up one (the interface's sequence numbers). The run keeps the credit lane busy with a departure or a grant in almost every cycle, so an owed number can wait over 100 cycles for a free cycle, and every second flush is of the flow flushed just before. The first cell of the VOQ after the second flush carries one sequence number too few: VOQ 1498 carries 14 where 15 is due at cycle 4,591 (event-driven simulator), and VOQ 442 one below the 26 due at cycle 5,047 (Verilator). The destination still sees a gap, so the open packet is discarded either way. |
| `sys_ci:forged` | The forged report past the grants starts a pair resync, which covers the whole pair rather than one class, so cells of 0->1 in flight are dropped as unsynchronized and the test, which expects no loss, fails (Verilator). |
| `sys_ci:mc_rate_64` | The run delivers 64-byte copies to 4 destinations at 12.0 cycles a packet, which the specification's replay rule gives; the test still expects the 9 cycles of the earlier segmenter note. |
| `sys_ci:a2a_64` | All-to-all at 64 bytes delivers 1,534 Gb/s (event-driven simulator) and 1,538 Gb/s (Verilator) of the offered 1,600 (96 %, target 99 %) over its short window in the full build, with every packet byte-exact and in order and no admission refusal (`make test`, run of the CI script on this landing). Probes of the testbench found control cells carrying 1.6 to 1.7 messages each in 8 to 9 % of link slots, most of them in slots data left empty, and the sources short of credit: the spray scheduler finds no flow with a dequeue token in about a fifth of its link turns, and the egress credit schedulers have no reported demand to grant in 43 to 68 % of cycles. The report and grant granularity and the spray pointers are where the rest lies; no fix has been tried yet. |
| `sys_ci:a2a_1500` | All-to-all at 1,500 bytes delivers 1,438 Gb/s (event-driven simulator) and 1,539 Gb/s (Verilator) of the 1,600 offered (90 to 96 %, target 99 %) over its short window in the full build, with no loss (`make test`, run of the CI script on this landing). The limit is the credit at the sources, as for `sys_ci:a2a_64`. |
| `sys_ci:a2a_imix` | All-to-all IMIX delivers 1,571 Gb/s (event-driven simulator) and 1,557 Gb/s (Verilator) of the offered 1,600 (97 to 98 %, target 99 %) over its short window in the full build, with every packet byte-exact and in order (`make test`, run of the CI script on this landing). The limit is the credit at the sources, as for `sys_ci:a2a_64`. |
| `sys_ci:grant_beyond` | Passes in the event-driven simulator: the forged grant within the cap is caught up by the next report and flow 2->3 class 1 keeps delivering. In Verilator the assertion `a_grant_has_reservation` of the egress credit scheduler's reservations fails at adapter 3 (cycle about 37,500 of the simulation), so a grant left its first stage without the buffer seen a cycle earlier covering every reservation, or with its source at the cap, after the catch-up (`make test`, run of the CI script on this landing). Holding grants for one cycle after a catch-up's reservation did not clear it. Not analysed further. |
| `sys_ci:fault_pull` | With 1e-5 corrupt cells, control-cell loss and plane 5 pulled at full load, every loss counter is exact, but throughput is not back at 99 % of the offered 1,600 Gb/s within 20 us in either simulator, because the rate before the pull (1,391 Gb/s in the event-driven simulator and 1,525 Gb/s in Verilator) is itself under 99 %; that rate was back 2,293 and 3,285 cycles (4.0 and 5.7 us) after the pull (`make test`, run of the CI script on this landing). A debug run in the event-driven simulator showed nothing in the receive path holding recovery back: all 36 gaps of the pull were skipped by loss inference 131 to 831 cycles after it, none waited for its gap timeout and no receive buffer overran. |
| `sys_ci:pull_jumbo` | Passes in the event-driven simulator with no receive overrun: the spanning 9,216-byte packet is discarded and counted, and 99 % of 1,200 Gb/s is back 3,124 cycles (5.4 us) after the pull. The overruns seen before came from discard reclaim, which walked every discard one granule a cycle, so the open jumbo packets cut by the pull stopped rebuild for hundreds of cycles (now a piece engine and a chain engine, `doc/reassembler.rst`). In Verilator every loss counter is exact and no receive buffer overruns, but the rate before the pull is 1,114 Gb/s (93 % of the offered 1,200), which is back 2,393 cycles (4.2 us) after the pull, and the test ends its traffic about 3,600 cycles after the pull, because the pull waits until a 9,216-byte packet spans the plane; no 2,048-cycle window after the pull reaches 99 % (`make test`, run of the CI script on this landing). |
| `sys:a2a_64` | Full-length run of `make test-system`. In the event-driven simulator packets of 2->1 were lost (not delivered, overtaken by later packets of their flow) from cycle 11,125, with no fault injected; the run was then ended by the machine's memory limit before the counters were read. These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:a2a_65` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:a2a_237` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:a2a_1500` | Full-length run of `make test-system`. On the current RTL, in the event-driven simulator, it delivers 1,509.3 Gb/s of the 1,600 offered (94.3 %, target 99 %), and 32 packets were refused at admission (counted exactly) although no loss is allowed at 400 Gb/s per source. Not run in Verilator, because the four-adapter Verilator runs did not finish on the shared machine. |
| `sys:a2a_9216` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:a2a_imix` | Full-length run of `make test-system`. Not run on the current RTL: on the shared machine there was no time for it in either simulator. Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering. |
| `sys:converge` | Full-length run of `make test-system`. Passes in the event-driven simulator (359.1 Gb/s delivered of 360, no loss). These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:latency` | Full-length run of `make test-system`. Passes in the event-driven simulator. These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:reset_one` | Full-length run of `make test-system`. Not run since pair resync was built. The short run `sys_ci:reset_one` passes in both simulators in the full build, with the counters of the reset adapter expected from its reset (packets accepted 1,172 in Verilator and 1,113 in the event-driven simulator, each equal to the packets it took and sent since the reset), the `ID` read set up and a host start presented in the first cycle after the reset, and the start taken when init ended 2,049 cycles later. |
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
| `sys:flap` | New; the full-length run was not run. The short run `sys_ci:flap` passes in both simulators. |
| `sys:forged` | New; the full-length run was not run. See `sys_ci:forged`. |
| `sys:grant_beyond` | New; the full-length run was not run. The short run `sys_ci:grant_beyond` passes in both simulators. |
| `sys:flush_grant` | New; the full-length run was not run. See `sys_ci:flush_grant` for the shortened run. |
| `sys:share` | Full-length run of `make test-system`. In the event-driven simulator every adapter counted 30 to 50 receive overruns with no fault injected, which became 26 to 41 skipped gaps and lost the packets they touched. The control share checks passed (control 12.8 to 14.2 % of slots on every link, longest data run 15). These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:a2a_skew_64` | Full-length run of `make test-system`. New run (all-to-all with plane delays spread to 2 us); not run yet on the shared machine. |
| `sys:a2a_skew_65` | Full-length run of `make test-system`. New run (all-to-all with plane delays spread to 2 us); not run yet on the shared machine. |
| `sys:a2a_skew_237` | Full-length run of `make test-system`. New run (all-to-all with plane delays spread to 2 us); not run yet on the shared machine. |
| `sys:a2a_skew_1500` | Full-length run of `make test-system`. In the event-driven simulator, with plane delays spread from 0 to 1,150 cycles, packets were refused at admission from cycle 12,950 (about 6,600 cycles into the traffic) until the run stopped at 1,000 errors, although no loss is allowed at 400 Gb/s. The cause is not analysed; the 1K-cell ingress buffer of the pnr build may be short of the credit round trip at this skew. These results are from the RTL before the third receive slot, the faster control-cell intake and pair resync landed, and were not repeated on them. Not run in Verilator on the current RTL: its runs did not finish on the shared machine. |
| `sys:a2a_skew_9216` | Full-length run of `make test-system`. New run (all-to-all with plane delays spread to 2 us); not run yet on the shared machine. |
| `sys:seq_wrap` | Full-length run of `make test-system`, now one flow of 9,216-byte packets offered at 560 Gb/s to four 150 Gb/s ports, so its sequence advances at the links' cell rate, with sequences 16,383 and 0 dropped and a copy of 16,370 sent 2,000 cycles late. Run once in Verilator (full build, warm 1,500): the flow reached the wrap about 36,000 cycles into traffic, both drops and the late copy were made, and the copy was counted as a duplicate. Adapter 1 also counted 30 receive overruns with no other fault injected, which became 30 more gaps (32 skipped against 2), and three packets sent just after the wrap were lost (not delivered, overtaken by later packets of their flow). The cause is not analysed. Its run in the event-driven simulator was ended by the machine's memory limit before traffic began and was not repeated. It is kept out of the short set because it runs about 68,000 cycles (15 minutes in Verilator). |
| `sys_ci:a2a_skew_237` | With plane delays spread from 0 to 1,150 cycles (2 us), the full build refuses no packet and loses none, but delivers 1,316 Gb/s (event-driven simulator) and 1,354 Gb/s (Verilator) of the offered 1,600 over the 3,000-cycle window shifted by the mean delay of about 2,750 cycles (`make test`, run of the CI script on this landing). The window may be too short for the credit loop to reach its rate at this skew; the full-length `sys:a2a_skew_237` was not run. In the pnr build the same run refused packets at admission from cycle 19,398 (Verilator) and 20,166 (event-driven simulator), so its 1K-cell buffers set that limit, and the system set now runs the full build. |
| `sys_ci:load90` | In Verilator the p99 delay above the ideal switch is 3.33 us in class 7 against 3 us, and 2.10 to 2.34 us in classes 0 to 6; the event-driven simulator passes with 2.05 to 2.64 us (`make test`, run of the CI script on this landing, about 420 packets a class over the 4,000-cycle window). Earlier runs of the same test on the RTL before the owed control slot change passed in both simulators (2.16 to 2.90 us), so the class 7 figure sits near the target and moves with small changes of timing. |
| `formal:credit-bmc` | Undecided. The simulation twin's failure (case F3 in `doc/formal.rst`) was the harness's: it let the charges of queued cells change. The corrected harness, which takes departures from any scheduler that keeps the token rule, passes in simulation, but the bounded proof stops at step 16, the first step at which a departure reaches the check: abc bmc3, Yices and Bitwuzla did not finish that step (the longest run 13 minutes on that step), so the property is not established by proof. |
| `formal:spray_progress-prove` | Undecided: abc pdr reached the 2,400 s limit without a proof or a counterexample. Its last counterexample (case F4 in `doc/formal.rst`) was the harness's fault, which counted cycles in which a higher class holding tokens won the flow's plane as waiting; the harness now counts such a class as competing. The simulation twin `props:spray_progress_s1` passes in both simulators. |
| `coverage:cover` | 3 of 62 cover points not hit in the run of the CI script on this landing: `c_serve_busy` (`chb_ctrl_resync`), `c_spare_sets_next` (`chb_reasm_queues`) and `c_five_results` (`chb_reasm_rebuild`), which need cases in the resync and reassembler benches (stimulus for each in `doc/coverage.rst`). Lines (98.9 %) and branches (94.4 %) meet the 90 % target. |
| `mutant:32` | Row 32 (`chb_seg_parse.sv`, a stop flag of the parse loop cleared instead of set) survives the segmenter tests. The flag is set where a multicast start waits for its group lookup. That branch changes no state and leaves the piece index where it is, so without the flag the later passes of the loop look at the same piece and make the same request, and no output differs. The mutant is equivalent by reading, so no test can kill it. The equivalence check of `make mutants` has not shown it: a trial run on `chb_seg_parse` was stopped by its 30-minute limit with 405 of 11,682 signal pairs proven and none failed. |

Weaknesses found by tests, probes or reasoning, and features not built yet:

| area | issue |
|---|---|
| pair resync | One serve or adoption runs at a time, class by class, so a reset adapter in a 256-adapter system needs about 255 times 8 operations of some tens of cycles each after the quiet time. A fresh context moves to the peer's next send sequence through skip cascades of up to a window each, up to 16,383 cycles per context, and holds the resequencer's lookup lane meanwhile. A serve moves the context only up to the last report and relies on the quiet time of at least twice the gap timeout for stored cells above it (the specification states the rule). Software-started resync is not built. Found by reasoning; `resync:*` runs exercise the handshake against a reference model of the units, not the units themselves. |
| control receive rate | The control-cell engine takes one received cell at a time and delivers one message a cycle, so control cells that arrive on one link faster than that fill its receive buffer (three cells since the receive change, two when this was seen) and the next cell is an overrun. After a reset of the whole system the adapters resynced in step and picked the same plane, so three 14-message cells arrived on one link of adapter 0 16 cycles apart and `sys_ci:single` counted an overrun in both simulators. Each adapter's plane rotation is now offset by its number and a serve no longer owes reports; a debug run of `sys_ci:single` in the event-driven simulator then showed no overrun during the resync. The receive rate itself is unchanged, and the Verilator runs of the system set were not repeated after this change. |
| resequencer lookup lane | One cascade runs at a time. A context whose next expected cell is stored waits while another context cascades, up to 4,096 cycles behind a skip across the whole window, and under heavy reordering the lane, not the table, limits the sustained arrival rate. Found by reasoning and a directed run in the proof build, not by a committed test. |
| report path | Every report kept by the egress credit scheduler goes to the resequencer, at up to one a cycle, and takes the arrival lane ahead of timers, cascade starts, flushes and arrivals, so a run of reports delays them by its length. No report can be kept during the resequencer's init walk, since the link receivers take no cell until it ends; the top asserts this (`a_kept_report_taken`), but no system run has been made since the assertion was added. The top-level case of a flow whose last cells are dropped and skipped by the gap timeout has not been run yet. |
| receive rate | The link receive buffers cannot hold the fabric back, so a cell is safe only while the reassembler and the control-cell engine keep up (rule in `doc/link.rst`). The reassembler keeps up by rate, not by a bound: a cell whose granules find few usable banks (free granules left in only one or two banks) is written over several cycles, and more than about ten control cells arriving within two cell times still overrun a link. Found by reasoning, not by a committed test. |
| link slot share | The system testbench checks the control share only in `share`, where control is offered well above 1 slot in 16, by its count per link and the longest data run between control cells. That data takes every slot control leaves unused is not checked at the system level: the ports do not show whether a credited data cell waited at a link, and in `share` 14 to 15 % of slots stayed idle while sources were refused at admission, so credit, not the link, limited the data. Idle and early control slots are printed per link. |
| low-buffer watermark | Built in the egress credit scheduler (design review R2 and P4) and tested there alone with directed cases (`ecs_water:directed`). The reassembler's notices of open packets, which name the focus, are not checked by the reassembler's testbench, and the jumbo incast of R2 has not been run at the top level. A context whose packet completes and that opens another while it waits in the age queue keeps its place, so the focus can be a later packet of an old context rather than the oldest open packet. |
| forged grant within the cap | A forged grant within `grant_cap` and ahead of the grants issued is applied at the source, and the destination catches up with the next report that counts at most `grant_cap` grants ahead (credit note, section Reports). Several forged grants that together put a source more than `grant_cap` ahead are not caught up, and that flow stops until a pair resync, which bad reports do not start. Moving issued up in steps of `grant_cap` per bad report, with credit sync asking for the next report, would bring such a flow back, but then one forged report far ahead would also reserve `grant_cap` grants; it was not built or model-checked. The cells that spend forged credit are unreserved until the report arrives; they fit in the watermark margin for a step of up to `low_water / 66` grants above the watermark, and otherwise can leave a cell short of buffer, dropped as `no_buffer` and counted (bound in the credit note). The credit message model checks the catch-up for one forged grant one ahead, not several. Found by reasoning, not by a committed test. |
| fault rate of the system runs | At 1e-5 corrupt cells per link a full-length run sees about one corrupt cell (none in `sys:faults`, seed 14), so exact counting of corrupt cells rests mostly on `fault_mix` (1e-4 of each kind) and on the forged and pulled cells of the fault tests. |
| system runs in Verilator | The Verilator build of the system top was started for the fault runs and stopped after 25 minutes at 9 of its 155 C++ files, on a machine with a load above 40, so the full-length fault runs and the new short runs were run in the event-driven simulator only. They ran on the RTL before the merge that brought the changes of the link receive rate, and were not run again after it. |
| timing | Synthesis of each unit alone at the slow corner (`make synth-units`, layout estimate) misses 1,739 ps in the segmenter alone, by 1.6 ns (-1,588 ps), from `flush_valid_i` through placement to the flush cut counter; between registers the worst path runs from parse through the request stage to the group queue and misses by 1.4 ns. The multicast destination search, which missed by 9.7 ns, now has a stage of its own, parse registers its group lookup, and the pool's allocation builds its closes beside its candidates. This is the third attempt at the segmenter's clock. `make synth` of the whole block was last run before these changes (2.06 million cells, 2,939 macros, 16 minutes, 8.2 GB) and missed by 9.7 ns on the old multicast path. `doc/timing.rst` has the paths. |
| resequencer loss inference | Evidence bits clear whenever next expected moves, so a gap whose later cells all arrived before next expected reached it, from a source whose window is then full, is skipped only by its gap timeout. An exploratory run with an 8-context, 12-cell source window saw this for 3 of 375 lost cells; `reseq:inference` (4 contexts, 16-cell window) needed no timeout. |
| discard reclaim | Discards of one piece are freed at one a cycle by their own engine, but longer chains (open packets cut by a gap, bad packets) wait in a queue of 8 per rebuild lane and are walked one granule a cycle. A pull that cuts more multi-piece open packets at one adapter than these queues hold stops rebuild while the chain engine walks them, about two cycles per cell of each packet, and a stop past two cell times overruns the link receive buffers. `sys_ci:pull_jumbo` cuts up to four 9,216-byte packets per adapter and saw no overrun; a system of 256 adapters and 8 classes can have far more contexts open. Found by reasoning. |
| egress length bound | The egress scheduler charges a requested packet at the longest packet its queue has held since it was last empty, until the packet's length arrives. A queue that mixes short and long packets and never empties gets fewer packets in flight (110 bytes per cycle in the unit's `imix` run, against 120 with the earlier running estimate, which did not hold the pause bound). |
| system testbench | Written from the specification and run against the RTL by `make test` (short set) and `make test-system`. The short set was run on the current RTL except for the round-robin pointer per link of the spray scheduler; of the full-length runs only the fault runs listed above were, and only in the event-driven simulator. The top-level targets of throughput at 99 % of offered load, the 3 us delay target and recovery within 20 us are not met or not measured. The specification exposes no register for reservations or outstanding credit, so the flush test cannot check that they return to their idle values (design review R7), only that the flushed VOQ keeps being granted. Both system sets now build the full configuration; of the short set only `a2a_64`, `a2a_skew_237`, `reset_one`, `load90`, `latency` and `single` were run on it in this branch, so the other runs' results listed here are from the pnr build. |
| system build time | The Verilator build of the four-adapter top in the full build generates 188 MB of C++ in 179 files and took 571 s with two jobs on the shared machine (the pnr build 623 s under heavier load). The largest models (the system top, the spray and VOQ manager testbenches) compile their C++ at `-O0` through `verilator.flags`, because at `-Os` the VOQ manager testbench alone took over 20 minutes to compile and the system top 13 minutes. |
| coverage, formal, mutants | `make coverage`, `make formal` and `make mutants` run in CI. The figures of this landing in `doc/coverage.rst`, `doc/formal.rst` and the measured results come from one run of the CI script on a clean clone; that run found mutation row 12 on a line that had moved, which was then followed to its new line and killed in a run of its own. |
| CI time | The CI script on this landing spent 56 minutes in lint, elaboration and `make test` (the system set now builds the full configuration, whose runs take up to 13 minutes in Verilator on a loaded machine), 3 minutes in coverage and 10 in mutants, with the proofs beside them, about 70 minutes in all against the half hour the requirements aim at. The system set (24 runs in each simulator) takes most of it. |
| layout | Not run. |
