Coverage
========

We measure line and branch coverage of the RTL, and the hits of its cover points, with
Verilator on the runs of ``make test``. Every Verilator build of ``dv/run_tests.sh`` is
built with ``--coverage-line --coverage-user``, and every Verilator run writes its own
data file beside its log. ``make coverage`` then merges those files with
``verilator_coverage``, keeps the files under ``rtl/`` and reports three figures against
the requirement. The tests are not run a second time. When no data from ``make test``
is found, ``make coverage`` runs ``make test`` first.

The event-driven simulator counts no line or branch coverage, so the figures come from
the Verilator half of the runs alone. Both halves run the same tests with the same
seeds.

What is counted
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - figure
     - points
   * - lines
     - Verilator's line points in ``rtl/``: each block of statements, each ``case`` arm
       and each continuous assignment. A line is hit when any instance in any testbench
       executes it.
   * - branches
     - both arms of every ``if`` in ``rtl/``, the missing ``else`` included
   * - cover points
     - every ``CHB_COVER`` of the RTL. Neither the RTL nor the testbenches hold a
       covergroup.

Testbench code, the proof harnesses in ``formal/`` and toggle and expression coverage
are not counted. An RTL module that no test of ``make test`` instantiates has no data,
and the report lists it by name rather than leaving it out silently.

The requirement is 90% of lines and 90% of branches, and every cover point hit. The
target prints each figure as PASS or FAIL. A figure below its target fails the target
unless the README lists it as a known issue (``coverage:line``, ``coverage:branch``,
``coverage:cover`` or ``coverage:files``), in which case it is reported as expected.

Exclusions
----------

``dv/coverage/exclusions`` holds regular expressions over RTL source lines, each with
its reason. Lines that match are left out of both figures, and an exclusion without a
reason stops the report.

No exclusions are listed.

Results
-------

The figures below come from the Verilator runs of one run of ``make test`` on the merged
RTL of this landing (227 runs with data, the short system set included), taken by the
CI script on a clean clone. ``dv/coverage/report.sh`` merged them as ``make coverage``
does.

.. list-table::
   :header-rows: 1
   :widths: 30 25 15 30

   * - figure
     - measured
     - target
     - measured by
   * - lines (Verilator line points)
     - 98.7% (3,350 of 3,393)
     - 90%
     - ``make coverage`` after ``make test``, run of the CI script on a clean clone (8 cores)
   * - branches
     - 94.4% (22,628 of 23,982)
     - 90%
     - same
   * - cover points hit
     - 95 of 96 (``c_ret_class_moved`` missed, README known issues)
     - 96
     - same
   * - RTL files with no test
     - none
     - none
     - same

Earlier landings missed cover points, each since hit by a directed run. Three were not
hit on an earlier landing: ``c_serve_busy`` (``chb_ctrl_resync``),
``c_spare_sets_next`` (``chb_reasm_queues``) and ``c_five_results`` (``chb_reasm_rebuild``).
Two of them now have directed runs, whose stimulus follows the specification and whose
expected values come from the bench's own model:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - cover point
     - run and stimulus
     - hits
   * - ``c_serve_busy``
     - ``resync:serve_busy``. The responder holds 2 and 3 dequeue tokens toward the
       requester when the requester is reset, and they stay out until the model has
       answered at least four serves as busy. The model checks that a serve is tried
       again no sooner than 16 cycles after a busy one, that the pair does not finish
       while the tokens are out, and the pair's counts once it has.
     - 33 (Verilator), with 33 busy serves in the model; the run passes in both
       simulators (40 busy serves in the event-driven simulator)
   * - ``c_five_results``
     - ``reasm:five_pieces``. In each of 4 flows a packet of 232 bytes ends 4 bytes into
       a cell, three 64-byte packets follow and a fourth starts in the last 16 bytes.
       That cell comes late, so the resequencer skips it and then drops it, and its five
       pieces go back. A cell that is released cannot give five results, because four
       whole packets of at least 64 bytes need 288 bytes of payload.
     - 4 (Verilator); the run passes in both simulators with 160 packets delivered and 8
       gap discards, as the model expects

Both counts come from the coverage data files of single runs (``verilator_coverage`` on
``serve_busy.dat`` and on the data of ``five_pieces``), not from a ``make coverage`` of
the whole set, which was not run on this landing.

