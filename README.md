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
make lint         # Verilator -Wall and slang on every build
make test         # unit tests in both simulators, short system set in one each
make elab         # design read for synthesis: no latch, loop, undriven or multiply driven net
make coverage     # line, branch and cover point coverage of the last make test
make formal       # proofs of the five properties at the proof size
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
the pnr build unit by unit, because the block is far past 40,000 cells.

## Measured results

| figure | measured | target | measured by |
|---|---|---|---|
| all-to-all, four adapters, 64-byte packets, 400 Gb/s offered by each | 1,590.2 Gb/s of 1,600 and 4 packets lost after one receive overrun (Verilator, CI script); 1,599.9 Gb/s with no loss before the last merges (event-driven simulator, run alone) | 99 %, zero loss | `make test TESTS=dv/sys_ci` (`a2a_64`) |
| the same at 237 bytes with plane delays spread over 2 us | 1,521 Gb/s (95.1 %), no loss, no refusal (Verilator, CI script) | 99 %, zero loss | same (`a2a_skew_237`) |
| one flow, 1,500-byte packets | 393.7 Gb/s of 400 (Verilator, CI script); 399.1 before the last merges (event-driven simulator) | 400 Gb/s | same (`single`) |
| p99 delay above the ideal output-queued switch, 90 % load, per class | 2.19 to 2.77 us in six classes, 3.11 us in class 3 and 3.25 us in class 7 (Verilator, CI script) | 3 us | same (`load90`) |
| credit loop round trip, mean by Little's law | 708 to 736 cycles at equal delays, 1,769 to 2,103 at 2 us skew (Verilator) | budget 707 and 2,907 (`doc/credit.rst`) | same (`a2a_64`, `a2a_skew_237`) |
| control cells per link at full load | 2.1 to 2.7 % of slots (Verilator) | under 1 in 32 | same (`a2a_skew_237`, `load90`) |
| SOP in to first cell on a link, 1,500 bytes, empty system, from the grant | 39 cycles (event-driven simulator) | 48 | same (`latency`) |
| last cell in to EOP out, same packets | 43 to 52 cycles (event-driven simulator) | 64 plus the skew (0) | same |
| multicast at the top: every group kind, rewrites in flight, a plane pull, jumbo and short packets sharing beats | every copy once, byte-exact, in order, none outside its group; the refused-copy run fails in Verilator (listed) | | same (`mc_mix`, `mc_rewrite`, `mc_pull`, `mc_r5`, `mc_refuse`) |
| 99 % of 1,200 Gb/s back after a plane is pulled under a 9,216-byte packet | 6.2 us (Verilator) | 20 us | same (`pull_jumbo`) |
| multicast copies, 64-byte packets to 4 destinations, host held off 95.8 % of its cycles | 93.45 Gb/s at 12.00 cycles a packet (event-driven simulator) | 90 % of the 98.13 Gb/s the replay rule of `doc/interface.rst` gives | same (`mc_rate_64`) |
| builds without packing, without multicast and without both | one packet per cell; every multicast start counted as an empty group | as specified | `make test` (`sys_nopack`, `sys_nomc`, `sys_nopack_nomc`) |
| segmenter, start of a 1,500-byte packet to first cell: unicast, behind a held packet, first multicast copy | 16, 16 and 21 cycles | 21 (share in `doc/interface.rst`) | `make test TESTS=dv/unit/segmenter` (`latency`) |
| packing of 64-byte packets, up to 32 and at 64 active VOQs | 475 to 483 and 293 to 298 Gb/s | stated in `doc/segmenter.rst` | same (`rate`) |
| spray scheduler, single flow over 8 and 7 planes | 0.5 and 0.4375 cells per cycle | 400 Gb/s | `make test TESTS=dv/unit/spray` (`single_flow`) |
| reassembler, 64-byte packets sustained, and 1,500-byte packets | 1.46 packets and 214 bytes per cycle | 1.36 packets, 128 bytes | `make test TESTS=dv/unit/reasm` (`perf64`, `perf1500`) |
| cell writer's turn after a cell arrives, 64 and 1,500 bytes | within 8 cycles | 16 (receive slots) | same (`turn64`, `turn1500`) |
| control flood at the top: full control cells on every link into one adapter, data at full rate | no data lost, 129 control overruns counted, 99 % back 3.6 us after the flood (event-driven simulator) | zero data loss, every overrun counted | `make test TESTS=dv/sys_ci` (`ctrl_flood`) |
| forged grants past the catch-up step, and behind a paused port | pair resync counted and the flow back; only the forged flow loses cells | no other flow loses a cell | same (`forged_far`, `forged_pause`) |
| control flood: full control cells at twice the share, and on every slot | none dropped; every dropped cell counted as a control overrun | | `make test TESTS=dv/unit/ctrl_engine` (`flood`) |
| control message latency of a hot pair, 255 destinations pending | 412 cycles worst | 600 (stated bound) | same (`hot_pair`) |
| host transmit, 1,500-byte and 64-byte packets | 127.7 bytes and 2.00 packets per cycle | 128 bytes, 2 packets | `make test TESTS=dv/unit/egress_sched` (`tput1500`, `tput64`) |
| latest start after pause, behind jumbo packets | 37 cycles | 64 | same (`pause_jumbo`) |
| spray progress bound, proved by induction | 67 cycles (waits of up to 62 seen in simulation) | a stated bound | `make formal` |
| credit message model, resequencer pipeline model | 1,922,493 and 1,149,713 states, no error | | `make model` |
| RTL line and branch coverage | 98.9 % and 94.9 %; 69 of 72 cover points | 90 % | `make coverage` |
| mutants | 25 killed, 3 shown equivalent, 2 waived, 0 surviving | 30, at most 2 waived | `make mutants` |
| whole block at the slow corner, full build | 2,106,382 cells, 2,968 macros, 3.34 mm2, -1,665 ps (segmenter placement) | no negative slack at 575 MHz | `make synth` (before the egress check, `doc/timing.rst`) |
| layout, unit by unit, pnr build | 4 of 5 units laid out pass (`chb_link_tx`, `chb_link_rx`, `chb_plane_health`, `chb_regs`), each routed netlist proved equal to its RTL; `chb_reseq` does not route | every net routed, no DRC, no negative slack at both corners | `make pnr` |
| CI script on a clean clone | 33 minutes on 8 cores alone (lint 39 s, elaboration 25 s, `make test` 24 minutes with 467 runs passing, coverage 10 s, mutants 8 minutes, proofs beside); on 2 cores lint took 246 s and elaboration 57 s in a run stopped in `make test`, and the 2-core total is projected at about 97 minutes from CPU seconds, not measured | 90 minutes on 2 cores, about 25 on 8 | `.ci/run` |

