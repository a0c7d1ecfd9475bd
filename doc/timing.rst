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
     - 122,105
     - 29
     - 27,095
     - 1
     - ``rpt_pend_dest_i[1]``
     - ``u_tx.urg_dest_q[373]/D``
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
same constraints. It completes on the project's machine (23 GB).

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - RTL
     - cells
     - macros
     - area
     - slack
     - run
   * - before the pipelined segmenter pool
     - 1,905,194
     - 2,907
     - 3,292,262
     - -10,568
     - 19 min, 6.2 GB, 2 threads
   * - multicast search in one stage
     - 2,057,605
     - 2,939
     - 3,325,277
     - -9,703
     - 16 min, 8.2 GB, 4 threads
   * - registered flush and parse stage, before the egress check
     - 2,106,382
     - 2,968
     - 3,340,154
     - -1,665
     - 7.5 min, 8.2 GB, 4 threads
   * - rate sum over one register (commit b773da5)
     - 2,357,423
     - 3,192
     - 3,128,296
     - -973
     - 10.4 min, 4 threads
   * - rate sum over three registers (commit abd5f6e)
     - 2,433,793
     - 3,192
     - 3,134,902
     - -327
     - 27 min, 8.5 GB, 4 threads

In the first two runs the worst path runs in the segmenter from ``u_beats.rd_ptr_q`` to
the multicast destination list of parse (``u_parse.mc_dests_q``), and the 20 worst
endpoints of the second run are the closes of the pool's allocation stage
(``u_pool.u_alloc.close_q``). Once one path misses by that much, synthesis aims at what
it can reach for the whole block, so these runs say little about the paths of the other
units, which meet the clock alone (``make synth-units``).

The last run took the RTL with the flush registered at the segmenter's port, the stage
between parse and the request stage, the separate receive slots and control receive
queue, and the credit loop changes, but not yet the arrival check of the egress credit
scheduler (``chb_egress_check``) or the split of ``chb_egress_credit``. Its worst path
is the segmenter pool's placement, from ``u_segmenter.u_pool.u_stage.rd_ptr_q`` to
``u_segmenter.u_pool.u_place.open_q[38]``, at -1,665 ps, the same path that misses in
the segmenter alone (-1,546 ps). Synthesis reports only the worst path of the block, so
paths between units that miss by less are not shown by this run. It needs about 8.2 GB
and was stopped three times by the kernel for want of memory while other jobs held
14 to 16 GB of the machine, so it must run with about 9 GB free.

The run of commit b773da5 missed by 973 ps, from the port ``host_tx_pause_i`` into the
egress credit scheduler's sum of port rates (``u_egress_credit.u_sched.rate_sum_q``).
That sum is now built over three registers.

The run of commit abd5f6e misses by 327 ps. Its worst paths run inside ``chb_link_tx``,
from the queue entries (``entry_q``) through the header CRC to the first beat
(``data_q``). The loop of the CRC was built there as a chain of about 35 gates, against
about 25 in the unit alone, where the same path meets with 31 ps, and the launching flops
start 139 ps down the block's clock tree. The worst path from a port runs from
``adapter_id_i`` to the counter of data cells dropped for an unsynchronized pair
(``u_regs.counter_q``, slot 52) at -96 ps. It passes the compare with the strap that marks
the pair of the adapter with itself (``chb_ctrl_resync``), the pick of each link's source
in the pair mask, the count of the eight drops and the counter's sum. Output paths meet
with at least 114 ps (``penable_i`` to ``prdata_o``).

Two changes followed:

* ``chb_link_tx`` takes each bit of the header CRC as the parity of the header bits that
  reach it. In the unit alone the header path has left the four worst paths from register
  to register, the worst of which now has 320 ps (``rest_q`` to ``data_q``), and the unit
  meets with 3 ps on a path from ``tx_ready_i``.
* ``chb_ctrl_resync`` decodes the strap into flops (``self_hot_q``), so the pair mask
  comes from registers. Link receive holds data cells until the init walks end, long
  after these flops have taken the strap. The unit alone meets with 7 ps (76,826 cells).

The whole block has not been synthesized since these changes, so whether it meets the
clock is not known. Three runs of ``make synth`` on them were stopped by the kernel for
want of memory after 7, 8 and 14 minutes, and three on commit abd5f6e after 2 to 10
minutes, while other jobs held 15 to 20 GB of the machine. The run that completed needed
8.5 GB at its peak.