``c_spare_sets_next`` is not reachable in the RTL as sized, so no test was added. The
spare of a queue is taken in the cycle after its tail enters the old spare, whenever the
block free list offers a block. Only one tail can wrap in a cycle, because two lanes at
the last slot of different queues would share a slot RAM port, so the spare never waits
for another queue. The head can reach the tail's block only by reading the descriptor
that the wrapping enqueue wrote, at least a cycle later, and by then the spare is in
place. A spare can therefore wait only while the free list offers no block, which
``NumBlocks`` (the egress granules over 8 plus 3 blocks a queue and 8) rules out, as
``a_blocks_left`` asserts. The point needs an exclusion with this reason, or an assertion
in its place, which are the RTL owner's to make.

Later, three cover points were still not hit in the Verilator runs: ``c_recent_full``
(``chb_ctrl_tx``), ``c_grant_after_catch`` (``chb_egress_apply``) and ``c_pass_all``
(``chb_egress_check``). Each now has a directed unit run whose expected values come from
the bench's own model:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - cover point
     - run and stimulus
     - hits
   * - ``c_recent_full``
     - ``ctrl_engine:spacing``. The spacing is set to 64 (1,024 cycles), first with
       every destination pending and then with 23 of them kept pending, so that more
       destinations are in their spacing than the queue of 16 holds and round robin comes
       back to a destination within its spacing. The bench keeps its own queue of the
       destinations in their spacing, cycle by cycle from the first cell of each build on
       the links, and checks that no build starts for a destination in that queue, that
       every message is sent once in a cell for its destination, and that the queue was
       found full at least once.
     - 417 (Verilator), and the bench found its queue full at the same 417 of
       892 placements. With the spacing check of the normal pick taken out of a
       copy of the unit, the run reports 91 builds started early.
   * - ``c_grant_after_catch``
     - ``ecs_water:catch_issue``. Three sources are granted 60 grants each without a
       break while a fourth sends 40 reports, each one grant ahead of its grants issued.
       The bench checks that every report is counted and caught up, that each busy
       context ends with exactly the 60 grants it asked for (so a grant cancelled by a
       catch-up is asked again), and that every reservation comes back to zero with no
       release beyond the grants.
     - 13 (Verilator)
   * - ``c_pass_all``
     - ``ecs_water:pass_all``. Cells arrive on every link at once while the writer is held
       off for 12 cycles, in 24 rounds. In two rounds of three every cell lies within its
       context's grants and must wait as passed, and in the third one random cell lies
       beyond them and must be dropped. The writer then takes the passed cells at random,
       each exactly once.
     - 129 (Verilator)

The counts come from ``make coverage`` after ``make test TESTS="dv/unit/ctrl_engine
dv/unit/ecs_water"``, in which all 14 runs of the two folders passed in both simulators.
The whole ``make test`` of the CI script on this landing also hit them.

Split writes
------------

``c_split_write`` (``chb_reasm_writer``) marks a cell that finds fewer usable banks than
it needs and is written over more than one cycle. A bank is usable when it is not read
in that cycle and the head of its free list is ready. At most two banks are read in a
cycle and a cell needs at most six granules, so a cell is split only when some bank has
no ready head. A returned granule reaches the head two cycles after the count shows
it, so once a free list has held two heads its head is missing only while its count is
2 or less. Every list holds two heads before the first cell reaches the write stage
after reset.

Credit keeps every bank above that count. The writer takes granules from the fullest
usable banks, so the smallest count falls by about one for every six granules written,
and the egress credit scheduler grants against six times the smallest count less 8 a
bank (``bank_free_o``). The 8 granules a bank that the figure leaves out cover the
cycles by which the bank order and the figure trail the counts. A cell within the credit
figure is therefore never split, and a split write needs cells beyond the figure, as
after a failed credit loop. This argument has not been proved formally.

The cover point stays, because the writer must still write such a cell whole. Two
directed runs take the two sides of the case, and ``crowded`` now also fails on a split
write:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - run
     - stimulus and checks
     - result
   * - ``reasm:split_credit``, ``split_credit_2``
     - The buffer is filled with one-granule packets whose port follows the bank, so
       that every bank keeps 40 free granules (credit figure 192). Packed 64-byte cells
       are then offered on every link up to the figure while the packets of ports 1 and
       2 are read, two a cycle, so banks 1 and 2 are busy and the cells go to the other
       six. The run fails if a cell is split or taken after its 16th cycle of valid.
     - no cell split and every turn within 8 cycles in both simulators; the smallest
       bank count fell from 40 to 7 in ``split_credit`` in the event-driven simulator
       and to 8 in the other three runs
   * - ``reasm:split_beyond``
     - Every bank keeps 2 free granules, and the packets of port 0 are then read out,
       so that the free granules sit in bank 0 and the credit figure is 0. Packed cells
       of 96 granules are offered on every link. The run fails unless a cell is split, and the bench
       predicts that every cell is admitted and checks every packet byte for byte and in
       order. The writer's turn is printed and not checked, because the reassembler note
       allows it to pass 16 cycles beyond credit.
     - 18 cells split, each written over two cycles, and ``c_split_write`` hit 18 times
       (Verilator); every cell admitted and every packet delivered in both simulators,
       with turns of at most 14 cycles

