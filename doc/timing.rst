Timing
======

The block runs on one clock, ``clk_i``, at 575 MHz (1,739 ps). Synthesis and layout
read the same constraints, ``syn/chb.sdc``, and the block is judged at the slow
corner of ASAP7 (RVT cells, SS, 0.63 V, 100 C). The RAM macros have a Liberty model
at one corner only.

Constraints
-----------

Every port other than ``clk_i`` has a minimum and a maximum delay against the clock.
The neighbours of the block (packet processor, SerDes PCS, fabric xoff logic and APB
bridge) launch from and capture into flops on ``clk_i``, so each budget stands for
one flop, a buffered route between two blocks and the skew between them.

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - constraint
     - value
     - reason
   * - clock period
     - 1,739 ps
     - 575 MHz
   * - port clock
     - ``clk_io``, virtual, 1,739 ps
     - the neighbours' flops, behind a clock tree like the block's own
   * - setup uncertainty
     - 50 ps
     - jitter of the clock source
   * - hold uncertainty
     - 20 ps
     - skew that the clock tree leaves between neighbouring flops
   * - maximum input delay
     - 520 ps
     - 30% of the period for the neighbour's clock-to-Q (about 90 ps at the slow
       corner), the route and the skew, which leaves 1,219 ps inside the block
   * - minimum input delay
     - 30 ps
     - the fastest clock-to-Q of the platform's flops at the fast corner (about
       34 ps), with no wire
   * - maximum output delay
     - 520 ps
     - 30% of the period for the route, the skew and the neighbour's setup (about
       20 ps at the slow corner)
   * - minimum output delay
     - -30 ps
     - outputs must hold 30 ps past the edge for the neighbour's hold time and the
       skew
   * - input drive
     - ``BUFx2``
     - a small buffer in the neighbour
   * - output load
     - 4 fF
     - a few cell inputs and a short wire

Port delays are given against ``clk_io``, so that a port path is timed against a
neighbour whose flop sits behind a tree equal to the block's own. Against the ideal
edge, every input bit would need the whole insertion delay of the tree in hold
buffers, and the first layout of ``chb_link_tx`` ran out of them at 6,000 endpoints.
Synthesis times the virtual clock from the edge at the registers.

Layout counts the port delays from the arrival of ``clk`` at one flop of the unit
(``syn/port_delays.tcl``, after the floorplan), which the timer takes from the routed
tree at each corner. A virtual clock has one latency for all corners, while the tree
is about 200 ps deep at the fast corner and 380 ps at the slow one (``chb_egress_credit``
after the clock tree). With ``clk_io`` following the tree, its latency ran from the
soonest arrival at the fast corner to the latest at the slow one, so each corner timed
its ports against a neighbour clocked as at the other. That cost about 25,000 hold
buffers in ``chb_egress_credit`` and set hold at the fast corner against setup at the
slow one on its paths from input to output. The first flop by name is the reference, so
every run of a netlist takes the same one. The clock tree leaves about 45 ps (fast) and
60 ps (slow) between its earliest and latest registers, so a port path can be up to that
much better or worse against the reference than against another flop of the unit. The
hold uncertainty covers 20 ps of it. With the port delays on ``clk`` it had counted them from the clock
source, which gave every input path the depth of the estimated tree (about 50 ps) and
took it from every output path. The row of ``chb_reseq`` below was taken that way, so
an input path in it is about 50 ps better, and an output path worse, than a run with the
current constraints gives. The rows of the other units were taken with the current
constraints.

The reset and the strap ``adapter_id_i`` take the same delays as data. The release
of ``rst_ni`` is synchronous to ``clk_i``, so its recovery and removal checks are
real paths. No timing exception is set.

Measurement
-----------

``make synth-units`` synthesizes every unit that the top instantiates on its own, in
the pnr build (1K-cell buffers) with ``CHB_MACROS``, so that every RAM over 4,096
bits is built of macro tiles. The ports of a unit take the port budgets of the block.
That is stricter than needed for a flop that drives a port directly, and looser than
the top for a path that goes on through logic in the next unit, so paths between
units are timed in full only by ``make synth``.

