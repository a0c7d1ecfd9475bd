Resequencer
===========

The resequencer (``chb_reseq``) puts the data cells of each context back in sequence
order. A context is a source adapter and class, ``{src, cls}``, so there are
``NumContexts`` of them. This note describes the in-order form that is built now. It
releases a cell only when it is the next one its context expects and drops every other
cell. The hashed table, loss inference and the gap timeout of the full design are not
built yet. The ports are already those of the full design.

Context state
-------------

Every context holds its next expected sequence and the highest in-window sequence
seen. The state sits in a ``chb_ram_1r1w`` of ``NumContexts`` words, read when an
arrival is taken and written one cycle later. The last write is held for one cycle and
replaces the RAM data when the next arrival has the same context, so back-to-back
arrivals of one context go at one per cycle. The state word is a packed struct, so the
stored-cell count, the plane evidence bits and the gap timer of the full design widen
it without changing the pipeline.

After reset an init walk writes every context with next expected 0 and highest seen
``2^14 - 1``, which takes ``NumContexts`` cycles. Until pair resync is built every
context starts synchronized in this way.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - port
     - type
     - use
   * - ``arr_valid_i``, ``arr_ready_o``, ``arr_i``
     - ``rsq_arrival_t``
     - one cell from the reassembler, valid/ready
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - ``rsq_out_t``
     - release or drop of a cell handle, valid/ready
   * - ``done_valid_o``, ``done_o``
     - ``seq_done_t``
     - one pulse per released sequence number, valid only
   * - ``init_done_o``
     - bit
     - high once the init walk has finished
   * - ``ev_o``
     - ``rsq_ev_t``
     - counter increments
   * - ``cfg_i``, ``rx_live_i``
     -
     - not used in this form

Classification
--------------

An arrival with sequence ``seq`` for a context whose next expected is ``next`` is
classified by ``d = (seq - next) mod 2^14`` with ``W = SeqWindow`` (4,096).

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - distance
     - output
     - effect
   * - ``d = 0``
     - ``RsqRelease {ctx, handle}``, and ``done_o`` with ``skipped`` 0 and the arrival's
       ``credit_cum``
     - next expected advances by one
   * - ``0 < d < W``
     - ``RsqDrop {ctx, handle}``
     - counted in ``ahead_drop``
   * - ``W <= d < 2^14 - W``
     - ``RsqDrop {ctx, handle}``
     - counted in ``out_of_window``
   * - ``d >= 2^14 - W``
     - ``RsqDrop {ctx, handle}``
     - counted in ``late``

The highest seen moves to ``seq`` when ``d < W`` and ``seq`` is above it, so it always
lies between ``next - 1`` and ``next + W - 1``. Nothing at the ports reads it yet.

Every arrival gives exactly one ``out_o`` item, in arrival order. Arrivals are handled
in order per context as well, so an arrival is classified against the state left by the
arrival before it, whatever the context.

Counters
--------

``ev_o`` pulses once per dropped cell, in the field of its class.

* ``late`` counts every cell behind the window. In this form no sequence is ever
  skipped, so such a cell is either a copy of a released cell or a cell from before the
  context last started. The two cannot be told apart here, so ``duplicate`` stays 0 and
  both are counted as late. In the full design ``duplicate`` counts a cell whose key is
  already stored.
* ``out_of_window`` counts cells too far ahead or behind.
* ``ahead_drop`` counts cells inside the window but ahead of next expected. The full
  design stores them instead, and the field then stays 0.
* ``unsynced``, ``stash_full`` and ``gap_skip`` stay 0 in this form.

Timing
------

An arrival taken in cycle ``t`` has its ``done_o`` pulse and its ``ev_o`` pulse in
cycle ``t + 2``. Its ``out_o`` item is offered from cycle ``t + 2``, and exactly then
when ``out_ready_i`` has been high. Items wait in a four-entry output FIFO.
``arr_ready_o`` is taken from registers only. It is low during reset and init, and
while the FIFO and the cell in the classify stage could fill the FIFO. With
``out_ready_i`` held high the resequencer takes one arrival every cycle.

Verification
------------

The unit testbench (``dv/unit/reseq``) runs the proof build (eight contexts). A
reference model keeps its own next expected per context, classifies every arrival and
predicts each output item, release notice and counter pulse with its cycle. The driver
aims each arrival at one class, with the edges of each range (``d`` of 1, ``W - 1``,
``W``, ``2^14 - W - 1`` and ``2^14 - W``) taken often.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - run
     - stimulus
   * - ``basic``
     - in-order cells every cycle, output never stalled, latency checked exactly
   * - ``mixed``, ``mixed_seed7``
     - every class, random contexts, random ``out_ready_i``
   * - ``b2b``
     - nine arrivals in ten on the context of the one before, stall bursts
   * - ``wrap``
     - two contexts taken through the 14-bit wrap with late and ahead cells around it
   * - ``reset``
     - four resets in mid-traffic, an arrival waiting through each init walk and taken
       in its first cycle
