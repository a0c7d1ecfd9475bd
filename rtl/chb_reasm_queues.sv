// Packet queues: linked lists of descriptor blocks, two enqueues and two dequeues a cycle.
module chb_reasm_queues
  import chb_pkg::*;
  import chb_reasm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // ENQUEUE
  output logic enq_room_o,
  input logic [1:0] enq_push_i,
  input pkt_desc_t [1:0] enq_i,
  output logic [1:0] pkt_enq_valid_o,
  output logic [1:0][QueueW-1:0] pkt_enq_queue_o,
  output logic [NumQueues-1:0][PktLanesW-1:0] pkt_lanes_max_o,

  // DEQUEUE
  input logic [1:0] deq_offer_i,
  input logic [1:0][QueueW-1:0] deq_queue_i,
  output logic [1:0] deq_take_o,
  output logic [1:0] desc_valid_o,
  output pkt_desc_t [1:0] desc_o
);
  `include "chb_assert.svh"

  localparam int unsigned LastSlot = BlockSlots - 1;
  localparam int unsigned BlockCountW = $clog2(NumBlocks + 1);

  typedef logic [BlockW-1:0] block_t;

  typedef struct packed {
    block_t block;
    logic [SlotW-1:0] slot;
  } pos_t;

  // QUEUE STATE
  // Every queue owns its tail block and, once allocated, a spare already linked behind it.
  block_t [NumQueues-1:0] head_block_q, head_block_d;
  logic [NumQueues-1:0][SlotW-1:0] head_slot_q, head_slot_d;
  block_t [NumQueues-1:0] head_next_q, head_next_d;
  logic [NumQueues-1:0] head_next_valid_q, head_next_valid_d;
  block_t [NumQueues-1:0] tail_block_q, tail_block_d;
  logic [NumQueues-1:0][SlotW-1:0] tail_slot_q, tail_slot_d;
  block_t [NumQueues-1:0] tail_next_q, tail_next_d;
  logic [NumQueues-1:0] tail_next_valid_q, tail_next_valid_d;

  // ENQUEUE LANES
  logic [1:0] enq_offer;
  pkt_desc_t [1:0] enq;
  logic [1:0] enq_can;
  logic [1:0] enq_take;
  logic [2:0] enq_count;
  logic [1:0][QueueW-1:0] enq_queue;
  pos_t [1:0] enq_pos;
  logic enq_same;

  // DEQUEUE LANES
  logic [1:0] deq_can;
  pos_t [1:0] deq_pos;
  logic deq_same;
  logic [1:0] crossing;
  logic [1:0] link_rd_en;
  block_t [1:0] link_rd_addr;
  block_t [1:0] link_rdata;
  logic [1:0] pend_q;
  logic [1:0][QueueW-1:0] pend_queue_q;
  logic [1:0][SlotW-1:0] rd_slot_q;
  logic [1:0] desc_valid_q;

  // BLOCK RECYCLING
  logic [1:0] retire_room;
  logic [1:0] retire_valid;
  block_t [1:0] retire_block;
  logic [1:0] retire_valid_q;
  block_t [1:0] retire_block_q;
  logic [1:0] retire_accept;
  logic [1:0] retire_pop;
  logic [1:0][2:0] retire_count;
  logic [1:0] retire_head_valid;
  block_t [1:0] retire_head;
  logic retire_rr_q;
  logic blk_valid;
  block_t blk_id;
  logic blk_pop;
  logic [BlockCountW-1:0] blk_count;
  logic spare_found;
  logic [QueueW-1:0] spare_queue;

  // SLOT RAMS
  logic [BlockSlots-1:0] slot_we;
  block_t [BlockSlots-1:0] slot_waddr;
  pkt_desc_t [BlockSlots-1:0] slot_wdata;
  logic [BlockSlots-1:0] slot_re;
  block_t [BlockSlots-1:0] slot_raddr;
  pkt_desc_t [BlockSlots-1:0] slot_rdata;

  // ENQUEUE BUFFER
  // Packets from rebuild wait here, so the queue state is never in the path of rebuild's handshake.
  assign enq_room_o = (enq_count <= 3'd2);

  chb_reasm_fifo2 #(
    .T    (pkt_desc_t),
    .Depth(4)
  ) u_enq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (enq_push_i),
    .push_data_i(enq_i),
    .out_valid_o(enq_offer),
    .out_data_o (enq),
    .pop_i      (enq_take),
    .count_o    (enq_count)
  );

  assign enq_take[0] = enq_offer[0] && enq_can[0];
  assign enq_take[1] = enq_take[0] && enq_offer[1] && enq_can[1];

  // ENQUEUE POSITIONS
  // Two different queues whose tails sit at the same slot would share a RAM write port, so lane 1
  // waits.
  always_comb begin
    logic [QueueW-1:0] q0;
    logic [QueueW-1:0] q1;
    logic wrap0;
    logic wrap1;
    enq_queue[0] = {enq[0].meta.port, enq[0].meta.cls[ClassW-1:0]};
    enq_queue[1] = {enq[1].meta.port, enq[1].meta.cls[ClassW-1:0]};
    q0 = enq_queue[0];
    q1 = enq_queue[1];
    enq_same = (q0 == q1);
    enq_pos[0] = '{block: tail_block_q[q0], slot: tail_slot_q[q0]};
    wrap0 = (tail_slot_q[q0] == SlotW'(LastSlot));
    enq_can[0] = !wrap0 || tail_next_valid_q[q0];
    if (enq_same) begin
      enq_pos[1] = wrap0 ? '{block: tail_next_q[q0], slot: '0} :
                           '{block: tail_block_q[q0], slot: tail_slot_q[q0] + 1'b1};
      wrap1 = !wrap0 && (tail_slot_q[q0] == SlotW'(LastSlot - 1));
      enq_can[1] = !wrap1 || tail_next_valid_q[q0];
    end else begin
      enq_pos[1] = '{block: tail_block_q[q1], slot: tail_slot_q[q1]};
      wrap1 = (tail_slot_q[q1] == SlotW'(LastSlot));
      enq_can[1] = (!wrap1 || tail_next_valid_q[q1]) && (enq_pos[1].slot != enq_pos[0].slot);
    end
  end

  // DEQUEUE POSITIONS
  always_comb begin
    logic [QueueW-1:0] r0;
    logic [QueueW-1:0] r1;
    r0 = deq_queue_i[0];
    r1 = deq_queue_i[1];
    deq_same = deq_offer_i[0] && (r0 == r1);
    deq_pos[0] = '{block: head_block_q[r0], slot: head_slot_q[r0]};
    crossing[0] = (head_slot_q[r0] == SlotW'(LastSlot));
    deq_can[0] = !crossing[0] || (head_next_valid_q[r0] && retire_room[0]);
    if (deq_same) begin
      deq_pos[1] = crossing[0] ? '{block: head_next_q[r0], slot: '0} :
                              '{block: head_block_q[r0], slot: head_slot_q[r0] + 1'b1};
      crossing[1] = !crossing[0] && (head_slot_q[r0] == SlotW'(LastSlot - 1));
      deq_can[1] = !crossing[1] || (head_next_valid_q[r0] && retire_room[1]);
    end else begin
      deq_pos[1] = '{block: head_block_q[r1], slot: head_slot_q[r1]};
      crossing[1] = (head_slot_q[r1] == SlotW'(LastSlot));
      deq_can[1] = (!crossing[1] || (head_next_valid_q[r1] && retire_room[1])) &&
                     !(deq_offer_i[0] && deq_pos[1].slot == deq_pos[0].slot);
    end
  end

  assign deq_take_o[0] = deq_offer_i[0] && deq_can[0];
  assign deq_take_o[1] = deq_take_o[0] && deq_offer_i[1] && deq_can[1];

  // SPARE BLOCKS
  always_comb begin
    spare_found = 1'b0;
    spare_queue = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (!tail_next_valid_q[q]) begin
        spare_found = 1'b1;
        spare_queue = QueueW'(q);
      end
    end
  end

  assign blk_pop = spare_found && blk_valid;

  // LANE EFFECTS
  // A crossing lane retires the block it reads and looks up the link of the block after it. When
  // both lanes name one queue only one of them can cross, so both read the same registered state.
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      retire_valid[l] = deq_take_o[l] && crossing[l];
      retire_block[l] = deq_pos[l].block;
      link_rd_en[l] = deq_take_o[l] && crossing[l];
      link_rd_addr[l] = head_next_q[deq_queue_i[l]];
    end
  end

  // NEXT STATE
  // Every queue updates from its registered state and the lanes that name it, so no lane waits on
  // another. Enqueues touch only tail state.
  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      logic [1:0] deq_hits;
      logic [1:0] enq_hits;
      logic [SlotW:0] head_sum;
      logic [SlotW:0] tail_sum;
      deq_hits[0] = deq_take_o[0] && (deq_queue_i[0] == QueueW'(q));
      deq_hits[1] = deq_take_o[1] && (deq_queue_i[1] == QueueW'(q));
      enq_hits[0] = enq_take[0] && (enq_queue[0] == QueueW'(q));
      enq_hits[1] = enq_take[1] && (enq_queue[1] == QueueW'(q));
      head_sum = {1'b0, head_slot_q[q]} + (SlotW + 1)'(deq_hits[0]) + (SlotW + 1)'(deq_hits[1]);
      tail_sum = {1'b0, tail_slot_q[q]} + (SlotW + 1)'(enq_hits[0]) + (SlotW + 1)'(enq_hits[1]);

      head_slot_d[q] = head_sum[SlotW-1:0];
      head_block_d[q] = head_sum[SlotW] ? head_next_q[q] : head_block_q[q];
      head_next_d[q] = head_next_q[q];
      head_next_valid_d[q] = head_next_valid_q[q] && !head_sum[SlotW];
      tail_slot_d[q] = tail_sum[SlotW-1:0];
      tail_block_d[q] = tail_sum[SlotW] ? tail_next_q[q] : tail_block_q[q];
      tail_next_d[q] = tail_next_q[q];
      tail_next_valid_d[q] = tail_next_valid_q[q] && !tail_sum[SlotW];

      // The block after a new head comes from its link once the tail has left the block, from the
      // spare while the tail is still there, or else from the spare allocation below.
      for (int l = 0; l < 2; l++) begin
        if (pend_q[l] && pend_queue_q[l] == QueueW'(q)) begin
          if (head_block_q[q] != tail_block_q[q]) begin
            head_next_d[q] = link_rdata[l];
            head_next_valid_d[q] = 1'b1;
          end else if (tail_next_valid_q[q]) begin
            head_next_d[q] = tail_next_q[q];
            head_next_valid_d[q] = 1'b1;
          end
        end
      end

      if (blk_pop && spare_queue == QueueW'(q)) begin
        tail_next_d[q] = blk_id;
        tail_next_valid_d[q] = 1'b1;
        if (head_block_q[q] == tail_block_q[q]) begin
          head_next_d[q] = blk_id;
          head_next_valid_d[q] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // The first block of queue q is block q and its spare is NumQueues + q, with no link written.
      for (int q = 0; q < NumQueues; q++) begin
        head_block_q[q] <= BlockW'(q);
        head_next_q[q] <= BlockW'(NumQueues + q);
        tail_block_q[q] <= BlockW'(q);
        tail_next_q[q] <= BlockW'(NumQueues + q);
      end
      head_slot_q <= '0;
      head_next_valid_q <= '1;
      tail_slot_q <= '0;
      tail_next_valid_q <= '1;
      pend_q <= '0;
      pend_queue_q <= '0;
      retire_valid_q <= '0;
      retire_block_q <= '0;
      rd_slot_q <= '0;
      desc_valid_q <= '0;
      pkt_enq_valid_o <= '0;
      pkt_enq_queue_o <= '0;
      retire_rr_q <= 1'b0;
    end else begin
      head_block_q <= head_block_d;
      head_slot_q <= head_slot_d;
      head_next_q <= head_next_d;
      head_next_valid_q <= head_next_valid_d;
      tail_block_q <= tail_block_d;
      tail_slot_q <= tail_slot_d;
      tail_next_q <= tail_next_d;
      tail_next_valid_q <= tail_next_valid_d;
      pend_q <= link_rd_en;
      pend_queue_q <= deq_queue_i;
      retire_valid_q <= retire_valid;
      retire_block_q <= retire_block;
      rd_slot_q <= {deq_pos[1].slot, deq_pos[0].slot};
      desc_valid_q <= deq_take_o;
      pkt_enq_valid_o <= enq_take;
      pkt_enq_queue_o <= enq_queue;
      if (|retire_pop) retire_rr_q <= !retire_rr_q;
    end
  end

  // LENGTH BOUNDS
  // The longest packet queued since the queue was last empty, in lanes. It covers every
  // packet the scheduler may still request, so the scheduler can bound the work ahead of
  // a request before the packet's length reaches it.
  logic [NumQueues-1:0][PktLanesW-1:0] lanes_max_q;
  logic [1:0][PktLanesW-1:0] enq_lanes;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      enq_lanes[l] = PktLanesW'(((LenW + 1)'(enq[l].meta.len) + (LenW + 1)'(LaneBytes - 1))
          >> $clog2(LaneBytes));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_max_q <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        logic [PktLanesW-1:0] bound;
        logic empty;
        empty = (head_block_q[q] == tail_block_q[q]) && (head_slot_q[q] == tail_slot_q[q]);
        bound = empty ? '0 : lanes_max_q[q];
        for (int l = 0; l < 2; l++) begin
          if (enq_take[l] && enq_queue[l] == QueueW'(q) && enq_lanes[l] > bound) begin
            bound = enq_lanes[l];
          end
        end
        lanes_max_q[q] <= bound;
      end
    end
  end

  assign pkt_lanes_max_o = lanes_max_q;

  // SLOT RAMS
  always_comb begin
    slot_we = '0;
    slot_waddr = '0;
    slot_wdata = '0;
    slot_re = '0;
    slot_raddr = '0;
    for (int l = 0; l < 2; l++) begin
      if (enq_take[l]) begin
        slot_we[enq_pos[l].slot] = 1'b1;
        slot_waddr[enq_pos[l].slot] = enq_pos[l].block;
        slot_wdata[enq_pos[l].slot] = enq[l];
      end
      if (deq_take_o[l]) begin
        slot_re[deq_pos[l].slot] = 1'b1;
        slot_raddr[deq_pos[l].slot] = deq_pos[l].block;
      end
    end
  end

  for (genvar s = 0; s < BlockSlots; s++) begin : g_slot
    chb_ram_1r1w #(
      .Words(NumBlocks),
      .Width($bits(pkt_desc_t))
    ) u_slot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (slot_re[s]),
      .rd_addr_i(slot_raddr[s]),
      .rd_data_o(slot_rdata[s]),
      .wr_en_i  (slot_we[s]),
      .wr_addr_i(slot_waddr[s]),
      .wr_data_i(slot_wdata[s])
    );
  end

  assign desc_valid_o = desc_valid_q;
  assign desc_o[0] = slot_rdata[rd_slot_q[0]];
  assign desc_o[1] = slot_rdata[rd_slot_q[1]];

  // BLOCK LINKS
  // One copy per dequeue lane, both written by the spare allocation.
  for (genvar l = 0; l < 2; l++) begin : g_link
    chb_ram_1r1w #(
      .Words(NumBlocks),
      .Width(BlockW)
    ) u_link (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (link_rd_en[l]),
      .rd_addr_i(link_rd_addr[l]),
      .rd_data_o(link_rdata[l]),
      .wr_en_i  (blk_pop),
      .wr_addr_i(tail_block_q[spare_queue]),
      .wr_data_i(blk_id)
    );

    // A retired block enters its FIFO one cycle after the crossing, so the room check leaves a
    // place for the one in flight.
    assign retire_room[l] = (retire_count[l] + 3'(retire_valid_q[l]) < 3'd4);

    chb_fifo #(
      .T    (block_t),
      .Depth(4)
    ) u_retire (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (retire_valid_q[l]),
      .in_ready_o (retire_accept[l]),
      .in_data_i  (retire_block_q[l]),
      .out_valid_o(retire_head_valid[l]),
      .out_ready_i(retire_pop[l]),
      .out_data_o (retire_head[l]),
      .count_o    (retire_count[l])
    );
  end

  // BLOCK FREE LIST
  logic retire_push;
  block_t retire_id;

  assign retire_pop[0] = retire_head_valid[0] && (!retire_rr_q || !retire_head_valid[1]);
  assign retire_pop[1] = retire_head_valid[1] && !retire_pop[0];
  assign retire_push = |retire_pop;
  assign retire_id = retire_pop[0] ? retire_head[0] : retire_head[1];

  chb_reasm_free_list #(
    .Entries (NumBlocks),
    .Reserved(2 * NumQueues)
  ) u_blocks (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .head_valid_o(blk_valid),
    .head_id_o   (blk_id),
    .pop_i       (blk_pop),
    .push_i      (retire_push),
    .push_id_i   (retire_id),
    .count_o     (blk_count)
  );

  function automatic logic at_tail(input pos_t pos, input logic [QueueW-1:0] q);
    return (pos.block == tail_block_q[q]) && (pos.slot == tail_slot_q[q]);
  endfunction

  // The block count covers every packet the buffer can hold plus three blocks a queue.
  `CHB_ASSERT(a_blocks_left, spare_found |-> blk_count != '0)
  `CHB_ASSERT(a_enq_room, 32'(enq_count) + 32'(enq_push_i[0]) + 32'(enq_push_i[1]) <= 4)
  `CHB_ASSERT(a_deq_order, deq_take_o[1] |-> deq_take_o[0])
  `CHB_ASSERT(a_deq_not_empty0, deq_take_o[0] |-> !at_tail(deq_pos[0], deq_queue_i[0]))
  `CHB_ASSERT(a_deq_not_empty1, deq_take_o[1] |-> !at_tail(deq_pos[1], deq_queue_i[1]))
  `CHB_ASSERT(a_retire_count, retire_count[0] <= 3'd4 && retire_count[1] <= 3'd4)
  `CHB_ASSERT(a_retire_fits, (retire_valid_q & ~retire_accept) == '0)
  `CHB_ASSERT(a_one_write_per_slot_ram, &enq_take |-> enq_pos[0].slot != enq_pos[1].slot)
  `CHB_ASSERT(a_one_read_per_slot_ram, &deq_take_o |-> deq_pos[0].slot != deq_pos[1].slot)
  `CHB_ASSERT(a_cross_has_next,
              (deq_take_o[0] && crossing[0]) |-> head_next_valid_q[deq_queue_i[0]])
  // The spare is always in place before the head reaches the tail's block, because the
  // block count never lets the free list run dry.
  `CHB_ASSERT(a_spare_before_head,
              !(blk_pop && head_block_q[spare_queue] == tail_block_q[spare_queue] &&
                !head_next_valid_q[spare_queue]))
  `CHB_COVER(c_enq_conflict, &enq_offer && !enq_same && !enq_can[1])
  `CHB_COVER(c_deq_conflict, &deq_offer_i && !deq_same && !deq_can[1])
  `CHB_COVER(c_deq_pair_crosses, &deq_take_o && deq_same && (crossing[0] || crossing[1]))
  `CHB_COVER(c_enq_pair_wraps,
             &enq_take && enq_same && tail_slot_q[enq_queue[0]] >= SlotW'(LastSlot - 1))

endmodule