The one-port wrapper (``chb_ram_1p``) builds an array of 32 bits or less from
``fakeram7_256x32`` tiles, and a wider one from ``fakeram7_256x256`` tiles
(``fakeram7_64x256`` below 256 words) with the spare bits tied off. The two-port
wrapper (``chb_ram_1r1w``) uses ``fakeregfile_128x64`` tiles. In the models of
``syn/models`` a tile registers its read data and holds it until its next read, so the
read data of a wrapper holds until the next read of that wrapper.

The slack is the synthesis estimate of the layout: wires of a rough placement, a
clock tree and buffers at the ports, with the buffer trees of wide nets left to
layout. It is not sign-off, which comes from the routed layout. Synthesis spends
spare time on area, so a unit that meets the clock shows a small positive slack.
Where one path misses by far, synthesis stops aiming at the clock for the whole unit,
and the other paths of that unit are not timed at their best until it is fixed.

Results by unit
---------------

The figures below are from ``make synth-units``. Area is in square microns and
includes the macros. Slack is the worst setup slack in ps. Every row but those of
``chb_reseq`` and ``chb_segmenter`` was taken again on the current RTL, one unit at a
time, with the script of ``make synth-units`` run on each unit alone (two threads) and
the constraints above. Each run took 1 to 34 s. Three units missed the clock in the
first of these runs and were changed:

* ``chb_ctrl_engine`` missed by 231 ps, from ``spray_mask_i`` through the live test of
  every destination and the pick of the next normal destination to
  ``u_tx.gnt_done_q``. The start of a build now reads the plane masks from a register
  (Control-cell engine in Credit loop), which gave 3,662 cells and 1,068 um2 more.
* ``chb_egress_credit`` missed by 26 ps, from ``cfg_i.class_strict`` through the class
  choice and the source pick to ``u_sched.req_src_q``. The strict classes are now
  taken into a register, so a change of them applies a cycle later.
* ``chb_link_tx`` missed by 24 ps, from ``cfg_i.ctrl_share`` through the choice of cell
  and the header CRC to the first beat (``data_q``). The CRC of each kind of header is
  now taken before the choice, so only a select follows it. No cycle was added.

The rows of ``chb_reseq`` and ``chb_segmenter`` were taken on the branches that last
changed them, the same way (two threads). That of ``chb_reseq`` was taken after its
lookup lane was made to stop one item before arrivals on output space, and its worst
path runs from the table's lookup key to a stash valid bit. The row of ``chb_reasm``
was taken again after the cell writer's link pick was moved to registers (commit
29a79ed), in the run of ``make pnr`` that laid it out; its worst path is inside the
cell writer.
That of ``chb_segmenter`` was taken on its current RTL (Segmenter). That of ``chb_spray`` was taken on the RTL of commit 73876a6, in
which ``ret_ready_o`` comes from a register. Its worst path runs from the slot's link
number through the round-robin masks of the arbiter, and its paths from input to output
are feed-throughs, the least of which has 540 ps of slack (``deq_rsp_i`` to ``dep_o``). The worst path of ``chb_egress_check`` runs from a link's header
through the pick to the known bit of the context.

``chb_resync_gate`` holds the logic that sat in the top outside every unit: the drop of
data cells of unsynchronized pairs, the ``STATUS.pairs_synced`` register, the source
heard by the silent-source sweep and a few gates between units. Its row was taken with
the script of ``make synth-units`` on the unit alone (two threads, 2 s). All of its
paths but those into ``pairs_synced_q`` and the count of drops run from input to output.

At full size (8,192 table entries, 2,048 contexts) ``chb_reseq`` alone meets the clock
with 26 ps of slack (87,335 cells, 256 macros, area 82,911), measured by
``make synth TOP=chb_reseq SYN_THREADS=2``. Its worst path runs from the lane context through the
classify stage to the lane's state. Before that change it missed by 234 ps, from the
lookup copy of the table RAM through the compare and the lane's count and next update to
the write data of the context RAM. That miss was not seen in the whole-block run, which
reports only the worst path of the block.

