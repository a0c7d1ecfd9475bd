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
make model    # protocol models (outside CI)
```

`make test TESTS=dv/unit/NAME` runs one test folder. `make test-system` runs the system
testbench, four adapters joined through eight plane models; it is not part of `make
test` yet, because its runs fail today (see known issues) and each takes minutes. The test command used by CI is
`make test`. The tools that run each step are listed in [tools/README.rst](tools/README.rst).

## Measured results

Unit-level figures, measured by the unit testbenches at the sizes their file lists set.
The top-level targets (400 Gb/s at zero loss, the 48- and 64-cycle latencies, the 3 us
delay target and recovery within 20 us) have not been measured yet.

| figure | measured | target | measured by |
|---|---|---|---|
| single flow through the spray scheduler, 8 planes | 0.5 cells per cycle (543 Gb/s of payload) | 400 Gb/s | `make test TESTS=dv/unit/spray` (`single_flow`) |
| the same with 7 planes | 0.4375 cells per cycle (475 Gb/s) | | same |
| 24 flows through the spray scheduler and the real credit unit | 0.499 decisions per cycle | 0.5 | same (`many_flows`) |
| latest data cell start after xoff | 26 cycles | 64 | same (`xoff`) |
| packing of 64-byte packets, up to 32 active VOQs | 466 to 484 Gb/s | | `make test TESTS=dv/unit/segmenter` (`rate`) |
| packing of 64-byte packets, 64 active VOQs | 288 Gb/s | | same |
| segmenter, start of packet in to first cell out | 13 cycles | 8 (plan share) | same (`latency`) |
| reassembler, 64-byte packets, sustained | 1.46 packets per cycle | 1.36 | `make test TESTS=dv/unit/reasm` (`perf64`) |
| reassembler, 64-byte packets, burst | 1.44 packets per cycle | 2 | same (`perf64_burst`) |
| reassembler, 1,500-byte packets | 214 bytes per cycle | 128 | same (`perf1500`) |
| host transmit, 1,500-byte packets | 127.7 bytes per cycle | 128 | `make test TESTS=dv/unit/egress_sched` (`tput1500`) |
| host transmit, 64-byte packets | 2.00 packets per cycle | 2 | same (`tput64`) |
| latest start after pause | 43 cycles | 64 | same (`pause`) |
| control message latency of a hot pair, 255 destinations pending | 452 cycles worst | 600 (stated bound) | `make test TESTS=dv/unit/ctrl_engine` (`hot_pair`) |
| credit message model | 1,079,720 states, no error | | `make model` |
| resequencer pipeline model | 1,149,713 states, no error | | `make model` |

## Known issues

Tests listed here fail today and stay in the suite. The test runner reports them as
expected failures.

| test | reason |
|---|---|
| `egress_sched:pause_jumbo` | A jumbo packet requested right after a run of short ones makes a paused port start 152 cycles after its pause, over the 64-cycle bound. The scheduler learns a packet's length only from its first chunk; the reassembler must give each queue's head-packet length at request time. |
| `segmenter:latency` | Start of a 1,500-byte packet in to its first cell out takes 13 cycles in the segmenter against the plan's 8-cycle share of the 48-cycle budget; most of it is the admission round trip. |
| `reasm:perf64_burst` | The reassembler sends 1.44 packets per cycle in bursts of packed 64-byte packets against the target of 2; about a third of them take two granules and two granule reads a cycle cap the output. Sustained rate is 1.46 against 1.36. |
| `reasm:perf64_burst_nopack` | The same burst target missed without packing, at 1.8 packets per cycle, from bank and queue RAM conflicts. |

Weaknesses found by tests, probes or reasoning, and features not built yet:

| area | issue |
|---|---|
| resequencer | Only the in-order form is built. A cell that arrives ahead of the next expected one is dropped, so any reordering across planes stalls its context until the hashed table and gap recovery are built. Duplicates are counted as late. |
| pair resync | Not built. Contexts leave reset expecting sequence 0, so a system is reset as a whole, and the reset of one adapter is not recovered. The protocol model's counterexamples need a separate offer message type, a fresh flag and a 21-bit grant count in the resync answer, and a quiet time covering a fabric round trip. |
| loss of a flow's last cells | Not built: the resequencer has no input for a report's next send sequence (design review P2). |
| low-buffer watermark | Not built (design review R2 and P4). |
| gap timeout over many gaps | Not built (design review P5). |
| timing | Synthesis of each unit alone at the slow corner (`make synth-units`, layout estimate) misses 1,739 ps in 6 of 13 units: segmenter by 11.5 ns (pool group close), link receive and transmit by 1.4 and 1.2 ns (the bit-serial CRC-32C function), VOQ manager by 297 ps, egress scheduler by 66 ps and egress credit by 34 ps. `doc/timing.rst` has the paths. `make synth` of the whole block needs more than 15 GB and has not completed. |
| segmenter flush | A flush clears the reservations of requests made up to 2 cycles before it is announced, so cells of a packet requested just before can arrive without a reservation. Found by reasoning, not simulated. |
| empty cells | After a refused or flushed request the segmenter may send cells with a fill of 0 to meet an admitted count. No test joins the segmenter to the VOQ manager and reassembler on such cells. |
| system testbench | Written from the specification and run against the RTL by `make test-system`, which CI does not run yet. Its runs failed, the first seen cause being the credit assertion, which the dequeue tokens between the request and credit unit and the spray scheduler now rule out by construction. The system runs have not been repeated since, so the top-level targets are neither met nor measured. |
| coverage, formal, mutants | Line and branch coverage, the SymbiYosys proofs and the mutation runs are not part of CI yet. The 30 mutation rows are drawn in `dv/mutants/mutants.tsv`. |
| layout | Not run. |