Layout
------

The block is far past 40,000 cells, so ``make pnr`` lays it out unit by unit, in the
pnr build (1K-cell buffers) with the RAM macros. Each unit of ``PNR_UNITS`` is
synthesized as ``make synth-units`` does it, taken through the stock
OpenROAD-flow-scripts flow on ASAP7 with ``syn/config.mk`` and ``syn/chb.sdc``, and
its routed netlist is proved equal to its RTL. The ports of a unit take the port
budgets of the block, as in ``make synth-units``. The settings are the same for every
unit but ``chb_reseq``, ``chb_segmenter`` and ``chb_ctrl_engine``:

* the core is square, 45% full, with a margin of 2 um, and placement aims at a density
  of 0.60;
* pins may take every track, because a unit has up to about 4,000 ports;
* the flow runs at the slow corner (WC) and reads the fast corner (BC) as well, and
  the RAM macros, with a halo of 2 um, take their one Liberty corner at both;
* the macros are read through views that ``syn/macro_lef.py`` writes for each unit,
  in which the obstructions of a macro cover its whole outline (``chb_reseq`` below);
* ``chb_reseq`` has a halo of 5 um around its macros and a utilization of 25%, to
  leave channels between its 88 register-file macros;
* the timing repairs of ``chb_segmenter`` aim 15 ps past zero at hold, because
  detailed routing took 10 ps of hold at the fast corner from a path that the repair
  after global routing had left at 7.8 ps, and the unit missed hold by 2.2 ps;
* ``chb_ctrl_engine`` has a utilization of 12%, because its 34,624 ports need a die
  of about 460 um, and its timing repairs aim 15 ps past zero at hold (below);
* after the floorplan, ``syn/port_delays.tcl`` has the port delays count from a flop
  of the unit (Constraints);
* after the clock tree, ``syn/hold_repair.tcl`` repairs hold once more with up to 40%
  of buffers, because the stock repair stopped at its limit on the port bits while
  the ports were timed against ``clk_io``;
* after routing, ``syn/final_checks.tcl`` reports setup and hold at each corner on
  the extracted wires, and counts the signal nets of two pins or more that have no
  wire.

``syn/layout_report.py`` reads those reports and the flow's metrics, prints the
figures of a unit, and fails where a report is missing. A unit passes with every net
routed, no DRC violation left by the router, no negative setup or hold slack at
either corner, and an equivalence proof of its routed netlist (exit 0 only). Slack is
in ps, area in square microns without fill, and cells count every standard cell of the
routed netlist (buffers and taps included).

.. list-table::
   :header-rows: 1
   :widths: 16 7 8 7 7 7 7 7 6 7 8 12

   * - unit
     - attempt
     - cells
     - area
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - unrouted
     - proof
     - result
   * - ``chb_link_tx``
     - 6
     - 34,769
     - 4,634
     - 96.6
     - 12.1
     - 427.1
     - 7.4
     - 0
     - 0
     - proved
     - pass
   * - ``chb_link_rx``
     - 4
     - 41,027
     - 5,379
     - 47.8
     - 36.2
     - 737.0
     - 11.0
     - 0
     - 0
     - proved
     - pass
   * - ``chb_plane_health``
     - 6
     - 27,963
     - 3,739
     - 203.3
     - 9.5
     - 693.0
     - 1.9
     - 0
     - 0
     - proved
     - pass
   * - ``chb_regs``
     - 6
     - 36,940
     - 5,155
     - 145.1
     - 16.0
     - 445.4
     - 8.3
     - 0
     - 0
     - proved
     - pass
   * - ``chb_ctrl_resync``
     - 6
     - 94,270
     - 12,350
     - 86.4
     - 14.8
     - 380.5
     - 11.8
     - 0
     - 0
     - proved
     - pass
   * - ``chb_voq_mgr``
     - 4
     - 103,168
     - 119,015
     - 69.5
     - 15.9
     - 688.2
     - 7.9
     - 0
     - 0
     - proved
     - pass
   * - ``chb_reseq``
     - 6
     - 82,931
     - 32,183
     - 63.2
     - 36.8
     - 372.6
     - 13.5
     - 0
     - 0
     - proved
     - pass
   * - ``chb_spray``
     - 5
     - 336,046
     - 50,508
     - 114.0
     - 10.6
     - 514.2
     - 5.2
     - 0
     - 0
     - proved
     - pass
   * - ``chb_egress_credit``
     - 6
     - 193,039
     - 55,612
     - 92.6
     - 12.7
     - 427.9
     - 10.5
     - 0
     - 0
     - proved
     - pass

   * - ``chb_ctrl_engine``
     - 8
     - 228,832
     - 34,728
     - 62.3
     - 14.8
     - 366.6
     - 2.9
     - 0
     - 0
     - proved
     - pass
   * - ``chb_segmenter``
     - 7
     - 538,644
     - 146,154
     - 12.1
     - 42.3
     - 400.6
     - 11.3
     - 0
     - 0
     - proved
     - pass
   * - ``chb_resync_gate``
     - 8
     - 3,217
     - 341
     - 27.6
     - 6.4
     - 341.5
     - 5.1
     - 0
     - 0
     - proved
     - pass