.. list-table::
   :header-rows: 1
   :widths: 18 10 7 10 8 23 24

   * - unit
     - cells
     - macros
     - area
     - slack
     - worst path from
     - to
   * - ``chb_ctrl_engine``
     - 119,208
     - 29
     - 26,303
     - 28
     - ``u_tx.link_valid_q[7]/QN``
     - ``u_tx.rpt_done_q/D``
   * - ``chb_ctrl_resync``
     - 76,826
     - 0
     - 11,220
     - 7
     - ``glb_i[5]``
     - ``finished_q[1462]/D``
   * - ``chb_egress_credit``
     - 129,543
     - 112
     - 50,751
     - 47
     - ``u_release.settle_cand_q[1]/QN``
     - ``u_release.d1_copy_valid/D``
   * - ``chb_egress_sched``
     - 145,222
     - 0
     - 20,137
     - 8
     - ``u_out.sop_valid_q[0]/QN``
     - ``u_arb.base_q[16]/D``
   * - ``chb_link_rx``
     - 32,516
     - 0
     - 4,754
     - 42
     - ``ctype_q[1]/QN``
     - ``hcrc_bad_q/D``
   * - ``chb_egress_check``
     - 2,160
     - 16
     - 4,687
     - 20
     - ``check_valid_i[6]``
     - ``a_known_q/D``
   * - ``chb_link_tx``
     - 26,675
     - 0
     - 4,009
     - 3
     - ``tx_ready_i``
     - ``data_q[127]/D``
   * - ``chb_plane_health``
     - 20,975
     - 0
     - 3,237
     - 34
     - ``cfg_i[9]``
     - ``u_visits.g_flops.mem_q[110][4]/D``
   * - ``chb_reasm``
     - 360,803
     - 242
     - 195,355
     - 37
     - ``u_writer.p_q[6802]/QN``
     - ``u_writer.c_buf_q[1]/D``
   * - ``chb_regs``
     - 31,375
     - 0
     - 4,739
     - 23
     - ``paddr_i[0]``
     - ``counter_q[8991]/D``
   * - ``chb_req_credit``
     - 136,150
     - 112
     - 50,588
     - 37
     - ``u_lane.o1_voq[3]/QN``
     - ``u_lane.o2_need2[10]/D``
   * - ``chb_reseq``
     - 40,804
     - 88
     - 29,791
     - 26
     - ``u_table.l1_key_q[0]/QN``
     - ``u_table.stash_valid_q[43]/D``
   * - ``chb_resync_gate``
     - 2,136
     - 0
     - 253
     - 4
     - ``cell_src_i[11]``
     - ``cell_ready_o[1]``
   * - ``chb_segmenter``
     - 390,378
     - 255
     - 134,718
     - 59
     - ``u_pool.u_alloc.voq_q[351]/QN``
     - ``u_pool.u_place.ent_acc_q[511]/D``
   * - ``chb_spray``
     - 257,354
     - 32
     - 44,905
     - 22
     - ``link_q[1]/QN``
     - ``u_arb.upper_q[32]/D``
   * - ``chb_voq_mgr``
     - 43,065
     - 104
     - 113,768
     - 17
     - ``s1_deq_voq_q[7]/QN``
     - ``s2_backlog_q[23]/D``

Paths that miss the clock
-------------------------

No unit misses the clock alone in the runs of Results by unit. The count of drops of
``chb_resync_gate`` (``unsynced_o``) had missed by 14 ps in the estimate, from a cell's
source through the 256-way select of ``pair_synced_i`` to the count, a path from input
to output through both port budgets. The count now goes out of a register, so the
``unsynced`` counter counts a drop a cycle after it. The unit's worst path is now the
ready of a dropped cell (``cell_src_i`` to ``cell_ready_o``), which must stay in the
cycle of the drop.

Registers held in flops
-----------------------

The memory limit of synthesis (4,096 bits) sees only unpacked arrays. These packed
arrays of over 4,096 bits are kept in flops:

.. list-table::
   :header-rows: 1
   :widths: 20 28 10 42

   * - unit
     - register
     - bits
     - use
   * - ``chb_segmenter``
     - ``u_cellbuf.rot_q``
     - 5,664
     - pipeline registers
   * - ``chb_ctrl_engine``
     - ``u_tx.link_cell_q``
     - 14,432
     - one control cell per link, all read at once
   * - ``chb_regs``
     - ``counter_q``
     - 4,992
     - event counters, each of which can count in every cycle
   * - ``chb_link_rx``
     - ``slot_pay_q``
     - 5,664
     - three cell payloads, written a beat at a time and read whole
   * - ``chb_reasm``
     - ``u_writer.p_q``
     - 8,145
     - pipeline registers
   * - ``chb_reasm``
     - ``u_writer.c_buf_q``
     - 4,252
     - two cell registers
   * - ``chb_spray``
     - ``used_q``
     - 16,384
     - planes used in the round per VOQ, all read at once
   * - ``chb_spray``
     - ``token_q``
     - 6,144
     - dequeue tokens per VOQ, all read at once

None of them is read by index as a memory is. They are read in parallel, are
pipeline stages or hold a few whole cells that leave in one cycle, and belong in flops.
A RAM would need a column per beat to give a whole cell in one cycle, which holds the
same bits.

Segmenter
---------

The segmenter's run of ``make synth-units`` (the synthesis script on ``chb_segmenter``
alone, two threads) meets the clock with 59 ps of slack and took 70 s. Its worst path
runs from the VOQ of a pool entry at allocation (``u_pool.u_alloc.voq_q``) through
placement's match with a flushed VOQ to the running totals of an open cell
(``u_pool.u_place.ent_acc_q``). Synthesis spends spare time on area, so the slack says
little of the margin left for wires. The same script with a copy of ``syn/chb.sdc``
whose setup uncertainty is 100 ps instead of 50 ps meets with 43 ps of slack, its worst
path in the request stage, from the table entries taken in the cycle before
(``u_request.prev_hot_q``) to an admission request (``u_request.req_q``). That run is a
check of the margin and no make target.

The loops of the unit that run from op to op within a cycle are kept short as follows
(segmenter note, section Pipeline):

* the pieces of a beat, a new packet's checks and its byte counts are stored with the
  beat as it enters the input buffer, so parse meets one compare and subtract from its
  own state;
* planning fits each op to every fill it can find side by side and picks the fit as the
  ops before it are decided, reads the fills of both waiting groups before it chooses
  the head, and works out the turn of the beat for each op, which the cell buffer
  applies;
* the request stage counts a start behind an earlier start of its VOQ in one sum of
  both remainders;
* a flush reaches planning as the entries matched when it came in.

The worst path from a port runs from ``host_seg_i`` into the input buffer
(``u_beats.mem_q``), at +214 ps.

Whole block
-----------

``make synth`` synthesizes the whole block at full size (16K ingress cells, 16K egress
granules, 8K resequencer entries) with the macros, at the same corner and with the
same constraints. It needs about 8.5 GB at its peak and was stopped by the kernel for
want of memory whenever other jobs held more than about 15 GB of the machine's 24 GB.

The last run, on commit 40cd8b0 (the RTL of this landing with the control-cell engine's
timing change that was later taken back), took 14 minutes with 4
threads: 2,423,102 cells, 3,192 macros, 3,133,605 um2, and it misses the clock by
162 ps. The estimate reports the latest paths of each kind:

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - from
     - to
     - slack (ps)
   * - ``u_voq_mgr.u_admit.req_q``
     - ``u_voq_mgr.u_admit.priv_q``, ``pend_cnt_q``, ``shr_q``
     - -162 to -149
   * - ``host_tx_ready_i``
     - ``u_egress_sched.u_arb.base_q``
     - -10
   * - ``link_rx_data_i``
     - ``g_link[*].u_link_rx.crc_q``, ``pay_bad_q``
     - 4
   * - ``penable_i``
     - ``prdata_o``
     - 175

The first is the admission decision of the VOQ manager: the class reserve left to the
request's class, the shared head, the fit of both lanes and the counts that take the
admitted cells, all in one cycle. At full size the counts are 15 bits wide against 11
in the pnr build, where the unit meets. The second runs from the port through the
egress scheduler's port pick to its round-robin base. Synthesis reports four paths of
each kind, so paths that miss by less are not known. Neither path has been changed.