The count comes from ``make coverage`` after ``make test TESTS=dv/unit/reasm``, in which
all 37 runs of the folder passed in both simulators apart from the two burst runs listed
as known issues. All 21 cover points of the reassembler were hit in that run, and in
the whole ``make test`` of the CI script.

What was not run
----------------

* The full-length system runs (``make test-system``) are not counted.
* Toggle and expression coverage were not measured.
* The figures are those of the build each testbench compiles. The proof build is used
  by most unit tests, and the segmenter runs in all four option builds.

Mutation runs
-------------

``dv/mutants/mutants.tsv`` holds 36 deliberate one-line faults in the RTL. Each row
gives the file, the line, the old and the new text and the unit test folder that must
catch it. Rows 1 to 30 were drawn at once with ``shuf`` (``mutants.py draw``), half of
them on control logic, and each fault is the first match from a fixed list of operator
swaps. Rows 31 to 36 were drawn later by the same script, and rows 37 to 42 are earlier
rows put back (below). ``make mutants`` copies ``rtl/``, plants one row in the copy,
builds the row's test folder in Verilator and runs its runs until one fails. The product
RTL is never changed.

A failing run, the testbench's cycle watchdog included, kills the mutant. A build error,
a run that reaches the wall-clock limit (``RUN_LIMIT``, 900 s) and a survivor fail the
target. Runs that the README lists as known issues fail on the product as well, so they
are left out. A survivor needs a new test or a proof of equivalence, and at most two
rows may be waived, each with its reason in ``dv/mutants/waived``.

A waived row is not simulated, because its reason states that no output can differ, and
a survivor would run every run of its folder for nothing. The rows that the README lists
as surviving run every run too, so they start first, and the rest follow in table order.
Every result line gives the seconds of the row's build and of its runs.

A row stays in the table while the logic it faults is in the design. ``mutants.py check
--since REV`` follows each row's line through the changes since ``REV``, and ``--fix``
writes the new line numbers. A row whose line was rewritten stays and fails the check
until its fault is put on the line that now does the same job. A row leaves only when
its logic is gone from the design or it does not build, and row numbers are not reused.

Rows put back
~~~~~~~~~~~~~

Six rows had left the table when their lines were rewritten, although the logic they
fault stayed in the design. Rows 4, 22 and 24 left with the VOQ admission and egress
credit changes, 16 and 33 with the credit and spray changes, and 27 when the segmenter
pool was split into allocation and placement. Rows 31 to 36 were drawn in their place.
No run of the whole table had recorded an outcome for any of the six, except row 27,
which was listed as a survivor when it left. All six are back as rows 37 to 42, each
with its original fault on the line that now does the same job, and rows 31 to 36 stay.

.. list-table::
   :header-rows: 1
   :widths: 7 9 52 32

   * - row
     - earlier row
     - fault
     - outcome
   * - 37
     - 4
     - ``chb_voq_admit.sv``, class match of an admitted cell inverted. The earlier line
       matched both lanes in one loop, and the row now sits on the match of lane 0.
     - killed by ``voq_mgr:random``
   * - 38
     - 27
     - ``chb_seg_alloc.sv``, exclusion of the open cell's entry from allocation inverted.
       The earlier line was the search for an empty entry in ``chb_seg_pool.sv``.
     - killed by ``segmenter:basic``
   * - 39
     - 16
     - ``chb_credit_report.sv``, urgent flag of the picked destination set instead of
       cleared (earlier in ``chb_req_credit.sv``)
     - killed by ``ctrl:urgent_order``, a new run (below)
   * - 40
     - 22
     - ``chb_voq_admit.sv``, private total of a class decreased by an admitted cell
     - killed by ``voq_mgr:random``
   * - 41
     - 24
     - ``chb_egress_release.sv``, non-zero test of the release step inverted (earlier in
       ``chb_egress_credit.sv``)
     - killed by ``ctrl:loop``
   * - 42
     - 33
     - ``chb_spray_thresh.sv``, class total decreased by the bytes added
     - killed by ``spray:single_flow``

