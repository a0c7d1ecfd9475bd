Registers
=========

The register block is an APB4 slave with a 16-bit byte address and 32-bit data. Every
access completes in its access phase (``pready_o`` is tied high). Byte strobes are
honoured on every writable register, and bytes not strobed keep their value.
A command acts only when the byte holding its command bits is strobed (bit 31 of
``FLUSH``, bits 1:0 of ``MCG_CMD``). ``pslverr_o`` is raised for an address that is not
in the map below, including an address that is not a multiple of four, and for a write
to a read-only register. Such a write changes nothing. ``pprot_i`` is ignored. Reads of write-only bits return zero, and
bits not listed in a register are reserved, read as zero and ignored on write.

Read data and ``pslverr_o`` are decoded from the address in the setup phase and
registered at its end, so no path runs from the address to the read data. A read
returns the value that the register held in the setup cycle. An update made at the end
of that cycle or in the access phase is returned by the next read.

The APB port answers from the first cycle after reset. Configuration written during
init takes effect at once.

Control and status
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - address
     - name
     - access
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x43484201
   * - 0x0004
     - ``STATUS``
     - RO
     - [0] init done, [1] every pair below the adapter count resynced,
       [8 +: planes] spray mask, [16 +: planes] receive live, [24 +: planes] link up
   * - 0x0008
     - ``IRQ_STATUS``
     - RW1C
     - one bit per interrupt group (see below)
   * - 0x000C
     - ``IRQ_ENABLE``
     - RW
     - one enable per group, reset 0
   * - 0x0010
     - ``FLUSH``
     - RW
     - [VOQ bits] VOQ number ``{dest, class}``, [31] go: a write with bit 31 set flushes
       that VOQ one cycle later. The go bit reads as zero.
   * - 0x0020
     - ``MCG_ADDR``
     - RW
     - [2:0] word of the 256-bit destination bitmap, [14:3] multicast group
   * - 0x0024
     - ``MCG_WDATA``
     - RW
     - data for the next table write
   * - 0x0028
     - ``MCG_CMD``
     - RW
     - write [0] = 1 reads the word at ``MCG_ADDR``, [1] = 1 writes ``MCG_WDATA`` to it;
       read [0] busy, set from a table read until its data is in ``MCG_RDATA``. A
       command written while busy is ignored.
   * - 0x002C
     - ``MCG_RDATA``
     - RO
     - data of the last table read

Configuration
-------------

Reset values make a working system. Array registers take one word per element at the
address shown plus four times the index.

.. list-table::
   :header-rows: 1
   :widths: 10 18 42 30

   * - address
     - name
     - fields
     - reset
   * - 0x0100
     - ``GLB``
     - [0] enable, [24:16] adapter count, 1 to 256
     - 1, 256
   * - 0x0104
     - ``SEG``
     - [11:0] packing hold (cycles, 0 off), [27:16] packing idle (cycles, 0 closes a
       cell at once)
     - 64, 256
   * - 0x0108
     - ``VOQ_SHARED``
     - shared pool limit (cells)
     - 3/4 of the ingress cells
   * - 0x010C
     - ``VOQ_LIMIT``
     - per-VOQ limit (cells)
     - 1/4 of the ingress cells
   * - 0x0110
     - ``SPRAY``
     - [3:0] threshold shift
     - 2
   * - 0x0114
     - ``LINK``
     - [15:0] keepalive interval (cycles), [20:16] control share (1 slot in N)
     - 1024, 16
   * - 0x0118
     - ``CTRL``
     - [7:0] hold (cycles), [15:8] report gap (16 cycles), [23:16] grant cap,
       [31:24] spacing (16 cycles)
     - 8, 3, 160, 22
   * - 0x011C
     - ``CTRL_REFRESH``
     - [15:0] refresh (cycles per destination step)
     - 4096
   * - 0x0120
     - ``ECS``
     - [classes-1:0] strict classes, [15:8] outstanding grants per source
     - 0x01, 160
   * - 0x0124
     - ``ECS_SYNC``
     - [15:0] credit sync interval (cycles)
     - 8192
   * - 0x0128
     - ``RSQ``
     - [15:0] gap timeout (cycles)
     - 2300
   * - 0x012C
     - ``EGR``
     - [classes-1:0] strict classes
     - 0x01
   * - 0x0130
     - ``PH``
     - [planes-1:0] plane enable, [15:8] error threshold
     - all, 16
   * - 0x0134
     - ``PH_WINDOW``
     - [15:0] error window (cycles)
     - 4096
   * - 0x0138
     - ``PH_KEEPALIVE``
     - [15:0] keepalive timeout (cycles)
     - 4096
   * - 0x013C
     - ``PH_CLEAN``
     - [19:0] clean interval (cycles)
     - 65536
   * - 0x0140
     - ``PH_FLAP``
     - [19:0] flap hold (cycles)
     - 262144
   * - 0x0144
     - ``PH_AGE``
     - [19:0] reachability age (cycles)
     - 65536
   * - 0x0148
     - ``PH_UNREACH``
     - [15:0] unreachable time before a flush (cycles)
     - 16384
   * - 0x014C
     - ``RESYNC``
     - [15:0] quiet time of pair resync, also its retry period (cycles)
     - 4600
   * - 0x0150
     - ``SILENT``
     - [19:0] silent source period (cycles), 0 off
     - 0
   * - 0x0180
     - ``VOQ_RESERVE[class]``
     - reservation per class (cells)
     - 1/32 of the ingress cells
   * - 0x01A0
     - ``ECS_WEIGHT[class]``
     - [7:0] DWRR weight of the egress credit scheduler
     - 1
   * - 0x01C0
     - ``EGR_WEIGHT[class]``
     - [7:0] DWRR weight of the egress scheduler
     - 1
   * - 0x0200
     - ``ECS_RATE[port]``
     - [13:0] port rate for grant pacing (1/64 byte per cycle)
     - 5565 (400 Gb/s)
   * - 0x0240
     - ``EGR_RATE[port]``
     - [13:0] port shaper rate (1/64 byte per cycle)
     - 5565
   * - 0x0280
     - ``ECS_LOW_WATER``
     - [15:0] low-buffer watermark of the egress credit scheduler (granules), left
       aside while no packet is open and no grant is reserved
     - 330

