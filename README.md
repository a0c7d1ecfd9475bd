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
- End-to-end byte credit with idempotent reports and cumulative grants.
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

Unit-level figures, measured by the unit testbenches at the sizes their file lists set.
The top-level targets (400 Gb/s at zero loss, the 3 us delay target and recovery within
20 us) have not been measured yet, because those system runs fail (see known issues).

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
| last cell in on a link to end of packet out, same packets | 40 cycles | 64 plus the plane skew (0) | same |
| one flow, 1,500-byte packets, 8 planes | 400.2 Gb/s delivered of 400 offered, no loss | 400 Gb/s | same (`single`) |
| RTL line coverage, Verilator runs of `make test` | 98.8 % | 90 % | `make coverage` |
| RTL branch coverage, same runs | 92.0 % | 90 % | same |
| mutants killed | 22 of 30 | 30, at most 2 waived | `make mutants` |
| credit message model | 1,079,720 states, no error | | `make model` |
| resequencer pipeline model | 1,149,713 states, no error | | `make model` |
| resequencer, in-order and swapped-pair arrivals and releases | 1.000 per cycle | 1 per cycle (burst) | `make test TESTS=dv/unit/reseq` (`tput`) |
| resequencer cascade from the table, full build | 512 releases in 513 cycles | 1 per cycle | `make test TESTS=dv/unit/reseq_full` (`tput`) |

## Known issues

The runs listed here fail today and stay in the suite, and the test runner reports them as
expected failures. Proof tasks (`formal:`), coverage shortfalls (`coverage:`) and surviving
mutants (`mutant:`) listed here are unmet checks that their make targets report as such.
A run that is listed but passes is reported as a pass.