The sixth round laid out the units whose RTL or scripts had changed since the fifth, on the
RTL of that time with the current scripts: ``chb_egress_credit``, ``chb_reseq``,
``chb_ctrl_resync``, ``chb_plane_health`` and ``chb_regs`` in one call of ``make pnr``
with three layouts at once (1,836 s, 793 s, 1,160 s, 259 s and 321 s from synthesis to
proof, peak memory 4.5 GB for ``chb_egress_credit`` and at most 2.2 GB for the others),
and ``chb_link_tx`` alone (331 s). ``chb_egress_credit`` had missed setup at WC by
31.3 ps in a first layout of this round, from the DWRR pointer of its grant scheduler
through the class choice and the round robin over 256 sources to ``u_sched.req_src_q``.
The round robin of each class now runs beside the class choice, and the unit meets with
92.6 ps. ``chb_spray`` was laid out in the fifth round on the RTL it has now, and
``chb_link_rx`` and ``chb_voq_mgr`` in the fourth, with their RTL unchanged since.

The seventh round laid out ``chb_segmenter``, the only unit whose RTL changed since the
sixth, on the final RTL by ``make pnr PNR_UNITS=chb_segmenter PNR_CORES=4
SYN_THREADS=3``: 84 s in synthesis, 1,037 s in layout and 295 s in its proof, with a
peak of 11.0 GB in the proof. The wrapper ``chb_ram_1p`` also changed, but it maps the
RAMs of ``chb_voq_mgr`` and ``chb_reasm`` to the same tiles as before, so their rows
stand. The segmenter's worst setup path at WC ends in the cell buffer's lane carry
(``u_cellbuf.carry_q``) and its least hold at BC is on the write data of the
replication buffer's register files. Its multicast group table takes 128
``fakeram7_256x32`` tiles (Measurement above), and the die is
554 um square. A first layout of the unit on the same RTL, before parse ended a beat's
work at a piece that runs past it, also passed (13.6 ps of setup at WC, 14.0 ps of hold
at BC). Two trial layouts before the segmenter's timing changes, on 1,002 um dies with
the table in ``fakeram7_256x256`` tiles, routed with no DRC violation but missed setup
at WC by 383.4 and 345.6 ps, in parse, in the cell buffer's writes and reads across the
spread register files, in planning and the request stage, and on the software access of
the group table. The floorplan reports about 360 places where a power strap on M4 meets
a macro's edge with no via to M5 (PDN-0110); every macro keeps inner straps for both
nets, and no check of the power grid was run.

The eighth round laid out ``chb_resync_gate`` on the current RTL by ``make pnr
PNR_UNITS=chb_resync_gate PNR_CORES=2 SYN_THREADS=2``: 2 s in synthesis, 97 s in layout
and 7 s in its proof (``golden_x: free``), with a peak of 0.4 GB, on a die of 30 um.
Its worst setup path at WC is the count of dropped cells described in Paths that miss
the clock.