Counters
--------

Every counter is 32 bits, counts events of its cause and saturates at all ones. A write
of any value clears it, whatever its strobes. Multi-bit event fields add their value
(up to 2 per cycle for the segmenter and tail drops, up to 15 malformed messages, up to
one unsynchronized data cell per link, and the cell count of a VOQ flush). When a write and an event meet in one cycle, the counter is
cleared and the event is counted, so the counter reads the number of events of that
cycle afterwards. Counter ``n`` is at ``0x1000 + 4 * n``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - n
     - cause
   * - 0 to 8
     - segmenter: packets accepted, runt, bad destination, length mismatch, missing end,
       host error, admission drop, cut by flush, empty multicast group
   * - 16 + class
     - VOQ tail drop per class (packets)
   * - 24
     - cells removed by VOQ flushes
   * - 32 to 45
     - control: malformed messages, stale grants, grants past the cap, stale reports,
       bad reports, bad releases, grants below the low-buffer watermark, resync commits
       served (per class), resync answers adopted (per class), resync messages not
       expected and credit messages of a pair in resync, silent sources, control cells
       dropped because the control receive queue was full (control overruns), data
       cells dropped on arrival for a credit count beyond the grants issued, class
       resyncs started by a report too far ahead of the grants issued
   * - 48 to 54
     - resequencer: duplicate, late, out of window, ahead of next, unsynchronized, stash
       full, sequence numbers skipped. Counter 52 counts the data cells that the link
       receivers drop because their pair or their class is in resync. Counter 54 counts
       skipped sequence numbers, not gaps, and includes those that a resync passes over
       when it moves a context.
   * - 64 to 67
     - reassembler: no buffer, no handle, bad packets discarded, packets discarded by a
       gap
   * - 80 + plane
     - plane went down
   * - 88 + plane
     - plane came up
   * - 128 + 16 * link + cause
     - link cause 0 framing, 1 header CRC, 2 payload CRC, 3 illegal type, 4 not for
       this adapter, 5 bad source, 6 wrong plane, 7 receive overrun, 8 transmit drop
       (reads 0, because a link hands back a data cell it cannot send rather than drop it)
   * - 256 + plane
     - plane went down with its error count over the threshold
   * - 264 + plane
     - plane went down with its keepalives absent
   * - 272 + plane
     - plane went down with its link down
   * - 280
     - flush requests for destinations reachable on no plane

Interrupts
----------

A group's status bit is set by any event of the group and stays set until software
writes a one to it. Accepted packets and admission drops (which the VOQ manager also
counts as tail drops) set no status bit. A clear that meets a new event of the group
in one cycle leaves the bit set. ``irq_o`` is high while any enabled status bit is set.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - bit
     - group
   * - 0
     - host packet errors (runt, bad destination, length mismatch, missing end, host
       error, empty group)
   * - 1
     - VOQ tail drops, cells removed by a flush and packets cut by a flush (counters 7
       and 16 to 24), so a flush that removes nothing sets no bit
   * - 2
     - any link error or drop
   * - 3
     - control message errors, pair resync events and control overruns (counters 32 to 37
       and 39 to 45)
   * - 4
     - resequencer drops and skips
   * - 5
     - reassembler drops and discards
   * - 6
     - plane events and flush requests for unreachable destinations (counters 80 to 95
       and 256 to 280)
