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
- Pair resync after the reset of one adapter, with counts adopted from the peer,
  recovery from a source that falls silent, and a resync of one class after a report
  too far ahead.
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
make lint         # Verilator -Wall and slang on every build
make test         # unit tests in both simulators, short system set in one each
make elab         # design read for synthesis: no latch, loop, undriven or multiply driven net
make coverage     # line, branch and cover point coverage of the last make test
make formal       # proofs of the five properties at the proof size
make formal-long  # progress proof tasks with the links' hand-back (outside CI)
make mutants      # deliberate one-line faults, each run against its unit test
make test-system  # every system run, short and full-length, in both simulators (outside CI)
make model        # protocol models (outside CI)
make synth        # the whole block at 575 MHz (outside CI)
make pnr          # layout, unit by unit, of the pnr build (outside CI)
```

`make test TESTS=dv/unit/NAME` runs one test folder. The system testbench joins four
adapters through eight plane models. Its short set (`dv/sys_ci`, and one run in each of
the builds without packing or multicast) runs in `make test`, each run in the simulator
its runs line names, and `make test-system` runs every system run in both. The test
command used by CI is `make test`, called by `.ci/run` with the other steps. The tools
that run each step are listed in [tools/README.rst](tools/README.rst). `make pnr` takes
the pnr build unit by unit, because the block is far past 40,000 cells: every module
that the top instantiates is laid out from `syn/config.mk` and `syn/chb.sdc`, the top
itself holds only instances and wires, and the target ends with the netlist test of the
top on the netlist of `make synth`, so `make synth` runs first.

## Measured results

| figure | measured | target | measured by |
|---|---|---|---|
| all-to-all, four adapters, 400 Gb/s offered by each, at 64, 65, 237, 1,500 bytes and IMIX | at full length 1,599.8 to 1,602.9 Gb/s in Verilator and 9,216 bytes at 1,552.4 (97.0 %); in the event-driven simulator 64, 65, 237 bytes and IMIX pass, 1,500 bytes reach 1,538.5 (96.2 %) and 9,216 bytes 1,438.4 (89.9 %); no loss and no overrun in any; the short 64-byte run 1,594.3 (99.6 %) in Verilator on this landing's RTL; the full-length figures are from the last landing | 99 %, zero loss | `make test-system` (`sys:a2a_*`), `make test` (`sys_ci:a2a_64`) |
| the same with plane delays spread over 2 us | 96.4 to 98.3 % in Verilator and 96.7 to 98.9 % in the event-driven simulator at 64 to 1,500 bytes and IMIX (1,500 bytes passes in Verilator and 237 bytes in the event-driven simulator), 9,216 bytes at 96.7 and 88.5 %; no loss in any; 95.4 % in the short 237-byte run | 99 %, zero loss | `make test-system` (`sys:a2a_skew_*`, `sys:skew`), `make test` (`sys_ci:a2a_skew_237`) |
| one flow, 1,500-byte packets | passes at full length in both simulators on the last landing, 392.9 Gb/s in the short run (Verilator); 391.0 at 2 us skew in both | 400 Gb/s | `make test-system` (`sys:single`, `sys:single_skew`), `make test` (`sys_ci:single`) |
| p99 delay above the ideal output-queued switch, 90 % load, per class | short run: class 7 at 3.07 to 3.11 us (Verilator) and a pass in the event-driven simulator; full length: 2.25 to 2.94 us in seven classes and 3.17 us in class 7 (Verilator), 2.06 to 2.89 us in six classes and 3.55 and 3.94 us in classes 6 and 7 (event-driven simulator), no loss | 3 us | `make test` (`sys_ci:load90`), `make test-system` (`sys:load90`) |
| credit loop round trip, mean by Little's law | 652 to 697 cycles at equal delays, 2,084 to 2,550 at 2 us skew (Verilator, full length) | budget 707 and 2,907 (`doc/credit.rst`) | `make test-system` (`sys:a2a_*`) |
| control cells per link at full load | 2.13 to 2.24 % of slots (Verilator, full length) | under 1 in 32 | same |
| SOP in to first cell on a link, 1,500 bytes, empty system, credit held at the source | with the real units from segmenter to link, 33 to 34 cycles on a fresh VOQ and 33 to 48 on a VOQ whose plane round has 1 to 8 links left, every count at all 16 slot phases, 176 packets a run (both simulators, with and without keepalives); the first copy of a multicast packet on the same counts of links left, fresh VOQs included, each at all 16 slot phases, with groups of one member and of several, 176 packets a run: 33 to 34 cycles on a fresh VOQ and 33 to 48 with 1 to 8 links left (both simulators, with and without keepalives), every cell of the replayed copies sent and in its plane round; at the ports of the whole adapter 33 to 36 cycles for eight packets of four adapters, and 33 to 47 cycles for 16 packets with 1 to 8 links left in the round (Verilator) | 48 | `make test` (`latency:keepalive`, `latency:no_keepalive`, `latency:mc_keepalive`, `latency:mc_no_keepalive`, `sys_ci:latency`, `sys_ci:latency_round`) |
| SOP in to first cell on a link of the first copy of a multicast packet, 1,500 bytes, group of one destination, empty system, credit held at the source | at the ports of the whole adapter, 33 to 48 cycles with one link left in the round over all 16 phases against that link's cell boundary; at the two slowest phases, the worst with 1 to 8 links left is 48, 46, 44, 42, 40, 38, 36 and 34 cycles (30 packets a run, the same in both simulators and with keepalives off) | 48 | `make test` (`sys_ci:latency_mc`), `make test-system` (`sys:latency_mc_no_keepalive`) |
| last cell in to EOP out, same packets | 41 to 43 cycles (event-driven simulator, short run) | 64 plus the skew (0) | `make test` (`sys_ci:latency`) |
| multicast at the top: every group kind, rewrites in flight, a refused copy, a plane pull, jumbo and short packets sharing beats | every copy once, byte-exact, in order, none outside its group, in the short and full-length runs of both simulators; copies refused only at the congested VOQ | | `make test` (`sys_ci:mc_*`), `make test-system` (`sys:mc_*`) |
| rate delivered from 20 us after a plane is pulled at full load to the end of the run, the plane left out | short runs (Verilator): 101.8 % with 1e-5 corrupt cells and control loss, 100.4 % under 9,216-byte packets, 100.3 % after a control flood; full length before this landing's spray and link changes: 99.83 % with faults, 100.25 % with no fault, 100.69 % with the plane returned, 97.1 % under 9,216-byte packets | 99 % of the offered load | `make test` (`sys_ci:fault_pull`, `pull_jumbo`, `ctrl_flood`), `make test-system` (`sys:fault_pull`, `plane_pull`, `plane_rejoin`, `pull_jumbo`) |
| multicast copies, 64-byte packets to 4 destinations, host held off 94.4 % of its cycles | 126.47 Gb/s at 8.98 cycles a packet (event-driven simulator) | 90 % of the 130.84 Gb/s the replay rule of `doc/interface.rst` gives | `make test` (`sys_ci:mc_rate_64`) |
| builds without packing, without multicast and without both | one packet per cell; every multicast start counted as an empty group | as specified | `make test` (`sys_nopack`, `sys_nomc`, `sys_nopack_nomc`) |
| segmenter, start of a 1,500-byte packet to first cell: unicast, behind a held packet, first multicast copy | 16, 16 and 16 cycles | 16 (share in `doc/interface.rst`) | `make test TESTS=dv/unit/segmenter` (`latency`) |
| packing of 64-byte packets, up to 32 and at 64 active VOQs | 476 to 484 and 296 to 301 Gb/s | stated in `doc/segmenter.rst` | same (`rate`) |
| spray scheduler, single flow over 8 and 7 planes | 0.5 and 0.4375 cells per cycle | 400 Gb/s | `make test TESTS=dv/unit/spray` (`single_flow`) |
| spray scheduler, live links' slots used with one plane down, flows short of credit | 100 % | 99 % | `make test TESTS=dv/unit/spray` (`slots_down`, `slots_down_6`) |
| spray scheduler, departed cells per plane of a flow flushed six times in its bursts | at most one apart | at most one apart | same (`flush_balance`) |
| data cell that its link cannot send (class in xoff 5,200 cycles, plane down, PCS stalled 3,000 cycles), spray and eight links | every cell sent once on another link, none lost, at most 198 cycles from push to first beat while some link could carry it (`handback_mixed`, event-driven simulator); in the hand-back runs 5 to 11 loss inferences a run held back by the `no_evidence` flag and no handed-back cell inferred lost | no loss, within the gap timeout (2,300) | `make test TESTS=dv/unit/spill` |
| reassembler, 64-byte packets sustained, and 1,500-byte packets | 1.46 packets and 214 bytes per cycle | 1.36 packets, 128 bytes | `make test TESTS=dv/unit/reasm` (`perf64`, `perf1500`) |
| cell writer's turn after a cell arrives: 64 and 1,500 bytes, the fullest credit fill with free granules in few banks, the same fill with two banks read, 48 cut packets | within 8 cycles, no cell split | 16 (receive slots) | `make test TESTS=dv/unit/reasm` (`turn64`, `turn1500`, `crowded`, `split_credit`, `cut_chains`) |
| cell writer's turn, packed 64- and 65-byte packets of three sources in every class and port at the full cell rate | 8 cycles, the resequencer's output never refused | 16 (receive slots) | `make test TESTS=dv/unit/reasm` (`turn_packed`, `turn_packed_65`) |
| cells beyond the credit figure, written over several cycles | 18 cells over two cycles, every packet whole and in order, turns up to 14 cycles | | same (`split_beyond`) |
| resequencer arrival wait beside full report cells and a burst of due timers, arrivals at the rate of eight links | 1 cycle; the last cell of a link burst taken 11 cycles after it is ready; no report refused | 1 and 12 cycles (`doc/resequencer.rst`, inside the 16-cycle receive slot) | `make test TESTS=dv/unit/reseq_full` (`flood`) |
| resequencer arrivals beside a 48-cell cascade and eight link bursts | no arrival waited; the last cell of a burst taken 8 cycles after it is ready | 1 and 12 cycles | `make test TESTS=dv/unit/reseq_full` (`cascade`) |
| pair resync of a reset adapter with every peer answering at once, 256 adapters | one hello and one commit per peer, every answer adopted, none ignored; 255 peers in about 152,000 cycles | every pair synchronized, no answer dropped | `make test TESTS=dv/unit/resync_pnr` (`many_255`) |
| data cell's wait in a link receive slot, eight links at back-to-back cells, writer at its latest turn | at most 15 cycles | 16 | `make test TESTS=dv/unit/rxcheck` |
| resequencer move of a fresh context across 4,096 numbers, and a cascade beside it | 6 cycles after the flush, one gap item; cascade 14 cycles | bound table of `doc/resequencer.rst` | `make test TESTS=dv/unit/reseq` (`move_flush`, `move_timer`) |
| grant pacing into one destination with port rates summing to 320 Gb/s under pause patterns, then 200 Gb/s after a rate write | bytes sent within the bucket's bounds in every phase, in both simulators at 5,000-cycle phases and in Verilator at 12,000; the grants issued (probe inside the adapter) are within one of the bucket's gain in every phase (169 against 169.8 with no port paused, 64 against 63.7 with ports 8 to 15 paused), and one grant was issued in 4,000 cycles with every port paused | within 4 grants of the bucket's gain, by the bounds of `doc/system_test.rst` | `make test` (`sys_ci:pace`), `make test-system` (`sys:pace`) |
| control flood at the top: full control cells on every link into one adapter, data at full rate | no data lost, 129 control overruns counted, 99 % back 3.6 us after the flood (event-driven simulator) | zero data loss, every overrun counted | `make test TESTS=dv/sys_ci` (`ctrl_flood`) |
| forged grants past the catch-up step, a forged report, and a forged grant behind a paused port | class resync counted and the flow back; only the forged flow loses cells, each counted (both simulators) | no other flow loses a cell | `make test` (`sys_ci:forged`, `forged_far`, `forged_pause`) |
| control bursts at the top, real control cells to adapter 2 held in the planes: one cell a link every 128 cycles on all eight links in step, then a cell in every slot for 1,024 cycles, 1 % control loss and corruption | rated bursts: 94 cells in 12 slots, each slot on all eight links in one cycle, no overrun, 279 malformed messages counted against 279 sent; full burst: 504 cells, 432 control overruns and 72 cells taken whole, the most the engine's rate allows being 74; no data lost, every report number of a VOQ sent once and in order, every data cell within the grants delivered to its source (event-driven simulator) | no overrun at the engine's rate, every cell taken whole or counted | `make test` (`sys_ci:ctrl_burst`) |
| control flood: full control cells at twice the share, and on every slot | none dropped; every dropped cell counted as a control overrun | | `make test TESTS=dv/unit/ctrl_engine` (`flood`) |
| control message latency of a hot pair, 255 destinations pending | 412 cycles worst | 600 (stated bound) | same (`hot_pair`) |
| host transmit, 1,500-byte and 64-byte packets | 127.7 bytes and 2.00 packets per cycle | 128 bytes, 2 packets | `make test TESTS=dv/unit/egress_sched` (`tput1500`, `tput64`) |
| latest start after pause, behind jumbo packets | 37 cycles | 64 | same (`pause_jumbo`) |
| egress buffer held at its grant limit by a host held off (ready low, or 12 of 16 ports paused) and then drained, one adapter fed by three sources at 480 Gb/s of 64 to 120 bytes | limit reached 14,872 to 16,487 cycles after the hold with at least 495 of 16,384 granules free, 533 to 538 Gb/s on the host bus after the release, no loss, no buffer or handle drop and no overrun, free counts back to 16,384 and 12,240 (both simulators) | no loss | `make test` (`sys_ci:egress_stall`, `egress_pause`) |
| spray progress bound, flow dequeued within | with the links' hand-back: a wait of 74 cycles found, so 73 fails; 74 checked to depth 82 only, which covers waits that begin by cycle 6; no unbounded proof; with the hand-back ports tied off: 67 proved by induction (66 also proves, 65 fails) | a stated bound | `make formal-long` (`spray_progress-bmc`, `bound_cover`, `prove`), `make formal` (`spray_progress-tied_off`) |
| credit message model (five start-state runs), resequencer pipeline model | 2,577,218 and 551,363 states, no error; longest run 55 s against the 300 s limit | | `make model` |
| RTL line and branch coverage | 98.7 % and 94.4 %; 95 of 96 cover points | 90 % | `make coverage` |
| mutants | 36 rows on this landing's RTL: 31 killed, 3 shown equivalent, 2 waived, 0 surviving | 30, at most 2 waived | `make mutants` |
| whole block at the slow corner, full build | 2,423,102 cells, 3,192 macros, 3.13 mm2, -162 ps (the VOQ manager's admission at full size) | no negative slack at 575 MHz | `make synth` (`doc/timing.rst`) |
| units alone, pnr build, slow corner | on this landing's final RTL `chb_link_tx` +3 ps, `chb_reseq` +26, `chb_ctrl_resync` +7, `chb_reasm` +19, `chb_spray` +22, `chb_req_credit` +37 and `chb_egress_credit` 0 (meets); `chb_segmenter` +59 on its current RTL; `chb_resync_gate` +4 (its count of drops now registered);  the other units meet from earlier runs with their RTL unchanged | no negative slack at 575 MHz | the synthesis script on one unit (`doc/timing.rst`) |
| resequencer alone, full build, slow corner | +26 ps, 87,335 cells, 256 macros, before this landing's intake and inference changes | no negative slack at 575 MHz | `make synth TOP=chb_reseq` |
| netlist of the top from unknown state, full build | every control output known from the fourth cycle after reset; five packets looped back through the eight links to the adapter itself, byte-exact and in order, 956 cycles after the last was sent; 2,433,793 cells, about 3,600 cycles in 209 s | one top-level test passes, control outputs known after reset | `make gate-sim` (`doc/timing.rst`) |
| layout, unit by unit, pnr build | 14 of the 16 units pass at both corners with every net routed, no DRC violation and the routed netlist proved equal to its RTL, each on its current RTL; least setup at the slow corner 12.1 ps (`chb_segmenter`), least hold at the fast corner 1.9 ps (`chb_plane_health`); `chb_reasm` misses setup by 5.3 ps and hold by 1.1 ps, its proof unfinished; `chb_ctrl_engine` misses setup by 441.5 ps and hold by 1.5 ps; the units ran a few at a time, not in one call | every net routed, no DRC, no negative slack at both corners | `make pnr` (`doc/timing.rst`, Layout) |
| CI script on a clean clone | on the RTL with the control-cell engine's timing change, beside no other job: lint and elaboration clean, `make test` 620 runs passing, 5 listed and `sys_ci:share` failing (the change was then taken back; the script was not run again on the final commit), 13,144 s of runs one after the other; coverage, mutants and proofs as in the rows above | 90 minutes on 2 cores, about 25 on 8 | `.ci/run` |

## Known issues

The runs listed here fail today and stay in the suite. A run's targets column names the
target checks whose miss is excused: the test runner reports the run as an expected
failure only when every failure it printed is a `TARGET MISS:` line of a listed target,
and any other failure, a crash or a time-out fails it as any other run. A listed run that
passes is reported as a pass. Proof tasks (`formal:`), coverage shortfalls (`coverage:`)
and surviving mutants (`mutant:`) listed here are unmet checks that their make targets
report as such. The detail of each, and the weaknesses found by tests, probes or
reasoning, are in [doc/open_issues.rst](doc/open_issues.rst).

| test | targets | reason |
|---|---|---|
| `reasm:perf64_burst` | `burst_rate` | Packed 64-byte packets leave in bursts at 1.44 packets per cycle against 2, capped by two granule reads a cycle. |
| `reasm:perf64_burst_nopack` | `burst_rate` | The same burst target missed without packing, at 1.8 packets per cycle. |
| `sys_ci:single` | `throughput` | 392.8 of 400 Gb/s in Verilator with no loss; the source waits for credit in part of its cycles. |
| `sys_ci:load90` | `p99` | The p99 delay above the ideal switch of classes 4 and 5 is 3.10 and 3.01 us in Verilator against 3 us, with no loss; the figure has sat at the target over the last landings, moving between classes from run to run. |
| `sys_ci:a2a_skew_237` | `throughput` | 1,526.1 of 1,600 Gb/s (95.4 %) at 2 us skew with no loss; the destinations lack the demand the waiting sources hold (`doc/credit.rst`). |
| `sys_ci:pull_jumbo` | `recovery` | 1,169.8 of 1,200 Gb/s (97.5 %) delivered from 20 us after the pull under 9,216-byte packets in the short run (Verilator), with no loss; the run passed on the last landing at 100.4 %. Not analysed. |
| `sys:a2a_1500` | `throughput` | Passes in Verilator; 1,538.5 of 1,600 Gb/s (96.2 %) with no loss in the event-driven simulator. The destinations lack the demand the waiting sources hold (`doc/credit.rst`). |
| `sys:a2a_9216` | `throughput` | 1,552.4 Gb/s (97.0 %) in Verilator and 1,438.4 (89.9 %) in the event-driven simulator, with no loss. |
| `sys:ctrl_loss` | `throughput` | Passes in Verilator; 1,569.0 of 1,600 Gb/s (98.1 %) with no loss in the event-driven simulator, the same shortfall of demand as `sys:a2a_1500` without control faults. |
| `sys:skew` | `throughput` | IMIX at 2 us skew, 98.3 % in Verilator and 98.9 % in the event-driven simulator, with no loss. |
| `sys:load90` | `p99` | p99 delay above the ideal switch of class 7 at 3.17 us in Verilator, and of classes 6 and 7 at 3.55 and 3.94 us in the event-driven simulator, against 3 us, with no loss. |
| `sys:single_skew` | `throughput` | One flow at 2 us skew, 391.0 of 400 Gb/s with no loss in both simulators. |
| `sys:a2a_skew_64` | `throughput` | 96.4 % in Verilator and 97.6 % in the event-driven simulator at 2 us skew, with no loss. |
| `sys:a2a_skew_65` | `throughput` | 98.2 % in Verilator and 98.4 % in the event-driven simulator at 2 us skew, with no loss. |
| `sys:a2a_skew_237` | `throughput` | 97.1 % at 2 us skew in Verilator with no loss; passes in the event-driven simulator. |
| `sys:a2a_skew_1500` | `throughput` | Passes in Verilator; 96.7 % at 2 us skew with no loss in the event-driven simulator. |
| `sys:a2a_skew_9216` | `throughput` | 96.7 % in Verilator and 88.5 % in the event-driven simulator at 2 us skew, with no loss and the resequencer's stash never full. |
| `sys:pull_jumbo` | `recovery` | 1,164.6 of 1,200 Gb/s (97.1 %) delivered from 20 us after the pull under 9,216-byte packets (Verilator), measured before this landing's spray and link changes and not run since. |
| `sys:ctrl_pack` | | A sync grant of count 17 from adapter 1 to adapter 2 in class 6 entered a plane although no grant message had carried that count, so a grant was issued since the context's last grant message and the sync bit should have been clear (credit note, section Messages). Seen in the event-driven simulator on the RTL before the control-cell engine's timing changes, no data lost; one run on those changes passed. The cause was not found, and the run was not repeated on the merged RTL. |
| `sys_ci:ctrl_flood` | `recovery` | Passes in Verilator, as CI runs it. In the event-driven simulator, with the control-cell engine's timing changes, 1,560.5 of 1,600 Gb/s (97.5 %) delivered from 20 us after the flood (seed 48, `+msg_check=1`), with no loss and the overruns within bounds; 100.8 % before those changes. One seed, not analysed. |
| `formal:credit-prove` | | Undecided: the one-step induction query did not finish in 15 minutes with Yices or 24 with Bitwuzla, and abc pdr was still open after 30 minutes; the task has a 120 s limit in CI. |
| `formal:spray_progress-prove` | | No progress bound is proved with the links' hand-back: abc pdr had no answer in its 1,200 s limit (run with a bound of 73, which fails), and the restricted proof's rank invariant does not hold once handed-back cells take link turns. The proved bound of 67 holds only with the hand-back ports tied off; with the links a wait of 74 cycles is found and 74 is checked to depth 82 only. Outside CI (`make formal-long`). |
| `coverage:cover` | | Cover point `c_ret_class_moved` of the spray scheduler (a handed-back cell whose link turned its offer to its other blocked cell in the cycle of the take) is hit by no Verilator run; seeds 21 to 26 of three hand-back runs of `dv/unit/spill` did not reach it either. The other 95 cover points are hit. |
| `synth:block` | | The whole block misses 1,739 ps by 162 ps at full size, in the VOQ manager's admission decision (`u_voq_mgr.u_admit.req_q` to `priv_q`), which meets at the pnr size, and by 10 ps from `host_tx_ready_i` into the egress scheduler's round-robin base. Synthesis shows four paths of each kind, so smaller misses are not known. |
| `pnr:units` | | `chb_reasm` misses setup at the slow corner by 5.3 ps (buffer write data across a 667 um die) and hold at the fast corner by 1.1 ps, and its proof did not finish (best of three layouts; a write register in front of each bank moved the miss to -91.9 ps and was not kept). `chb_ctrl_engine` misses setup by 441.5 ps and hold by 1.5 ps, in its receive queue's writes and its transmit side's message decision; a change that passed its layout broke the control share of `sys_ci:share` and was taken back. The 14 other units pass. |
| `ci:two_cores` | | The CI script was not timed on 2 cores. It used 249 minutes of CPU on 8 cores (`make test` alone 10,937 s), which on 2 cores would exceed the 90 minutes. |