The column attempt tells which of eight rounds of ``make pnr`` a row comes from. In the
first, a unit took 8 to 20 minutes from synthesis to proof with 2 cores for layout, on a
machine with a load of 15 to 60. The row of ``chb_plane_health`` is its second layout
of that round, with the hold hook. The second round laid out ``chb_link_rx``,
``chb_regs`` and ``chb_reseq`` again, one at a time with 2 cores, after the changes
below. ``chb_link_rx`` took 3 minutes, ``chb_regs`` 4 and ``chb_reseq`` 10 up to the
end of detailed routing. The third round laid out ``chb_ctrl_resync``, ``chb_voq_mgr``
and ``chb_reseq``, one at a time with 2 cores, on the RTL of commit 4b82405 (the last
change to ``rtl/`` before that round). The rows come from one call of ``make pnr``
with these three units and the scripts as they are now, which took 290 s, 386 s and
196 s from synthesis to proof, and gave the same figures as the first layouts of the
round. The area of ``chb_voq_mgr`` and ``chb_reseq`` includes their macros (104 and 88).

Every proof ran in mode ``replace`` with the stages of synthesis as hints and ended
with exit 0. The references of ``chb_link_tx`` and ``chb_link_rx`` hold an x
constant, so their proofs let an x of the RTL take any value (``golden_x:
dont_care``). Those of ``chb_regs`` and ``chb_plane_health`` hold none and ran with
``golden_x: free``. In the third round the references of ``chb_ctrl_resync`` and
``chb_reseq`` hold an x constant and that of ``chb_voq_mgr`` none. The macros are
black boxes in the reference and in the stages of synthesis, so a proof compares them
at their pins and says nothing of their contents. In the first layout of
``chb_voq_mgr`` with the new macro views, the reference could not be written because
it did not yet read the macros (exit 4).

* ``chb_link_rx`` missed hold at the fast corner by 51.6 ps in the first round, on
  outputs only (``data_cell_o``), and the first layout of ``chb_plane_health`` missed
  by 46.2 ps on ``ev_o`` and ``reach_o``. The virtual clock of the ports takes one
  latency for both corners, that of the slow corner's tree (about 160 ps against about
  100 ps at BC), so at BC an output is checked against a neighbour whose clock comes
  later than its own would. The stock hold repair after the clock tree stopped at its
  buffer limit on the input bits, and ``syn/hold_repair.tcl`` repairs hold once more
  with up to 40% of buffers. In the second round that repair added 17,051 hold buffers
  to the 8,000 of the stock repair, and ``chb_link_rx`` met hold at both corners. The
  buffers cost area (65,543 cells and 7,431 um2, against 47,868 and 5,616 in the first
  round). Port delays per corner were not needed to meet hold and were not made.
* ``chb_regs`` missed setup at the slow corner by 32.9 ps in the first round, from
  ``paddr_i`` to ``prdata_o``. The read data was decoded from the address in the access
  phase, so the path spent both port budgets (1,040 ps of 1,739 ps). The read data
  and the error flag are now decoded in the setup phase and registered at its end
  (register note), which keeps accesses free of wait states. In the second round the
  worst setup path at WC is the command strobe ``mcg_req_valid_o`` (58.2 ps), and
  ``prdata_o`` meets with 81.3 ps.
* ``chb_reseq`` (35,912 cells and 88 register-file macros after synthesis) was stopped
  in the first round after 36 minutes, with 5,098 DRC violations after the sixth pass
  of detailed routing, and global routing had reported wires short of tracks between
  the macros. With the wider halo and the lower utilization the die is 349 um square,
  and global routing found no edge short of tracks. Detailed routing still ended after
  four passes with 9,022 violations and unrouted nets, which the router placed at
  fixed shapes. Nearly all of them (8,991) lie within 0.5 um of a macro, on the edge
  that holds its pins (M4 spacing, end-of-line and shorts against the pins and the
  obstruction of the macro), so more room between the macros did not cure them.
* The first layout of ``chb_voq_mgr`` in the third round (72 register-file macros and
  32 RAM macros) showed the same fault, and it was stopped in detailed routing at 5,461
  violations. Of the 6,691 left after the fifth pass, 6,378 lay within 0.5 um of a
  register-file macro and 7 at the RAM macros. 5,416 of them were on M4 within 0.2 um
  of the pin edge, and 3,417 of these at the 78 pins of each macro (of 210) that lie
  next to a supply rail. Both kinds of macro have their pins on M4 at one edge and
  wide supply rails on M4 that end 0.048 um inside it. The M4 obstruction of the RAM
  macros covers their whole outline, but that of the register file starts 0.1 um
  inside the pin edge. The router took that strip as free, and its wires there came
  within the 0.072 um that the rails need as wide metal. ``syn/macro_lef.py``
  therefore writes views in which every obstruction covers the outline, as the RAM
  macros have it, and layout reads these. The pins stay reachable from the edge, as
  those of the RAM macros are.
