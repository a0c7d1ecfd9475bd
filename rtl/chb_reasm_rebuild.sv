// Rebuild: joins released cells into packets per context and sorts out the discards.
module chb_reasm_rebuild
  import chb_pkg::*;
  import chb_reasm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,

  // RESEQUENCER OUTPUT
  input logic rsq_valid_i,
  output logic rsq_ready_o,
  input rsq_out_t rsq_i,

  // DESCRIPTORS
  output logic desc_rd_en_o,
  output logic [HandleW-1:0] desc_rd_handle_o,
  input cell_desc_t desc_i,
  output logic handle_free_o,
  output logic [HandleW-1:0] handle_free_id_o,

  // PIECE LINKS
  output logic link_we_o,
  output granule_t link_granule_o,
  output piece_t link_piece_o,

  // PACKETS TO QUEUE
  input logic enq_room_i,
  output logic [1:0] enq_push_o,
  output pkt_desc_t [1:0] enq_o,

  // CHAINS TO FREE
  input logic [1:0] disc_can_i,
  output logic [1:0] disc_push_o,
  output result_t [1:0] disc_o,

  // OPEN PACKETS
  output logic open_valid_o,
  output open_upd_t open_o
);
  `include "chb_assert.svh"

  typedef enum logic [1:0] {
    StIdle  = 2'd0,
    StOpen  = 2'd1,
    StSkip  = 2'd2,  // gap seen, next continuing bytes are counted when dropped
    StDrain = 2'd3   // dropping the rest of a broken packet
  } ctx_state_e;

  typedef struct packed {
    piece_t first;
    granule_t tail;
    logic [LenW-1:0] received;
    logic [LenW-1:0] len;
    logic [PortW-1:0] port;
    logic [ClassIdW-1:0] cls;
    logic bad;
  } open_t;

  typedef struct packed {
    result_t [NumPieces-1:0] list;
    logic [2:0] count;
  } group_t;

  function automatic result_t make_packet(
    input logic discard, input cause_e cause, input logic [AdapterIdW-1:0] src, input piece_t first,
    input logic [LenW-1:0] len, input logic [PortW-1:0] port, input logic [ClassIdW-1:0] cls);
    result_t r;
    r.discard = discard;
    r.cause = discard ? cause : CauseNone;
    r.desc.meta = '{src: src, port: port, cls: cls, len: len};
    r.desc.first = first;
    return r;
  endfunction

  function automatic result_t make_discard(input cause_e cause, input piece_t first,
                                           input logic [LenW-1:0] len);
    return make_packet(1'b1, cause, '0, first, len, '0, '0);
  endfunction

  // STAGE 1 STATE
  logic s1_valid_q;
  rsq_out_t s1_op_q;
  ctx_state_e s1_state_q;
  logic s1_fwd_q;
  open_t fwd_open_q;
  ctx_state_e state_q[NumContexts];
  open_t ctx_rdata;
  logic accept;
  logic advance;
  logic writes_ctx;
  logic [CtxW-1:0] rd_ctx;
  logic reading;
  rsq_kind_e rd_kind;
  logic ctx_rd_en;

  // STAGE 1 RESULTS
  open_t open;
  open_t open_new;
  ctx_state_e state_new;
  result_t [NumPieces-1:0] res;
  logic [NumPieces-1:0] res_valid;
  logic link_we;
  logic last_open;  // the cell's last packet start stays open
  group_t group;

  // EMISSION
  group_t [1:0] group_q;  // entry 0 is being emitted
  logic [1:0] group_valid_q;
  group_t [1:0] group_d;
  logic [1:0] group_valid_d;
  logic group_ready;
  logic group_push;
  logic [2:0] idx_q;
  logic [2:0] idx_d;
  logic [2:0] head_left;
  logic from_next;
  logic [1:0] offer;
  result_t [1:0] lane;
  logic [1:0] take;
  logic [2:0] head_taken;
  logic head_done;
  logic next_done;

  // STAGE 1 CONTROL
  assign writes_ctx = (s1_op_q.kind != RsqDrop);
  // Stage 1 waits for room in the group buffer even when it has no result, which keeps the RAM
  // outputs out of the path to rsq_ready_o.
  assign advance = s1_valid_q && group_ready;
  assign rsq_ready_o = enable_i && (!s1_valid_q || advance);
  assign accept = rsq_valid_i && rsq_ready_o;
  assign rd_ctx = accept ? rsq_i.ctx : s1_op_q.ctx;

  // A stalled stage 1 reads its RAMs again, so their outputs are never assumed to hold.
  assign reading = accept || (s1_valid_q && !advance);
  assign rd_kind = accept ? rsq_i.kind : s1_op_q.kind;
  assign desc_rd_en_o = reading && (rd_kind != RsqGap);
  assign desc_rd_handle_o = accept ? rsq_i.handle : s1_op_q.handle;
  assign ctx_rd_en = reading && (rd_kind != RsqDrop);

  chb_ram_1r1w #(
    .Words(NumContexts),
    .Width($bits(open_t))
  ) u_open (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (ctx_rd_en),
    .rd_addr_i(rd_ctx),
    .rd_data_o(ctx_rdata),
    .wr_en_i  (advance && writes_ctx),
    .wr_addr_i(s1_op_q.ctx),
    .wr_data_i(open_new)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_fwd_q <= 1'b0;
      s1_state_q <= StIdle;
      s1_op_q <= '0;
      for (int c = 0; c < NumContexts; c++) state_q[c] <= StIdle;
    end else begin
      if (advance && writes_ctx) state_q[s1_op_q.ctx] <= state_new;
      if (accept) begin
        logic same;
        same = advance && writes_ctx && (s1_op_q.ctx == rsq_i.ctx);
        s1_op_q <= rsq_i;
        s1_fwd_q <= same;
        s1_state_q <= same ? state_new : state_q[rsq_i.ctx];
      end else begin
        s1_fwd_q <= 1'b0;
      end
      if (rsq_ready_o) s1_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) fwd_open_q <= open_new;
  end

  assign open = s1_fwd_q ? fwd_open_q : ctx_rdata;

  // CELL AND GAP HANDLING
  always_comb begin
    logic [AdapterIdW-1:0] src;
    piece_t cont;
    piece_t first;
    logic [LenW:0] total;
    logic [7:0] cont_bytes;

    src = AdapterIdW'(s1_op_q.ctx[CtxW-1:ClassW]);
    cont = desc_i.cont;
    cont_bytes = cont.bytes;
    first = (open.received == '0) ? cont : open.first;
    total = (LenW + 1)'(open.received) + (LenW + 1)'(cont_bytes);
    res = '0;
    res_valid = '0;
    open_new = open;
    state_new = s1_state_q;
    link_we = 1'b0;
    last_open = 1'b0;

    unique case (s1_op_q.kind)
      RsqRelease: begin
        // Continuing bytes at the front of the cell
        unique case (s1_state_q)
          StOpen: begin
            link_we = (cont_bytes != '0) && (open.received != '0);
            if (total > (LenW + 1)'(open.len) ||
                (desc_i.boundary && total != (LenW + 1)'(open.len))) begin
              res[0] = make_discard(CauseBad, first, total[LenW-1:0]);
              res_valid[0] = 1'b1;
              state_new = desc_i.boundary ? StIdle : StDrain;
            end else if (total == (LenW + 1)'(open.len)) begin
              res[0] = make_packet(open.bad || desc_i.cont_bad, CauseBad, src, first, open.len,
                                   open.port, open.cls);
              res_valid[0] = 1'b1;
              state_new = StIdle;
            end else begin
              open_new.first = first;
              open_new.tail = (cont_bytes != '0) ? cont.g0 : open.tail;
              open_new.received = total[LenW-1:0];
              open_new.bad = open.bad || desc_i.cont_bad;
              state_new = StOpen;
            end
          end
          StSkip: begin
            res[0] = make_discard(CauseGap, cont, LenW'(cont_bytes));
            res_valid[0] = (cont_bytes != '0);
            state_new = desc_i.boundary ? StIdle : (cont_bytes != '0) ? StDrain : StSkip;
          end
          StDrain: begin
            res[0] = make_discard(CauseNone, cont, LenW'(cont_bytes));
            res_valid[0] = (cont_bytes != '0);
            state_new = desc_i.boundary ? StIdle : StDrain;
          end
          default: begin
            // Continuing bytes with no open packet
            res[0] = make_discard(CauseBad, cont, LenW'(cont_bytes));
            res_valid[0] = (cont_bytes != '0);
            state_new = desc_i.boundary ? StIdle : (cont_bytes != '0) ? StDrain : StIdle;
          end
        endcase

        // Packets starting in the cell
        for (int k = 0; k < MaxStarts; k++) begin
          if (3'(k) < desc_i.starts) begin
            pkt_info_t info;
            piece_t piece;
            info = desc_i.info[k];
            piece = desc_i.piece[k];
            if (LenW'(piece.bytes) == info.len) begin
              res[k+1] = make_packet(info.bad || (info.len == '0), CauseBad, src, piece, info.len,
                                     info.port, info.cls);
              res_valid[k+1] = 1'b1;
            end else begin
              last_open = 1'b1;
              open_new = '{first: piece, tail: piece.g0, received: LenW'(piece.bytes),
                           len: info.len, port: info.port, cls: info.cls, bad: info.bad};
            end
          end
        end
        if (desc_i.starts != '0) state_new = last_open ? StOpen : StIdle;
      end

      RsqGap: begin
        res[0] = make_discard(CauseGap, open.first, open.received);
        res_valid[0] = (s1_state_q == StOpen);
        state_new = StSkip;
      end

      default: begin
        // Dropped cell: every piece goes back, nothing is counted here
        res[0] = make_discard(CauseNone, cont, LenW'(cont_bytes));
        res_valid[0] = (cont_bytes != '0);
        for (int k = 0; k < MaxStarts; k++) begin
          res[k+1] = make_discard(CauseNone, desc_i.piece[k], LenW'(desc_i.piece[k].bytes));
          res_valid[k+1] = (3'(k) < desc_i.starts) && (desc_i.piece[k].bytes != '0);
        end
      end
    endcase
  end

  // SIDE EFFECTS ON ADVANCE
  assign link_we_o = advance && link_we && (s1_op_q.kind == RsqRelease);
  assign link_granule_o = open.tail;
  assign link_piece_o = desc_i.cont;
  assign handle_free_o = advance && (s1_op_q.kind != RsqGap);
  assign handle_free_id_o = s1_op_q.handle;

  // OPEN PACKET NOTICE
  // The egress credit scheduler follows which packets are open, and the end of each.
  logic open_valid_q;
  open_upd_t open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= 1'b0;
      open_q <= '0;
    end else begin
      open_valid_q <= advance && writes_ctx && (last_open || (s1_state_q == StOpen &&
                                                              state_new != StOpen));
      open_q.ctx <= s1_op_q.ctx;
      open_q.open <= last_open;
      open_q.credit_cum <= s1_op_q.credit_cum;
      open_q.remaining <= open_new.len - open_new.received;
    end
  end

  assign open_valid_o = open_valid_q;
  assign open_o = open_q;

  // RESULT GROUPS
  always_comb begin
    group = '0;
    for (int i = 0; i < NumPieces; i++) begin
      if (res_valid[i]) begin
        group.list[group.count] = res[i];
        group.count = group.count + 1'b1;
      end
    end
  end

  // Two groups are held, and lane 1 may take the first result of the second group, so a
  // group of three results does not cost two whole cycles.
  assign group_ready = !group_valid_q[1];
  assign group_push = advance && (group.count != '0);

  // EMISSION, TWO RESULTS A CYCLE IN ORDER
  assign head_left = group_q[0].count - idx_q;
  assign from_next = (head_left == 3'd1);

  logic [2:0] idx_second;

  assign idx_second = idx_q + 3'd1;

  always_comb begin
    offer[0] = group_valid_q[0];
    lane[0] = group_q[0].list[(idx_q < 3'(NumPieces)) ? idx_q : 3'd0];
    if (from_next) begin
      offer[1] = group_valid_q[0] && group_valid_q[1];
      lane[1] = group_q[1].list[0];
    end else begin
      offer[1] = group_valid_q[0];
      lane[1] = group_q[0].list[(idx_second < 3'(NumPieces)) ? idx_second : 3'd0];
    end
  end

  assign take[0] = offer[0] && (lane[0].discard ? disc_can_i[0] : enq_room_i);
  assign take[1] = take[0] && offer[1] && (lane[1].discard ? disc_can_i[1] : enq_room_i);

  assign enq_o = {lane[1].desc, lane[0].desc};
  assign enq_push_o = take & ~{lane[1].discard, lane[0].discard};
  assign disc_push_o = take & {lane[1].discard, lane[0].discard};
  assign disc_o = lane;

  assign head_taken = 3'(take[0]) + 3'(take[1] && !from_next);
  assign head_done = group_valid_q[0] && (head_taken == head_left);
  assign next_done = take[1] && from_next && (group_q[1].count == 3'd1);

  // Survivors move to the front, then the new group is appended
  always_comb begin
    logic [1:0] n;
    n = '0;
    group_d = group_q;
    group_valid_d = '0;
    idx_d = '0;
    if (group_valid_q[0] && !head_done) begin
      group_d[0] = group_q[0];
      group_valid_d[0] = 1'b1;
      idx_d = idx_q + head_taken;
      n = 2'd1;
    end
    if (group_valid_q[1] && !next_done) begin
      group_d[n[0]] = group_q[1];
      group_valid_d[n[0]] = 1'b1;
      if (n == '0) idx_d = 3'(take[1] && from_next);
      n = n + 2'd1;
    end
    if (group_push) begin
      group_d[n[0]] = group;
      group_valid_d[n[0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
      idx_q <= '0;
    end else begin
      group_valid_q <= group_valid_d;
      idx_q <= idx_d;
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_d;
  end

  `CHB_ASSERT(a_rsq_hold, rsq_valid_i && !rsq_ready_o |=> rsq_valid_i && $stable(rsq_i))
  `CHB_ASSERT(a_take_order, take[1] |-> take[0])
  `CHB_ASSERT(a_drop_has_no_ctx_write, advance && s1_op_q.kind == RsqDrop |-> !link_we_o)
  `CHB_ASSERT(a_known_kind, s1_valid_q |-> s1_op_q.kind != 2'd3)
  `CHB_ASSERT(a_group_order, group_valid_q[1] |-> group_valid_q[0])
  `CHB_ASSERT(a_group_room, group_push |-> !group_valid_q[1])
  `CHB_ASSERT(a_idx_range, group_valid_q[0] |-> idx_q < group_q[0].count)
  `CHB_COVER(c_take_across, take[1] && from_next)
  `CHB_COVER(c_forward, s1_valid_q && s1_fwd_q)
  `CHB_COVER(c_stall_reread, s1_valid_q && !advance && s1_op_q.kind == RsqRelease)
  `CHB_COVER(c_two_results, &take)
  `CHB_COVER(c_five_results, advance && group.count == 3'd5)
  `CHB_ASSERT_KNOWN(a_ready_known, rsq_ready_o)

endmodule