| test | reason |
|---|---|
| `segmenter:latency` | Start of a 1,500-byte packet in to its first cell out takes 15 cycles in the segmenter against the plan's 8-cycle share of the 48-cycle budget; most of it is the admission round trip, and the cell buffer's RAM read and the pool's allocation stage add one each. |
| `sys_ci:converge` | In the event-driven simulator, converging traffic delivers 352.9 of the 360 Gb/s offered (98 %) with the segmenter's pool split into allocation and placement, where the same run passed before the split. The Verilator run passes. Not analysed yet. |
| `reasm:perf64_burst` | The reassembler sends 1.44 packets per cycle in bursts of packed 64-byte packets against the target of 2; about a third of them take two granules and two granule reads a cycle cap the output. Sustained rate is 1.46 against 1.36. Reaching 2 needs about 2.7 granule reads a cycle and chunks that carry more than two granules a cycle to the egress scheduler; no design change has been tried yet. |
| `reasm:perf64_burst_nopack` | The same burst target missed without packing, at 1.8 packets per cycle, from bank and queue RAM conflicts. |
| `reseq:wrap` | Did not finish within the 900 s run limit in either simulator on a shared machine (load average above 25). Run alone without the limit in Verilator, it passed 35,000 of its roughly 70,000 cycles with no model error before it was stopped, so the run is slow rather than known to fail; it needs a shorter stimulus or a longer limit. |
| `sys_ci:a2a_64` | All-to-all at 64 bytes delivers about 96 % of the offered 1,600 Gb/s (1,529 to 1,534 Gb/s) over its short window, against the target of 99 %, with every packet byte-exact and in order. In the event-driven simulator adapter 2 also counted one receive overrun with no fault injected, which became a gap (`gap_skip` 1) and cost four packets. |
| `sys_ci:a2a_1500` | All-to-all at 1,500 bytes delivers 1,479 Gb/s of the 1,600 offered (92.5 %, target 99 %) over its short window, with no loss and exact counters. |
| `sys_ci:a2a_imix` | All-to-all IMIX delivers about 96 % of the offered 1,600 Gb/s (1,529 to 1,534 Gb/s) over its short window, against the target of 99 %, with every packet byte-exact and in order. |
| `sys_ci:host_errors` | Passes in the event-driven simulator. In Verilator, adapter 0 counted one receive overrun with no fault injected, which became a gap (`gap_skip` 1) and lost the two packets it touched. |
| `sys_ci:xoff` | Passes in the event-driven simulator. In Verilator, adapter 0 counted one receive overrun with no fault injected. |
| `sys_ci:pause` | In the event-driven simulator the paused destination (adapter 2) counted four receive overruns with no fault injected, which became two gaps and lost the packets they touched. |
| `sys_ci:reset_one` | Pair resync is not built, so traffic to and from the reset adapter does not resume. |
| `sys_ci:rand_init` | Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. The result on the current RTL is not yet recorded. |
| `sys_ci:flush` | Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. The result on the current RTL is not yet recorded. |
| `sys_ci:overload` | Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. The result on the current RTL is not yet recorded. |
| `sys_ci:pack_edge_228` | Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. The result on the current RTL is not yet recorded. |
| `sys_ci:pack_edge_110` | Its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. The result on the current RTL is not yet recorded. |
| `sys:a2a_64` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:a2a_65` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:a2a_237` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:a2a_1500` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:a2a_9216` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:a2a_imix` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:converge` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:latency` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:reset_one` | Full-length run of `make test-system`. Pair resync is not built, so traffic to and from the reset adapter does not resume. |
| `sys:rand_init` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:host_errors` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:xoff` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:pause` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:faults` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:fault_mix` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:ctrl_loss` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:plane_pull` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:skew` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:load90` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:single` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:flush` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:overload` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:pack_edge_228` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `sys:pack_edge_110` | Full-length run of `make test-system`. Not run on the current RTL; its last run, before the hashed resequencer and the dequeue tokens landed, stopped delivering when the in-order resequencer dropped cells that arrived ahead of their turn. |
| `formal:credit-bmc` | Before the credit unit was split, credit went negative (proof case F1 in `doc/formal.rst`: a report read between a dequeue's VOQ update and its departure gave back the credit the departure still needed). With `DepLag` 2 and dequeue tokens the bounded proof is undecided at step 20 after 900 s, so the property is not established. |
| `formal:credit-cover` | The cover task took 1,208 s alone on a shared machine, over the 600 s limit. |
| `formal:reseq-cover` | The cover task of the hashed resequencer's harness did not reach all its covers within the 600 s limit on a shared machine (depth 16), so the events the proof speaks of are not shown reachable at that depth. |
| `formal:spray_progress-prove` | A credited head cell with a live plane can wait without bound (proof case F2): the round-robin pointer of a class is shared by all links, so wins on other links can put the flow last at every decision of its own plane. It failed again with dequeue tokens (a 74-cycle wait). The spray scheduler now keeps a round-robin pointer per link and class, and `spray:pinned_wait` shows the F2 pattern served within its bound, and the proof still fails on that change (in 125 s); its new counterexample has not been analysed, so it is not known whether the RTL or the 73-cycle bound of the harness is at fault. |
| `props:spray_progress_s1` | The simulation twin of the progress proof sees the same wait as case F2 in the event-driven simulator, 106 cycles against the bound of 73, on the RTL before the round-robin pointer per link; not run since. |
| `props:credit` | The simulation twin of the credit proof fires the request and credit unit's own assertion `a_credit_never_negative` (case F1 before the credit unit was split; with `DepLag` 2 and dequeue tokens it still fires early in the run of seed 7, cause not yet analysed). |
| `coverage:cover` | 6 of 52 cover points not hit in the last run (`c_dep_takes_flush`, `c_full_cell`, `c_spare_sets_next`, `c_five_results`, `c_sw_two_waiting`, `c_enq_drop`), listed in `doc/coverage.rst`. Lines (98.8 %) and branches (92.0 %) meet the 90 % target. |
| `mutant:11` | Row 11 (`chb_reasm_writer.sv`, the receive-buffer round-robin pointer set to grant - 1 instead of grant + 1) survives the reassembler tests: one busy link can then take every pick while the busy link above it starves, and no test keeps two receive buffers busy long enough to see it. It needs a reassembler test that does. |
| `mutant:17` | Row 17 (`chb_egress_credit.sv`, a report's bad flag held set) survives `dv/unit/ctrl`; not analysed yet. |
| `mutant:18` | Row 18 (`chb_ctrl_grant_sched.sv`, the candidate found flag cleared) survives `dv/unit/ctrl`; not analysed yet. |
| `mutant:19` | Row 19 (`chb_voq_mgr.sv`, a pending-enqueue flag set instead of cleared) survives the VOQ manager tests; not analysed yet. |
| `mutant:20` | Row 20 (`chb_voq_mgr.sv`, the default of the link write enable set instead of cleared) survives the VOQ manager tests; not analysed yet. |
| `mutant:27` | Row 27 (`chb_seg_pool.sv`, an inverted condition on the active flag of an open cell) survives the segmenter tests; not analysed yet. |
| `mutant:32` | Row 32 (`chb_seg_parse.sv`, a stop flag of the parse loop cleared instead of set) survives the segmenter tests; not analysed yet. |
| `mutant:31` | Row 31 (`chb_seg_crc.sv`, the payload bound of the CRC chunk loosened by one bit) survives the segmenter tests. The extra bit lies past the payload, so the mutant may be equivalent; this has not been shown with an equivalence check. |

Weaknesses found by tests, probes or reasoning, and features not built yet:

| area | issue |
|---|---|
| pair resync | Not built. Contexts leave reset expecting sequence 0, so a system is reset as a whole, and the reset of one adapter is not recovered. The protocol model's counterexamples need a separate offer message type, a fresh flag and a 21-bit grant count in the resync answer, and a quiet time covering a fabric round trip. |
| loss of a flow's last cells | The resequencer takes a report's next send sequence on its own input and starts the gap timer from it (design review P2), but nothing drives that input at the top level yet, so a flow's lost last cells are skipped only when a later cell arrives. |
| resequencer lookup lane | One cascade runs at a time. A context whose next expected cell is stored waits while another context cascades, up to 4,096 cycles behind a skip across the whole window, and under heavy reordering the lane, not the table, limits the sustained arrival rate. Found by reasoning and a directed run in the proof build, not by a committed test. |
| resequencer flush | The flush input (the skip cascade of pair resync, design review R9) is built and tied off at the top level, because pair resync is not built. |
| receive overrun | In the short system set a link receiver now and then counts a receive overrun with no fault injected (`sys_ci:a2a_64`, `host_errors`, `xoff`, `pause`): the two-cell receive buffer fills because the reassembler's cell writer does not take its cells in time, and the lost cell becomes a gap. Not analysed further. |
| low-buffer watermark | Not built (design review R2 and P4). |
| timing | Synthesis of each unit alone at the slow corner (`make synth-units`, layout estimate) misses 1,739 ps in the segmenter alone, by 9.7 ns, on the multicast destination search in parse, which the pool's path had hidden. The pool is now split into allocation and placement stages and misses by 1.4 ns to a register when synthesized alone (1.8 ns between its ports); both stages still take their ops of a cycle in series. `doc/timing.rst` has the paths. `make synth` of the whole block was not run again in this landing; its last attempt needed more than 15 GB and did not complete. |
| resequencer loss inference | Evidence bits clear whenever next expected moves, so a gap whose later cells all arrived before next expected reached it, from a source whose window is then full, is skipped only by its gap timeout. An exploratory run with an 8-context, 12-cell source window saw this for 3 of 375 lost cells; `reseq:inference` (4 contexts, 16-cell window) needed no timeout. |
| egress length bound | The egress scheduler charges a requested packet at the longest packet its queue has held since it was last empty, until the packet's length arrives. A queue that mixes short and long packets and never empties gets fewer packets in flight (110 bytes per cycle in the unit's `imix` run, against 120 with the earlier running estimate, which did not hold the pause bound). |
| system testbench | Written from the specification and run against the RTL by `make test` (short set) and `make test-system`. The short set was run on the current RTL except for the round-robin pointer per link of the spray scheduler; the full-length runs were not. The top-level targets of throughput at 99 % of offered load, the 3 us delay target and recovery within 20 us are not met or not measured. The specification exposes no register for reservations or outstanding credit, so the flush test cannot check that they return to their idle values (design review R7), only that the flushed VOQ keeps being granted. |
| system build time | The Verilator build of the four-adapter top generates 131 MB of C++ in 124 files. The largest models (the system top, the spray and VOQ manager testbenches) compile their C++ at `-O0` through `verilator.flags`, because at `-Os` the VOQ manager testbench alone took over 20 minutes to compile and the system top 13 minutes. |
| coverage, formal, mutants | `make coverage`, `make formal` and `make mutants` run in CI. Coverage was measured on the merged RTL of this landing (`doc/coverage.rst`). The proof results in `doc/formal.rst` were taken before the round-robin pointer per link of the spray scheduler. Rows 19 to 35 of the mutation table were first run in this landing. |
| layout | Not run. |