* With those views ``chb_voq_mgr`` routed with no violation (57 s of detailed
  routing), and so did ``chb_reseq`` with its halo of 5 um and utilization of 25%.
  ``chb_reseq`` misses setup at WC by 13.3 ps on outputs (``ev_o``) and by 6.0 ps on
  write data of its context RAM. The output path runs from a read of a table macro,
  whose clock arrives 277 ps after the source against 137 ps for the virtual clock of
  the ports, through about 25 cells. A second layout with a higher price of area in
  the timing repair gave the same figures, and its repair log kept the default price,
  so the flow had not taken the setting up and it was dropped. A third, with the
  common halo of 2 um and utilization of 45% (a die of 261 um against 349 um), also
  routed with no violation, but missed setup at WC by 14.3 ps
  (``ev_o`` and ``done_valid_o``) and hold at BC by 53.2 ps on ``arr_ready_o`` and
  ``flush_ready_o``, so the wider halo and lower utilization stay. In the fourth round,
  on later RTL and with the port delays on a flop of the unit, it meets setup at WC
  with 91.8 ps.
* The rows of the first three rounds were taken with the ports timed against
  ``clk_io`` (the scripts of commit 6488677), and those of the fourth with the port delays counted from a flop of the
  unit (Constraints). A unit laid out again with the current scripts needs fewer hold
  buffers, and its port paths at the slow corner move by up to the skew of its tree.

The fourth round laid out ``chb_egress_credit``, ``chb_spray``, ``chb_link_tx``,
``chb_reseq``, ``chb_ctrl_resync``, ``chb_link_rx`` and ``chb_voq_mgr`` on the RTL of
commit 18801e5 with the current scripts, on a machine with a load of 25 to 50. Each of
the first two had a call of ``make pnr`` of its own, the other five shared one, and two
layouts ran at once.
``chb_link_rx`` needs 24,516 fewer cells than in the second round, most of them hold
buffers. ``chb_link_tx`` now has 161.4 ps of
setup at WC (0.6 ps in the first round), with 6,289 fewer cells, and ``chb_reseq``
91.8 ps (it had missed by 13.3 ps), its worst path now ending at the write data of its
context RAM. Its
worst setup path at WC runs inside the unit, from the scheduler's rate sum
(``u_sched.rate_sum_q``), and its two paths from input to output (below) meet setup and
hold at both corners with room. In the layout before the port delay hook, on the same
RTL, the repair after the clock tree inserted 25,239 hold buffers for 2,774 endpoints,
and it now inserts 231 for 50 (and 729 for 5 after global routing). The run of each unit is given below, in the figures that
``make pnr`` writes (wall time from synthesis to proof, and the peak resident memory of
the largest process of any step).

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 14 14 22

   * - unit
     - synthesis
     - layout
     - proof
     - peak memory
     - machine load
   * - ``chb_egress_credit``
     - 106 s
     - 1,079 s
     - 674 s
     - 4.4 GB (proof)
     - 30 to 50 on 8 cores
   * - ``chb_link_tx``
     - 39 s
     - 389 s
     - 60 s
     - 0.8 GB (proof)
     - 25 to 35 on 8 cores
   * - ``chb_reseq``
     - 52 s
     - 473 s
     - 111 s
     - 1.6 GB (layout)
     - 25 to 35 on 8 cores
   * - ``chb_ctrl_resync``
     - 49 s
     - 479 s
     - 146 s
     - 2.1 GB (proof)
     - 25 to 35 on 8 cores
   * - ``chb_link_rx``
     - 6 s
     - 132 s
     - 14 s
     - 0.7 GB
     - 25 to 35 on 8 cores
   * - ``chb_voq_mgr``
     - 20 s
     - 452 s
     - 70 s
     - 2.2 GB (layout)
     - 25 to 35 on 8 cores