Layout
------

The block is far past 40,000 cells, so ``make pnr`` lays it out unit by unit, in the
pnr build (1K-cell buffers) with the RAM macros. By default it takes every module that
the top instantiates, two at a time with four cores each, the longest first. Each unit
is synthesized as ``make synth-units`` does it, taken through the stock
OpenROAD-flow-scripts flow on ASAP7 with ``syn/config.mk`` and ``syn/chb.sdc``, and its
routed netlist is proved equal to its RTL. The top holds only instances and wires, so
the layouts cover all of its logic, and the paths between units are timed by
``make synth``. At the end ``make pnr`` runs the netlist test of the top (Netlist
simulation) on the netlist of ``make synth``. The target fails if any unit or that test
fails.

The ports of a unit take the port budgets of the block. After the floorplan,
``syn/port_delays.tcl`` counts the port delays from a flop of the unit (Constraints).
After the clock tree, ``syn/hold_repair.tcl`` repairs hold once more with up to 40% of
buffers. After routing, ``syn/final_checks.tcl`` reports setup and hold at each corner
on the extracted wires and counts the signal nets that have no wire.
``syn/layout_report.py`` reads those reports and the flow's metrics, and fails where a
report is missing. A unit passes with every net routed, no DRC violation left by the
router, no negative setup or hold slack at either corner, and an equivalence proof of
its routed netlist that ends with exit 0.

Every unit takes the same settings: a square core, 45% full, a margin of 2 um, a
placement density of 0.60, pins on every track, and the RAM macros with a halo of 2 um,
read through views (``syn/macro_lef.py``) whose obstructions cover the whole outline,
because the router had left wires on the free strip at the pin edge of the register
files. The exceptions, each for a fault that a layout showed:

* ``chb_reseq`` has a halo of 5 um and a utilization of 25%, for routing channels
  between its 88 register-file macros;
* ``chb_ctrl_engine`` has a utilization of 12% (a die of about 460 um), because its
  34,624 ports need a perimeter of 1,662 um, and its hold repairs aim 15 ps past zero;
* ``chb_segmenter``'s hold repairs aim 15 ps past zero, because detailed routing took
  10 ps of hold from a path that the repair after global routing had left at 7.8 ps;
* ``chb_egress_credit`` places at a density of 0.50, because a layout at 0.60 left
  3,598 overflows in global routing in the middle of the die and 73 DRC violations.

The table gives the last layout of each unit. Slack is in ps, area in square microns
with the macros, and cells count every standard cell of the routed netlist.