The outcomes of rows 37, 38 and 40 to 42 come from ``mutants.py run --ids
37,38,39,40,41,42`` on the RTL of this landing, before the run ``ctrl:urgent_order`` was
added. That run changes no other run of its folder. Row 39 survived there and was run
alone afterwards.

No fault has been rewritten. Rows 9, 14 and 17 followed their lines with the same text
when parts of ``chb_egress_credit`` moved into ``chb_egress_reserve.sv`` and
``chb_egress_apply.sv``. Row 18 kept its fault and line, but its test folder was changed
from ``dv/unit/ctrl`` to ``dv/unit/ecs_water`` while it was listed as a survivor of
``dv/unit/ctrl``. ``mutants.py run --ids 18,39`` on this landing killed it in
``ecs_water:directed`` and row 39 in ``ctrl:urgent_order``.

Row 39 survived every run of ``dv/unit/ctrl``, because no run timed urgent messages.
With the fault the picked destination stays flagged until the engine reads it, so the
unit pends it again in the cycle after the engine's urgent queue lets it go. The new
entry waits out the destination's spacing at the head of the queue and holds back the
urgent destinations behind it. The run ``ctrl:urgent_order`` puts one packet into an idle
VOQ of each quiet adapter for one destination and, 1 to 8 cycles later, one for the
other, 16 times and in both orders, with the spacing at its reset value (352 cycles).
Each urgent report must leave on a link within ``hold`` + 100 cycles of its packet's
arrival, which covers the hold, the build of the other destination, its own build and
the testbench's random link acceptance. Over 60 seeds the product's worst was 57 cycles
in Verilator, and over 7 seeds 61 cycles in the event-driven simulator. With row 39
planted a report left 383 cycles after its arrival.

Refresh and credit sync are off in that run. With them on and gaps of up to 40 cycles,
6 of 40 seeds showed waits of 184 to 211 cycles in the product. A normal build took an
urgent destination's messages, its urgent entry stayed queued, and in its spacing it
held back the next urgent destination until a refresh let a normal build serve that one.
The loop budget of ``doc/credit.rst`` counts one spacing of such a wait, so this is
within the specification.

Row 3 (``chb_ctrl_tx.sv``, a message slot past the count filled) survived its test
folder at first, because the credit loop test did not check the control cell layout.
The test now checks, for every control cell, 1 to 14 messages, zero unused slots and
zero payload bytes 224 to 235, and the new run ``ctrl:cell_format`` gathers cells of
several message counts. The row is killed by ``ctrl:loop`` and by ``ctrl:cell_format``
alone.

Earlier survivors were settled as follows, each run alone with ``mutants.py run --ids
N`` after the change:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - row
     - fault
     - outcome
   * - 11
     - ``chb_reasm_writer.sv``, the link pick's round-robin pointer set to the grant less
       one
     - killed by ``reasm:basic``. Every reassembler run now checks that a cell offered on
       a link is taken before the writer takes one from every other link, and
       ``reasm:two_links`` offers cells back to back on two neighbouring links, where the
       fault starves one of them.
   * - 17
     - ``chb_egress_apply.sv``, reset value of ``m2_bad`` set
     - waived in ``dv/mutants/waived``. The register is loaded at every clock out of
       reset, and its only reader is qualified by ``m2_valid``, which resets low and is
       loaded in the same clock.
   * - 18
     - ``chb_ctrl_grant_sched.sv``, the strict class search never finds a class
     - killed by ``ecs_water:directed``, in the folder the row now names. An earlier
       kill by ``ctrl:strict`` was recorded while the row named ``dv/unit/ctrl``.
   * - 19
     - ``chb_voq_mgr.sv``, reset value of ``upd_enq_q`` set
     - waived, for the same reason as row 17 (its reader is qualified by
       ``upd_valid_q``)
   * - 20
     - ``chb_voq_mgr.sv``, default of ``link_wr`` set
     - shown equivalent. Every path of the block below the default assigns ``link_wr``.
   * - 31
     - ``chb_seg_crc.sv``, the payload bound of the CRC chunk loosened by one bit
     - shown equivalent. The extra bit is the one past the payload in the last chunk, and
       every column of the last chunk's CRC matrix past the payload is zero, so the bit
       never reaches the CRC. ``mutants.py run --ids 31`` passed in 76 s on a loaded
       machine. A copy with the bound tightened by one bit instead, which drops a payload
       bit from the CRC, is not shown equivalent by the same check.
   * - 36
     - ``chb_ctrl_resync.sv``, reset value of the adoption event set
     - killed by ``resync:basic``. The resync testbench counted serves but not adoption
       events. It now counts every egress adoption its model takes and requires exactly
       one adoption event for each, and none without one.