``chb_reasm`` took 222 s (2.1 GB) in synthesis and 50 minutes from the floorplan to
the end of the clock tree, with 4.6 GB at the clock tree, at the same load. No unit
needed more than 4.9 GB (``chb_spray`` in the fifth round), so ``make pnr PNR_JOBS=2``
(two units at once with ``PNR_CORES`` cores each) fits in 12 GB. The order of ``PNR_UNITS`` is the order in
which units start, so the longest (``chb_reasm``, then ``chb_spray`` and
``chb_egress_credit``) should come first.

* ``chb_egress_credit`` has two paths from input to output. ``rsy_op_ready_o`` is high
  when ``rsy_op_valid_i`` is and ``report_valid_i`` is not, because a report takes the
  message lane first. ``rsy_rel_ready_o`` is high when ``rsy_rel_valid_i`` is and
  ``done_valid_i`` is not, for the same reason in the release lane. The ready of each
  resync port thus depends on the valids of two ports. Timed against ``clk_io``, the
  first layout missed hold at BC by 2.6 ps on both. There the hold buffers at BC had
  to cover the latency of the slow corner's tree, and after the clock tree they left
  1.4 ps of setup at WC on ``rsy_op_ready_o``. With the port delays on a flop of the
  unit, both paths meet setup and hold at both corners (414.5 ps of setup at BC on
  ``rsy_rel_ready_o`` is the least of the unit at that corner). They still spend both
  port budgets in one cycle, which is a question for the design of the resync ports.
* ``chb_spray`` was laid out alone in the fifth round, on the RTL of commit 73876a6 with
  the current scripts, by ``make pnr PNR_UNITS=chb_spray PNR_PROOF_SECONDS=5400`` on a
  machine with a load near 28. It took 177 s in synthesis (257,354 cells and 32 macros,
  +22 ps), 1,456 s in layout and 393 s in its proof, with a peak of 4.9 GB in layout.
  The unit takes a handed-back cell on a registered ``ret_ready_o`` (spray note, section
  Handed-back cells), and its cell buffer loads on every expected answer, so
  ``deq_rsp_valid_i`` drives ``dep_valid_o`` and little else. Its paths from input to
  output are feed-throughs of the departure and of the stamp into ``tx_cell_o``. The
  worst setup path at WC runs inside the unit, from the slot's link number (``link_q``)
  through the arbiter's round-robin masks to ``u_arb.upper_q``, and the least hold at BC
  is from ``deq_rsp_i`` into the cell buffer. The repair after the clock tree inserted
  110 hold buffers for 29 endpoints, and that after global routing 4,574 for 598. The
  proof ran with ``golden_x: free``.
* ``chb_reasm`` (360,803 cells with 242 macros in synthesis, +37 ps) has a die of
  667 um. The macro placer spreads its 210 register files and the 32 RAM tiles of the
  egress buffer over the die, and the cells of each stage lie in the rows between them.
  Its third-round layout was stopped after the clock tree at -703.7 ps of setup at WC on
  3,133 endpoints. Laid out again to global placement on the same RTL, it was timed on
  estimated wires before any repair, and its worst paths spend most of their time in
  wires of several hundred microns:

  - from ``cell_valid_i`` through the pick of a link to the first header stage of the
    cell writer (-889 ps) and to ``cell_ready_o`` (-691 ps), a path from input to
    output whose select reached the cells of all eight links, with their pins around
    the die. The writer now picks the link from the valids of the cycle before (commit
    29a79ed), so the ready comes from registers and the select is known early;
  - from the write stage of the writer (the granule count, the bank choice and the
    write select) to the write data of the buffer's RAM tiles (-880 ps), with about
    1,100 ps in repeaters. This needs a register in front of each bank, beside its
    tiles, and a rule for a read that meets a held write, because the banks have one
    port and reads go first. It is not done;
  - in the second layout, on the new RTL, from one header stage of the writer to the
    next (-664 ps) and from the enable register of the unit (``ready_q``) to the intake
    (-777 ps), also across the die, and the RAM write data at up to -1,318 ps.

  A placement that keeps the buffer's tiles together beside the writer, or a smaller
  die, was not tried. The second layout, on the RTL of commit 29a79ed with the current
  scripts, ended the clock tree at -156.2 ps of setup at WC on 831 endpoints (TNS
  -15.0 ns), against -703.7 ps before. Its worst paths there run from one header stage
  of the writer to the next (``u_writer.p_q``, -156 ps), to the buffer's free count
  (``u_buffer.credit_q``, -112 ps), to the write stage (-74 ps) and to the RAM write
  data (-66 ps), and ``cell_ready_o`` meets with 28.9 ps. That layout was not routed
  to the end or proved.

  In the sixth round, on the final RTL, a layout routed every net with no DRC violation
  in 8,052 s (7.8 GB peak) and missed setup at WC by 5.3 ps, from ``u_writer.c_admitted_q``
  to the write pins of a RAM tile of the buffer, and hold at BC by 1.1 ps, between two
  entries of the reader's chunk queue. Its proof ended with exit 2 when the machine's disk
  filled, so it is not counted. A second layout with the reassembler's setup repair
  aimed 20 ps and its hold repair 10 ps past zero met hold at both corners but missed
  setup at WC by 81.7 ps (TNS -3.7 ns), from the writer's cell register
  (``u_writer.c_buf_q``) to the write pins of a RAM tile, so those margins were taken
  back. The write path needs the register in front of each bank described above.