.. list-table::
   :header-rows: 1
   :widths: 17 17 9 8 7 7 7 7 7 6

   * - unit
     - RTL
     - cells
     - area
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - proof
     - result
   * - ``chb_segmenter``
     - b773da5
     - 538,644
     - 146,154
     - 12.1
     - 42.3
     - 400.6
     - 11.3
     - proved
     - pass
   * - ``chb_spray``
     - 7f8112e
     - 336,046
     - 50,508
     - 114.0
     - 10.6
     - 514.2
     - 5.2
     - proved
     - pass
   * - ``chb_voq_mgr``
     - 7f8112e
     - 103,168
     - 119,015
     - 69.5
     - 15.9
     - 688.2
     - 7.9
     - proved
     - pass
   * - ``chb_req_credit``
     - b773da5
     - 192,143
     - 55,006
     - 110.1
     - 16.7
     - 415.5
     - 10.0
     - proved
     - pass
   * - ``chb_link_tx``
     - 334bc19
     - 36,033
     - 4,691
     - 230.7
     - 12.2
     - 454.1
     - 4.3
     - proved
     - pass
   * - ``chb_link_rx``
     - 7f8112e
     - 41,027
     - 5,379
     - 47.8
     - 36.2
     - 737.0
     - 11.0
     - proved
     - pass
   * - ``chb_ctrl_engine``
     - b773da5
     - 233,671
     - 35,110
     - -441.5
     - 3.9
     - 295.9
     - -1.5
     - proved
     - miss
   * - ``chb_ctrl_resync``
     - 334bc19
     - 88,724
     - 12,124
     - 183.0
     - 26.8
     - 664.0
     - 12.8
     - proved
     - pass
   * - ``chb_resync_gate``
     - 6548840
     - 2,797
     - 296
     - 71.1
     - 14.4
     - 369.6
     - 9.9
     - proved
     - pass
   * - ``chb_egress_check``
     - b773da5
     - 8,324
     - 5,131
     - 86.8
     - 47.0
     - 380.6
     - 10.9
     - proved
     - pass
   * - ``chb_egress_credit``
     - f2160ea
     - 194,874
     - 56,007
     - 91.0
     - 31.1
     - 431.6
     - 9.2
     - proved
     - pass
   * - ``chb_reseq``
     - 7f8112e
     - 82,931
     - 32,183
     - 63.2
     - 36.8
     - 372.6
     - 13.5
     - proved
     - pass
   * - ``chb_reasm``
     - 61b0924
     - 
     - 
     - -5.3
     - 
     - 
     - -1.1
     - not finished
     - miss
   * - ``chb_egress_sched``
     - b773da5
     - 173,114
     - 22,149
     - 85.8
     - 16.2
     - 635.6
     - 5.0
     - proved
     - pass
   * - ``chb_plane_health``
     - 7f8112e
     - 27,963
     - 3,739
     - 203.3
     - 9.5
     - 693.0
     - 1.9
     - proved
     - pass
   * - ``chb_regs``
     - 7f8112e
     - 36,940
     - 5,155
     - 145.1
     - 16.0
     - 445.4
     - 8.3
     - proved
     - pass

Every layout in the table routed every net with no DRC violation. The RTL column is
the commit on which the layout ran, and the RTL of every unit is unchanged since. Each
row but those of ``chb_reasm`` and ``chb_ctrl_engine`` comes from ``make pnr`` with the current scripts and
settings, run on a few units at a time, so no single call has taken all sixteen units.
The layout of a unit is deterministic: ``chb_spray``, ``chb_voq_mgr``, ``chb_link_rx``,
``chb_reseq``, ``chb_plane_health`` and ``chb_regs``, laid out again on unchanged RTL,
gave the figures of their earlier layouts to the cell.

The proofs ran in mode ``replace`` with the stages of synthesis as hints. Where the
reference holds an x constant, the proof lets an x of the RTL take any value
(``golden_x: dont_care``), and otherwise not. The macros are black boxes in the
reference and in the stages, so a proof compares them at their pins.

``chb_reasm`` misses. Its last layout on its current RTL routed every net with no DRC
violation but missed setup at WC by 5.3 ps, from ``u_writer.c_admitted_q`` to the write
pins of a RAM tile of the egress buffer, and hold at BC by 1.1 ps between two entries
of the reader's chunk queue, and its proof did not finish before the disk filled. The
macro placer spreads the buffer's 32 RAM tiles and the unit's 210 register files over
a die of 667 um, so the write data of the buffer crosses the die. A trial with a write
register in front of each bank, held while a read takes the bank, moved the miss to the
path from the writer's cell register to those registers (-91.9 ps at WC, hold met at
both corners, 2 hours of layout) and was not kept. A placement that keeps the buffer's
tiles beside the writer was not tried.

``chb_ctrl_engine`` misses. On its current RTL it routed every net with no DRC violation
and was proved equal, but missed setup at WC by 441.5 ps and hold at BC by 1.5 ps, from
``rx_valid_i`` through the control receive queue's link pick to the write data of its
register-file tiles across the wide die, and from ``u_tx.link_valid_q`` through about 40
cells to ``u_tx.rpt_done_q`` and ``u_tx.gnt_done_q``. A change that registered the
queue's writes and chose the transmit side's destinations a cycle ahead passed layout
at both corners (62.3 ps of setup at WC, 2.9 ps of hold at BC, with the hold repairs
aimed 15 ps past zero), but on it ``sys_ci:share`` found links that sent up to 19 cells
between two control cells against the share of one in 16, so it was taken back.

