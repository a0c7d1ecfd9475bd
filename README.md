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

`make test TESTS=dv/unit/NAME` runs one test folder. The test command used by CI is
`make test`. The tools that run each step are listed in [tools/README.rst](tools/README.rst).

## Measured results

No figure has been measured yet.

## Known issues

Tests listed here fail today and stay in the suite. The test runner reports them as
expected failures.

| test | reason |
|---|---|
| `egress_sched:pause_jumbo` | A jumbo packet requested right after a run of short ones makes a paused port start 152 cycles after its pause, over the 64-cycle bound. The scheduler learns a packet's length only from its first chunk; the reassembler must give each queue's head-packet length at request time. |
| `segmenter:latency` | Start of a 1,500-byte packet in to its first cell out takes 13 cycles in the segmenter against the plan's 8-cycle share of the 48-cycle budget; most of it is the admission round trip. |
| `reasm:perf64_burst` | The reassembler sends 1.44 packets per cycle in bursts of packed 64-byte packets against the target of 2; about a third of them take two granules and two granule reads a cycle cap the output. Sustained rate is 1.46 against 1.36. |
| `reasm:perf64_burst_nopack` | The same burst target missed without packing, at 1.8 packets per cycle, from bank and queue RAM conflicts. |