The eighth round laid out ``chb_ctrl_engine`` alone, by ``make pnr
PNR_UNITS=chb_ctrl_engine PNR_JOBS=1 PNR_CORES=3 SYN_THREADS=3``. Its 34,624 ports give
it a die of about 460 um at 12% utilization (``syn/config.mk``). A first layout, on the
RTL before this round, routed with no DRC violation and was proved, but missed setup at
WC by 441.5 ps (15,967 endpoints) and hold at BC by 1.5 ps. Its failing paths were:

* from ``rx_valid_i`` through the receive queue's link pick and cell select, and then
  about 650 ps of repeaters, to the write data of the queue's register-file tiles;
* from ``u_tx.link_valid_q`` through the live test of every destination, the round
  robin over 256 destinations and the read of ``pair_synced_i`` to ``u_tx.rpt_done_q``
  and ``u_tx.gnt_done_q`` (about 40 cells, -403 ps), a path that synthesis had put at
  28 ps;
* from ``reach_i`` through the link pick to the enables of the 14,432 bits of
  ``u_tx.link_cell_q``, which global routing left at -449 ps.

The receive queue now registers the picked cell before its tiles, and the transmit side
chooses the urgent head and the next normal destination a cycle ahead, registers the
answers of the credit units before it counts them, and writes a new cell into every free
cell buffer, so that the link choice drives only the valid flags (Control-cell engine
in Credit loop). Synthesis of the unit gives 122,105 cells and meets with 1 ps, because
it sizes every path to the clock. A run of the same script that aimed at 91% of the
period also met, with 33 ps to spare, which puts the unit's margin before wires at about
150 ps. That run is not part of ``make pnr``.

On that RTL a first layout (2,043 s, peak 3.5 GB, 221,721 cells) met setup at both corners, with
56.3 ps at WC from ``reach_i`` through the placement's link pick to
``u_tx.link_valid_q``, but missed hold by 5.1 ps at WC on the message registers behind
the credit units' ports and by 5.5 ps at BC on the write data of the receive queue. The
unit's hold repairs now aim 15 ps past zero. The second layout, in the row above, took
59 s in synthesis, 2,116 s in layout and 156 s in its proof, with a peak of 3.6 GB. It
routed every net with no DRC violation, met setup at WC with 62.3 ps on the same path
and hold at BC with 2.9 ps, and its routed netlist was proved equal to the RTL. The
repairs added 34,021 hold buffers against 26,572 in the first layout.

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
All six builds read without a warning.

Arrays whose depth is not a power of two are read through a guard of the form
``(index < Depth) ? array[index] : '0``. These are the segmenter's buffer arrays (48
entries, or 12 without packing), its 15 lanes of a cell and three write slots, and the
egress frame of three rows. An assertion states that each index stays in range, so the
guard changes no value. It costs a compare of a few bits and one gate after the read
multiplexer. Every guarded index comes from flops a few gates back, away from the
segmenter's worst path. Rounding the buffer arrays up to 64 or 16 entries would have
added about 1,100 or 280 flops instead. The RAM wrapper reads a flop array of such a depth
through a select over its words.