``chb_segmenter``'s floorplan reports about 360 places where a power strap on M4 meets
a macro's edge with no via to M5 (PDN-0110). Every macro keeps inner straps for both
nets, and no check of the power grid was run.

Netlist simulation
------------------

``make gate-sim`` runs a netlist from unknown state in the simulator, with the kit's
RVT cell models without timing and the models of the RAM macros. Its default is the
netlist of the top from ``make synth`` with ``syn/tb_gate.sv``.

The testbench holds the reset for 16 cycles from power-up and checks on every cycle from
the fourth after its release that each control output (valids, readies, starts,
``pready_o``, ``pslverr_o`` and ``irq_o``) is known. It then:

* makes register accesses whose results the register note states (``ID``,
  ``IRQ_ENABLE``, a write to a read-only register and an unmapped address);
* makes the adapter number 0 in a system of one, sends keepalives every 64 cycles with
  a clean interval of 64 cycles, and waits for init and for every plane to join;
* sends five packets to its own adapter (1,500, 64, 237, 65 and 9,216 bytes, the 64- and
  237-byte packets in one flow) and checks the sideband, every byte and the order within
  the flow against values the testbench computes from what it sent, with host transmit
  ready low in one cycle of seven;
* reads the accepted packet counter, which must be 5, and the eight checks of every
  link receiver, which must be 0.

Each fabric link is looped back to its own receiver a cycle later. The receive checks
ask only that a data or control cell be addressed to this adapter (interface note,
section Receive checks), so an adapter can send to itself, and in a system of one it has
no pair to resync. Reachability comes only from fabric cells, so the loop replaces an
idle cell by a fabric cell that marks this adapter reachable, at most once in 256
cycles on each link. The testbench drives its inputs and reads the outputs at the
falling clock edge, because an input that changed at the rising edge would race the
netlist's clock buffers.

The testbench passed on the netlist of ``make synth`` on the current RTL (2,433,793
cells, 3,192 macros). Every control output was known from the fourth cycle after reset,
``STATUS`` read 0xFFFFFF03 after 1,984 cycles, and the five packets were delivered
byte-exact within 956 cycles of the last being sent, the same figures as on the RTL. The
run of about 3,600 cycles took 209 s and about 4.8 GB. The same testbench passed on the
RTL in the simulator (full build with and without the RAM macro models, pnr build, and
the full build from a two-state random start) and in Verilator (full build, seeds 1 to
3 with random reset values).

Two faults were placed on copies of the netlist, each run once:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - fault
     - outcome
   * - reset of ``u_egress_sched.u_out.out_valid_q``, which drives ``host_tx_valid_o``,
       tied off
     - passes. The flop was known at every check, because it is loaded with known
       values while the clock runs in reset, so a missing reset on such a flop is not
       seen at the ports
   * - reset of ``u_regs.irq_status_q[0]`` tied off
     - fails: ``irq_o`` unknown in the 6 cycles in which the testbench enables the
       interrupt group

Design read
-----------

``make elab`` reads each of the six builds as synthesis would and fails on a latch, a
combinational loop, or an undriven or multiply driven net. It also warns of a read whose
index can pass the end of its array, where simulation gives X and the netlist any value.
Each build reads with one group of warnings, on ten lines of ``chb_reseq`` where the
two-bit case number ``pick`` selects one of three cases (``*_by_case[pick]``). The
number is set from three constants only, so the read never passes the end, but it has
no guard and the read warns.

Arrays whose depth is not a power of two are read through a guard of the form
``(index < Depth) ? array[index] : '0``. These are the segmenter's buffer arrays (48
entries, or 12 without packing), its 15 lanes of a cell and three write slots, and the
egress frame of three rows. An assertion states that each index stays in range, so the
guard changes no value. It costs a compare of a few bits and one gate after the read
multiplexer. Every guarded index comes from flops a few gates back, away from the
segmenter's worst path. Rounding the buffer arrays up to 64 or 16 entries would have
added about 1,100 or 280 flops instead. The RAM wrapper reads a flop array of such a depth
through a select over its words.