## Known issues

The runs listed here fail today and stay in the suite, and the test runner reports them as
expected failures; a listed run that passes is reported as a pass. Proof tasks
(`formal:`), coverage shortfalls (`coverage:`) and surviving mutants (`mutant:`) listed
here are unmet checks that their make targets report as such. The detail of each, and
the weaknesses found by tests, probes or reasoning, are in
[doc/open_issues.rst](doc/open_issues.rst).

| test | reason |
|---|---|
| `reasm:perf64_burst` | Packed 64-byte packets leave in bursts at 1.44 packets per cycle against 2, capped by two granule reads a cycle. |
| `reasm:perf64_burst_nopack` | The same burst target missed without packing, at 1.8 packets per cycle. |
| `sys_ci:a2a_64` | One receive overrun at adapter 1 with no fault injected lost 4 packets, and 1,590.2 of 1,600 Gb/s was delivered (Verilator). |
| `sys_ci:single` | 393.7 of 400 Gb/s in Verilator after the last merges, against 99 %. |
| `sys_ci:flap` | After the last merges, one or two cells per adapter in Verilator were skipped as gaps and then arrived late. |
| `sys_ci:mc_refuse` | After the last merges, copies to uncongested destinations were refused at admission in Verilator. |
| `sys_ci:a2a_skew_237` | 95.1 % of offered load at 2 us skew, with sources waiting for credit in the short window. |
| `sys_ci:load90` | Classes 3 and 7 at 3.11 and 3.25 us against 3 us (Verilator). |
| `sys_ci:fault_pull` | 400 Gb/s not back within 20 us, and 12 sequence numbers never reached a plane against 8 cells dropped by links. |
| `sys_ci:forged` | A forged report too far ahead starts a resync of the whole pair, which drops cells of the pair's other classes. |
| `sys:a2a_64` | Full-length run, not run on this RTL; lost packets of 2->1 on earlier RTL. |
| `sys:a2a_65` | Full-length run, not run on this RTL. |
| `sys:a2a_237` | Full-length run, not run on this RTL. |
| `sys:a2a_1500` | Full-length run, not run on this RTL; 94.3 % and 32 refusals on earlier RTL. |
| `sys:a2a_9216` | Full-length run, not run on this RTL. |
| `sys:a2a_imix` | Full-length run, not run on this RTL. |
| `sys:converge` | Full-length run, not run on this RTL; passed on earlier RTL. |
| `sys:latency` | Full-length run, not run on this RTL; passed on earlier RTL. |
| `sys:reset_one` | Full-length run, not run on this RTL. |
| `sys:rand_init` | Full-length run, not run on this RTL. |
| `sys:host_errors` | Full-length run, not run on this RTL; one receive overrun with no fault on earlier RTL. |
| `sys:xoff` | Full-length run, not run on this RTL; 136 admission refusals on earlier RTL. |
| `sys:pause` | Full-length run, not run on this RTL. |
| `sys:faults` | Full-length run, not run on this RTL; three receive overruns with no fault on earlier RTL. |
| `sys:fault_mix` | Full-length run, not run on this RTL; eight receive overruns with no fault on earlier RTL. |
| `sys:ctrl_loss` | Full-length run, not run on this RTL; one receive overrun with no fault on earlier RTL. |
| `sys:plane_pull` | Full-length run, not run on this RTL; ended by the machine's memory limit on earlier RTL. |
| `sys:skew` | Full-length run, not run on this RTL; admission refusals at 2 us skew on earlier RTL. |
| `sys:load90` | Full-length run, not run on this RTL; ended by the machine's memory limit on earlier RTL. |
| `sys:single` | Full-length run, not run on this RTL; passed on earlier RTL. |
| `sys:flush` | Full-length run, not run on this RTL. |
| `sys:overload` | Full-length run, not run on this RTL. |
| `sys:pack_edge_228` | Full-length run, not run on this RTL. |
| `sys:pack_edge_110` | Full-length run, not run on this RTL. |
| `sys:fault_pull` | Full-length run, not run on this RTL. |
| `sys:pull_jumbo` | Full-length run, never run. |
| `sys:flap` | Full-length run, never run. |
| `sys:forged` | Full-length run, never run. |
| `sys:grant_beyond` | Full-length run, never run. |
| `sys:flush_grant` | Full-length run, never run. |
| `sys:share` | Full-length run, not run on this RTL; receive overruns on earlier RTL. |
| `sys:a2a_skew_64` | Full-length run, never run. |
| `sys:a2a_skew_65` | Full-length run, never run. |
| `sys:a2a_skew_237` | Full-length run, never run. |
| `sys:a2a_skew_1500` | Full-length run, not run on this RTL; admission refusals on earlier RTL. |
| `sys:a2a_skew_9216` | Full-length run, never run. |
| `sys:seq_wrap` | Full-length run, not run on this RTL; 30 receive overruns and three packets lost after the wrap on earlier RTL. |
| `sys:mc_mix` | Full-length run, never run. |
| `sys:mc_r5` | Full-length run, never run. |
| `sys:mc_rewrite` | Full-length run, never run. |
| `sys:mc_refuse` | Full-length run, never run. |
| `sys:mc_pull` | Full-length run, never run. |
| `sys:mc_rate_64` | Full-length run, never run. |
| `sys:mc_rate_1500` | Full-length run, never run. |
| `coverage:cover` | 69 of 72 cover points hit: `c_recent_full` (`chb_ctrl_tx`), `c_grant_after_catch` (`chb_egress_apply`) and `c_pass_all` (`chb_egress_check`) have no case in the Verilator runs. |
| `formal:credit-prove` | Undecided: the per-VOQ credit, token and mirror invariants pass in simulation, but the one-step induction query does not finish within 600 s. |
| `synth:segmenter` | The segmenter's placement misses 1,739 ps by 1,546 ps alone and by 1,665 ps in the whole block. |
| `pnr:units` | Of five units laid out, `chb_reseq` does not route (9,022 violations at its macros' pin edges), and the other units were not laid out. |
| `gate-sim:top` | The netlist test of the top has not run on a netlist of the top. |
