// Packet fetch: dequeues the requested packets and walks their pieces.
module chb_reasm_fetch
  import chb_pkg::*;
  import chb_reasm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,

  // EGRESS REQUESTS
  input logic [1:0] pkt_req_valid_i,
  input logic [1:0][QueueW-1:0] pkt_req_queue_i,
  output logic pkt_req_ready_o,

  // QUEUES
  output logic [1:0] deq_offer_o,
  output logic [1:0][QueueW-1:0] deq_queue_o,
  input logic [1:0] deq_take_i,
  input logic [1:0] desc_valid_i,
  input pkt_desc_t [1:0] desc_i,

  // PIECE LINKS
  output logic link_rd_en_o,
  output granule_t link_rd_addr_o,
  input piece_t link_rdata_i,

  // PIECES TO READ, IN STREAM ORDER
  input logic piece_room_i,
  output logic [1:0] piece_push_o,
  output piece_op_t [1:0] piece_o
);
  `include "chb_assert.svh"

  localparam int unsigned ReqDepth = 8;
  localparam int unsigned PktDepth = 8;

  // REQUESTS
  logic [1:0] req_push;
  logic [1:0] req_valid;
  logic [1:0][QueueW-1:0] req_queue;
  logic [$clog2(ReqDepth):0] req_count;

  assign pkt_req_ready_o = enable_i && (32'(req_count) + 2 <= ReqDepth);
  assign req_push = pkt_req_valid_i & {2{pkt_req_ready_o}};

  chb_reasm_fifo2 #(
    .T    (logic [QueueW-1:0]),
    .Depth(ReqDepth)
  ) u_requests (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (req_push),
    .push_data_i(pkt_req_queue_i),
    .out_valid_o(req_valid),
    .out_data_o (req_queue),
    .pop_i      (deq_take_i),
    .count_o    (req_count)
  );

  // DEQUEUE
  logic [$clog2(PktDepth):0] pkt_count;
  logic pkt_room;

  assign pkt_room = (32'(pkt_count) + 32'(desc_valid_i[0]) + 32'(desc_valid_i[1]) + 2 <= PktDepth);
  assign deq_offer_o = req_valid & {2{pkt_room}};
  assign deq_queue_o = req_queue;

  // PACKETS IN REQUEST ORDER
  logic [1:0] pkt_valid;
  pkt_desc_t [1:0] pkt;
  logic [1:0] pkt_pop;

  chb_reasm_fifo2 #(
    .T    (pkt_desc_t),
    .Depth(PktDepth)
  ) u_packets (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (desc_valid_i),
    .push_data_i(desc_i),
    .out_valid_o(pkt_valid),
    .out_data_o (pkt),
    .pop_i      (pkt_pop),
    .count_o    (pkt_count)
  );

  // PIECE WALK
  // A packet's later pieces come one a cycle from the link of the piece before, read one cycle
  // ahead.
  logic chase_q;
  logic [LenW-1:0] remain_q;
  logic pend_q;
  logic hold_valid_q;
  piece_t hold_q;
  piece_t chase_piece;
  logic chase_ready;
  logic go;

  logic chase_d;
  logic [LenW-1:0] remain_d;
  logic link_rd;
  granule_t link_addr;
  logic [1:0] push;
  piece_op_t [1:0] op;
  logic [1:0] pop;

  assign chase_piece = hold_valid_q ? hold_q : link_rdata_i;
  assign chase_ready = hold_valid_q || pend_q;
  assign go = piece_room_i;

  always_comb begin
    logic a_ends;
    logic used_first;
    pkt_desc_t next;
    chase_d = chase_q;
    remain_d = remain_q;
    link_rd = 1'b0;
    link_addr = '0;
    push = '0;
    op = '0;
    pop = '0;
    a_ends = 1'b0;
    used_first = 1'b0;
    next = pkt[0];

    if (go) begin
      // Lane 0: the next piece of the packet in progress, or the start of the next packet
      if (chase_q) begin
        if (chase_ready) begin
          push[0] = 1'b1;
          op[0].piece = chase_piece;
          op[0].eop = (remain_q <= LenW'(chase_piece.bytes));
          remain_d = remain_q - LenW'(chase_piece.bytes);
          if (op[0].eop) begin
            chase_d = 1'b0;
            a_ends = 1'b1;
          end else begin
            link_rd = 1'b1;
            link_addr = chase_piece.g0;
          end
        end
      end else if (pkt_valid[0]) begin
        push[0] = 1'b1;
        pop[0] = 1'b1;
        used_first = 1'b1;
        op[0].sop = 1'b1;
        op[0].meta = pkt[0].meta;
        op[0].piece = pkt[0].first;
        op[0].eop = (pkt[0].meta.len == LenW'(pkt[0].first.bytes));
        if (op[0].eop) begin
          a_ends = 1'b1;
        end else begin
          chase_d = 1'b1;
          remain_d = pkt[0].meta.len - LenW'(pkt[0].first.bytes);
          link_rd = 1'b1;
          link_addr = pkt[0].first.g0;
        end
      end

      // Lane 1: the start of one more packet once lane 0 has closed its own
      if (used_first) next = pkt[1];
      if (a_ends && (used_first ? pkt_valid[1] : pkt_valid[0])) begin
        push[1] = 1'b1;
        pop = used_first ? 2'b11 : 2'b01;
        op[1].sop = 1'b1;
        op[1].meta = next.meta;
        op[1].piece = next.first;
        op[1].eop = (next.meta.len == LenW'(next.first.bytes));
        if (!op[1].eop) begin
          chase_d = 1'b1;
          remain_d = next.meta.len - LenW'(next.first.bytes);
          link_rd = 1'b1;
          link_addr = next.first.g0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chase_q <= 1'b0;
      remain_q <= '0;
      pend_q <= 1'b0;
      hold_valid_q <= 1'b0;
    end else begin
      chase_q <= chase_d;
      remain_q <= remain_d;
      pend_q <= link_rd;
      if (push[0] && chase_q) hold_valid_q <= 1'b0;
      else if (pend_q) hold_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pend_q && !(push[0] && chase_q)) hold_q <= link_rdata_i;
  end

  assign pkt_pop = pop;
  assign piece_push_o = push;
  assign piece_o = op;
  assign link_rd_en_o = link_rd;
  assign link_rd_addr_o = link_addr;

  `CHB_COVER(c_hold_used, hold_valid_q && push[0])
  `CHB_COVER(c_two_starts, push[1] && op[1].sop)
  `CHB_ASSERT(a_req_hold0, pkt_req_valid_i[0] && !pkt_req_ready_o |=> pkt_req_valid_i[0] && $stable
                           (pkt_req_queue_i[0]))
  `CHB_ASSERT(a_req_hold1, pkt_req_valid_i[1] && !pkt_req_ready_o |=> pkt_req_valid_i[1] && $stable
                           (pkt_req_queue_i[1]))
  `CHB_ASSERT(a_pkt_room, 32'(pkt_count) <= PktDepth)
  `CHB_ASSERT(a_chase_has_link, chase_q |-> chase_ready)
  `CHB_ASSERT(a_first_not_empty, pkt_valid[0] |-> pkt[0].first.bytes != '0)
  `CHB_ASSERT(a_push_order, push[1] |-> push[0])
  `CHB_ASSERT(a_one_pending_read, !(pend_q && hold_valid_q))

endmodule