A row listed in ``dv/mutants/equivalent`` is not simulated. ``make mutants`` instead
checks the planted copy against the product, the row's module alone in the full build,
through the equivalence hook in ``tools/`` (``tools/README.rst`` gives its steps). The
copy's module is synthesized and its netlist proved equal to the product's module, with
the RAM wrappers as black boxes compared at their pins and a wall-clock budget of 20
minutes, and the row fails unless the check ends with a proof. Where the hook is absent,
the rows are read at the proof sizes by Yosys, matched by name and proved equal by
induction (``equiv_simple``, ``equiv_induct``), which showed rows 20 and 31 before and
keeps registers apart by their reset values. Rows 17 and 19, which differ only in a reset
value, stay waived with their reasons.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - row
     - module
     - equivalence through the hook, ``mutants.py run --ids 20,31,32`` on an earlier
       landing
   * - 20
     - ``chb_voq_mgr``
     - shown equivalent in 204 s
   * - 31
     - ``chb_seg_crc``
     - shown equivalent in 61 s
   * - 32
     - ``chb_seg_parse``
     - shown equivalent in 50 s on its present line, in ``mutants.py run --ids
       7,21,25,32``, which killed rows 7, 21 and 25 in ``reset``, ``multicast`` and
       ``multicast``

Row 32 (``chb_seg_parse.sv``, the stop flag of the parse loop inverted) survives the
segmenter tests. The flag is set where a multicast start waits for its destination. That
branch changes no state and leaves the piece index where it is, so without the flag the
later passes of the loop look at the same piece and wait again. Where the start is taken
ahead of its destination instead, it is the last piece of its beat, so the flag the
mutant sets there stops no later piece. The runs of rows 20 and 31 were made at a load
average of 40 to 65.

The split of ``chb_egress_credit`` moved row 9 (the reset branch of the reservation
counters) into ``chb_egress_reserve.sv``, where it is kept with the same text and test,
and ``mutants.py run --ids 9`` killed it there in ``ctrl:sparse``.

Run of the whole table
~~~~~~~~~~~~~~~~~~~~~~

The whole table of 36 rows ran in one ``make mutants MUTANT_JOBS=3`` on a clean clone of
the merged RTL, on a machine shared with other runs, in about 20 minutes. It killed 31
rows, showed 3 equivalent through the equivalence hook and skipped the 2 waived rows,
with none surviving:

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - row
     - file
     - outcome, build and run seconds
   * - 1
     - ``chb_req_credit.sv``
     - killed by loop, build 88 s, runs 0 s
   * - 2
     - ``chb_reasm_writer.sv``
     - killed by basic, build 513 s, runs 6 s
   * - 3
     - ``chb_ctrl_tx.sv``
     - killed by loop, build 90 s, runs 0 s
   * - 5
     - ``chb_seg_request.sv``
     - killed by admission, build 448 s, runs 3 s
   * - 6
     - ``chb_egress_credit.sv``
     - killed by loop, build 78 s, runs 0 s
   * - 7
     - ``chb_seg_parse.sv``
     - killed by reset, build 431 s, runs 4 s
   * - 8
     - ``chb_ctrl_grant_sched.sv``
     - killed by sparse, build 58 s, runs 8 s
   * - 9
     - ``chb_egress_reserve.sv``
     - killed by sparse, build 52 s, runs 8 s
   * - 10
     - ``chb_reasm_writer.sv``
     - killed by basic, build 185 s, runs 1 s
   * - 11
     - ``chb_reasm_writer.sv``
     - killed by basic, build 172 s, runs 1 s
   * - 12
     - ``chb_link_rx.sv``
     - killed by basic, build 52 s, runs 2 s
   * - 13
     - ``chb_segmenter.sv``
     - killed by basic, build 148 s, runs 0 s
   * - 14
     - ``chb_egress_apply.sv``
     - killed by loop, build 28 s, runs 0 s
   * - 15
     - ``chb_ctrl_tx.sv``
     - killed by loop, build 28 s, runs 0 s
   * - 17
     - ``chb_egress_apply.sv``
     - waived, not run
   * - 18
     - ``chb_ctrl_grant_sched.sv``
     - killed by directed, build 16 s, runs 0 s
   * - 19
     - ``chb_voq_mgr.sv``
     - waived, not run
   * - 20
     - ``chb_voq_mgr.sv``
     - equivalent to the product (chb_voq_mgr), 83 s
   * - 21
     - ``chb_seg_parse.sv``
     - killed by multicast, build 133 s, runs 4 s
   * - 23
     - ``chb_reasm_reader.sv``
     - killed by basic, build 149 s, runs 1 s
   * - 25
     - ``chb_seg_parse.sv``
     - killed by multicast, build 129 s, runs 4 s
   * - 26
     - ``chb_reasm_reader.sv``
     - killed by basic, build 144 s, runs 1 s
   * - 28
     - ``chb_egress_credit.sv``
     - killed by loop, build 26 s, runs 0 s
   * - 29
     - ``chb_reasm_writer.sv``
     - killed by basic, build 130 s, runs 1 s
   * - 30
     - ``chb_link_rx.sv``
     - killed by basic, build 31 s, runs 0 s
   * - 31
     - ``chb_seg_crc.sv``
     - equivalent to the product (chb_seg_crc), 15 s
   * - 32
     - ``chb_seg_parse.sv``
     - equivalent to the product (chb_seg_parse), 147 s
   * - 34
     - ``chb_reseq_table.sv``
     - killed by random, build 20 s, runs 0 s
   * - 35
     - ``chb_spray.sv``
     - killed by full_load, build 51 s, runs 17 s
   * - 36
     - ``chb_ctrl_resync.sv``
     - killed by basic, build 14 s, runs 0 s
   * - 37
     - ``chb_voq_admit.sv``
     - killed by random, build 84 s, runs 0 s
   * - 38
     - ``chb_seg_alloc.sv``
     - killed by basic, build 122 s, runs 0 s
   * - 39
     - ``chb_credit_report.sv``
     - killed by urgent_order, build 26 s, runs 5 s
   * - 40
     - ``chb_voq_admit.sv``
     - killed by random, build 75 s, runs 0 s
   * - 41
     - ``chb_egress_release.sv``
     - killed by loop, build 22 s, runs 2 s
   * - 42
     - ``chb_spray_thresh.sv``
     - killed by single_flow, build 58 s, runs 1 s

CI run
------

``.ci/run`` runs lint, elaboration, ``make test``, ``make coverage`` and ``make
mutants`` in turn, with ``make -j2 formal`` beside them from the start. It must finish
on a clean clone within 90 minutes on 2 cores, which is about 25 minutes on 8.

``dv/run_tests.sh`` writes every Verilator build and every run of ``make test`` as a
job of one makefile (``jobs.mk`` in the test folder) and runs it with ``make -j JOBS``.
A Verilator run waits only for the build of its own model. The event-driven runs need no
build, so they come first in the list and take the cores that used to stand idle while
the system model built, which took about 10 minutes of the 24 on 8 cores. Folders keep
their order, so the system runs start first within each simulator. A build counts as
one job although it compiles with two threads.

Unit models are compiled with ``OPT_FAST=-O1`` and ``-O0`` elsewhere, as the system
model already was, unless the folder's ``verilator.flags`` sets other values. Compiling
the C++ takes most of a unit build, and the unit runs are short. In two runs of ``make
test`` on the same loaded machine, the ``ecs_water`` model took 47 s of CPU to build at
Verilator's default and 36 s with these values, and each of its runs took under a second
of CPU either way. The other folders were not measured.

At most ``SYSTEM_SIM_JOBS`` (3) system runs of the event-driven simulator run at once,
because each takes 3 to 4 GB and the event-driven runs now start together.

``credit-prove`` is given 120 s instead of the 600 s of the other proof tasks, because
its induction query has not finished in any limit tried (``doc/formal.rst``). That
saves about 480 s of CPU in every run.

The CI script ran on a clean clone pinned to 2 cores (``taskset -c 0,1``) while the
other six cores ran system runs and a mutation run, and took 5,271 s (88 minutes):
lint 218 s, elaboration 41 s, ``make test`` 3,153 s (5,923 s of CPU for its builds
and runs), coverage 11 s and mutants 1,847 s, with the proofs beside them.
