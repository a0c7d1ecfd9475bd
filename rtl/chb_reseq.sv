// Resequencer: per-context release order, hashed store of early cells and gap recovery.
module chb_reseq
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input rsq_cfg_t cfg_i,
  input logic [NumPlanes-1:0] rx_live_i,
  input logic arr_valid_i,
  output logic arr_ready_o,
  input rsq_arrival_t arr_i,
  input logic flush_valid_i,
  output logic flush_ready_o,
  input rsq_flush_t flush_i,
  input logic rpt_valid_i,
  output logic rpt_ready_o,
  input rsq_report_t rpt_i,
  output logic out_valid_o,
  input logic out_ready_i,
  output rsq_out_t out_o,
  output logic done_valid_o,
  output seq_done_t done_o,
  output logic init_done_o,
  output rsq_ev_t ev_o
);
  `include "chb_assert.svh"

  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam int unsigned CountW = $clog2(SeqWindow) + 1;
  localparam int unsigned TimeW = 17;
  localparam logic [SeqW-1:0] Window = SeqW'(SeqWindow);
  localparam logic [SeqW-1:0] LateFrom = SeqW'((1 << SeqW) - SeqWindow);

  typedef struct packed {
    logic [SeqW-1:0] next;
    logic [SeqW-1:0] highest;  // highest seen, from next - 1 to next + W - 1
    logic [CountW-1:0] count;  // stored cells
    logic [NumPlanes-1:0] evidence;
    logic skip;
    logic [SeqW-1:0] skip_to;  // exclusive
    logic timer;  // a timer of this context is queued
    logic [SeqW-1:0] timer_to;
    logic start;  // a cascade start is queued
  } ctx_state_t;

  localparam int unsigned StateW = $bits(ctx_state_t);
  localparam ctx_state_t StateAfterReset = '{highest: '1, default: '0};

  typedef enum logic [2:0] {
    OpArrival,
    OpReport,
    OpFlush,
    OpTimer,
    OpStart
  } op_e;

  typedef struct packed {
    op_e kind;
    logic [CtxW-1:0] ctx;
    logic [SeqW-1:0] seq;
    logic [HandleW-1:0] handle;
    logic [PlaneW-1:0] plane;
    logic [31:0] credit;
  } op_t;

  typedef struct packed {
    logic [CtxW-1:0]  ctx;
    logic [TimeW-1:0] start;
  } timer_t;

  // Sequence a is ahead of b by 1 to W.
  function automatic logic ahead(logic [SeqW-1:0] a, logic [SeqW-1:0] b);
    logic [SeqW-1:0] offset;
    offset = a - b;
    return (offset != '0) && (offset <= Window);
  endfunction

  // Next expected moves by one: highest seen follows when no gap is open.
  function automatic ctx_state_t advance(ctx_state_t s);
    ctx_state_t r;
    r = s;
    r.next = s.next + 1'b1;
    if (s.highest == s.next - 1'b1) r.highest = s.next;
    r.evidence = '0;
    if (s.skip && s.skip_to == s.next + 1'b1) r.skip = 1'b0;
    return r;
  endfunction

  // The later of a pending skip target and a new one.
  function automatic ctx_state_t add_skip(ctx_state_t s, logic [SeqW-1:0] target);
    ctx_state_t r;
    r = s;
    if (!s.skip || ahead(target, s.skip_to)) begin
      r.skip = 1'b1;
      r.skip_to = target;
    end
    return r;
  endfunction

  // INIT WALK
  logic init_done_q;
  logic [CtxW-1:0] init_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_ctx_q <= '0;
    end else if (!init_done_q) begin
      init_ctx_q <= init_ctx_q + 1'b1;
      if (init_ctx_q == CtxW'(NumContexts - 1)) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // CYCLE TIME
  logic [TimeW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // PIPELINE REGISTERS
  logic a1_valid_q;
  op_t a1_q;
  logic a2_valid_q;
  op_t a2_q;
  ctx_state_t a2_state_q;
  logic lk_valid_q;
  logic [SeqW-1:0] lk_seq_q;

  // CASCADE CONTEXT
  // The lookup lane works on one context, whose state lives in these registers while the
  // lane holds it. Its RAM word is stale until another context takes the lane.
  logic c_own_q;
  logic [CtxW-1:0] c_ctx_q;
  ctx_state_t c_state_q;
  logic c_want_q;  // a lookup of next expected is to be issued
  logic p_own_q;  // next context for the lane
  logic [CtxW-1:0] p_ctx_q;
  ctx_state_t p_state_q;
  logic a2_on_p;


  // OUTPUT SPACE
  // Each operation in flight and each lookup may give one item, so new work is taken only
  // while the queue has room for all of them.
  logic [OutPtrW:0] out_count;
  logic space_ok;

  assign space_ok = (32'(out_count) + 32'(a1_valid_q) + 32'(a2_valid_q) + 32'(lk_valid_q) + 2)
      <= OutDepth;

  // QUEUES
  logic timer_push;
  timer_t timer_push_data;
  logic timer_head_valid;
  timer_t timer_head;
  logic timer_pop;
  logic timer_due;
  logic start_push;
  logic start_head_valid;
  logic [CtxW-1:0] start_head;
  logic start_pop;
  logic start_go;
  logic start_in_flight;

  chb_reseq_queue #(
    .Depth(NumContexts),
    .Width($bits(timer_t))
  ) u_timer_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (timer_push),
    .push_data_i (timer_push_data),
    .head_valid_o(timer_head_valid),
    .head_o      (timer_head),
    .pop_i       (timer_pop)
  );

  chb_reseq_queue #(
    .Depth(NumContexts),
    .Width(CtxW)
  ) u_start_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (start_push),
    .push_data_i (a2_q.ctx),
    .head_valid_o(start_head_valid),
    .head_o      (start_head),
    .pop_i       (start_pop)
  );

  assign timer_due = timer_head_valid &&
      (TimeW'(now_q - timer_head.start) >= TimeW'(cfg_i.gap_timeout));
  assign start_in_flight = (a1_valid_q && a1_q.kind == OpStart) ||
      (a2_valid_q && a2_q.kind == OpStart);
  assign start_go = start_head_valid && !p_own_q && !start_in_flight;

  // OPERATION SELECT
  // A flush waits one cycle in a flag so that every ready is taken from registers. A report
  // is always taken into a holding register and goes first in the next cycle. It gives no
  // item, so it needs no output space, and the sender never has to hold it.
  logic flush_wait_q;
  logic rpt_hold_q;
  rsq_report_t rpt_q;
  logic base_ok;
  logic a0_valid;
  op_t  a0;

  assign base_ok = init_done_q && space_ok && !timer_due && !start_go && !rpt_hold_q;
  assign flush_ready_o = base_ok && flush_wait_q;
  assign rpt_ready_o = init_done_q;
  assign arr_ready_o = base_ok && !flush_wait_q;
  assign timer_pop = init_done_q && space_ok && timer_due && !rpt_hold_q;
  assign start_pop = init_done_q && space_ok && !timer_due && start_go && !rpt_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_wait_q <= 1'b0;
      rpt_hold_q <= 1'b0;
    end else begin
      flush_wait_q <= flush_valid_i && !flush_ready_o;
      rpt_hold_q <= rpt_valid_i && rpt_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rpt_valid_i && rpt_ready_o) rpt_q <= rpt_i;
  end

  always_comb begin
    a0 = '0;
    a0.kind = OpArrival;
    a0.ctx = arr_i.ctx;
    a0.seq = arr_i.seq;
    a0.handle = arr_i.handle;
    a0.plane = arr_i.plane;
    a0.credit = arr_i.credit_cum;
    a0_valid = arr_valid_i && arr_ready_o;
    if (rpt_hold_q) begin
      a0 = '0;
      a0.kind = OpReport;
      a0.ctx = rpt_q.ctx;
      a0.seq = rpt_q.next_seq;
      a0_valid = 1'b1;
    end else if (timer_pop) begin
      a0 = '0;
      a0.kind = OpTimer;
      a0.ctx = timer_head.ctx;
      a0_valid = 1'b1;
    end else if (start_pop) begin
      a0 = '0;
      a0.kind = OpStart;
      a0.ctx = start_head;
      a0_valid = 1'b1;
    end else if (flush_valid_i && flush_ready_o) begin
      a0 = '0;
      a0.kind = OpFlush;
      a0.ctx = flush_i.ctx;
      a0.seq = flush_i.seq;
      a0_valid = 1'b1;
    end
  end

  // CONTEXT RAM
  logic ctx_wr_en;
  logic [CtxW-1:0] ctx_wr_ctx;
  ctx_state_t ctx_wr_state;
  ctx_state_t ctx_rd_data;
  logic last_wr_valid_q;
  logic [CtxW-1:0] last_wr_ctx_q;
  ctx_state_t last_wr_state_q;

  chb_ram_1r1w #(
    .Words(NumContexts),
    .Width(StateW)
  ) u_ctx_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (a0_valid),
    .rd_addr_i(a0.ctx),
    .rd_data_o(ctx_rd_data),
    .wr_en_i  (ctx_wr_en || !init_done_q),
    .wr_addr_i(init_done_q ? ctx_wr_ctx : init_ctx_q),
    .wr_data_i(init_done_q ? ctx_wr_state : StateAfterReset)
  );

  // A read misses the writes at the end of its own cycle and of the next one. Each stage
  // takes the write of the cycle before from the last-write register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_wr_valid_q <= 1'b0;
    else last_wr_valid_q <= ctx_wr_en && init_done_q;
  end

  always_ff @(posedge clk_i) begin
    if (ctx_wr_en) begin
      last_wr_ctx_q <= ctx_wr_ctx;
      last_wr_state_q <= ctx_wr_state;
    end
  end

  // A0 TO A2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
      a2_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= a0_valid;
      a2_valid_q <= a1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a0_valid) a1_q <= a0;
    if (a1_valid_q) begin
      a2_q <= a1_q;
      a2_state_q <= (last_wr_valid_q && last_wr_ctx_q == a1_q.ctx) ? last_wr_state_q : ctx_rd_data;
    end
  end

  // TABLE
  logic ins_found;
  logic ins_room;
  logic ins_wr_en;
  logic lk_issue;
  logic [SeqW-1:0] lk_issue_seq;
  logic tbl_hit;
  logic [HandleW-1:0] tbl_handle;
  logic [31:0] tbl_credit;

  chb_reseq_table u_table (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ins_rd_en_i (a0_valid && a0.kind == OpArrival),
    .ins_ctx_i   (a0.ctx),
    .ins_seq_i   (a0.seq),
    .ins_found_o (ins_found),
    .ins_room_o  (ins_room),
    .ins_wr_en_i (ins_wr_en),
    .ins_handle_i(a2_q.handle),
    .ins_credit_i(a2_q.credit),
    .lk_rd_en_i  (lk_issue),
    .lk_ctx_i    (c_ctx_q),
    .lk_seq_i    (lk_issue_seq),
    .lk_hit_o    (tbl_hit),
    .lk_handle_o (tbl_handle),
    .lk_credit_o (tbl_credit)
  );

  // LOOKUP LANE
  // The lane acts first in a cycle. An arrival of the compared key in its classify stage
  // is a hit, since the table cannot hold it yet.
  logic a2_arrival;
  logic a2_on_c;
  logic l_hit_table;
  logic l_hit_arrival;
  logic l_skip;
  logic l_advance;
  logic issue_req;
  logic c_free;
  ctx_state_t c_after_l;
  rsq_out_t l_item;

  assign a2_arrival = a2_valid_q && (a2_q.kind == OpArrival);
  assign a2_on_c = a2_valid_q && c_own_q && (c_ctx_q == a2_q.ctx);
  assign l_hit_table = lk_valid_q && tbl_hit;
  assign l_hit_arrival = lk_valid_q && !tbl_hit && a2_arrival && a2_on_c &&
      (a2_q.seq == lk_seq_q) && !ins_found;
  assign l_skip = lk_valid_q && !l_hit_table && !l_hit_arrival && c_state_q.skip;
  assign l_advance = l_hit_table || l_hit_arrival || l_skip;

  // A lane whose lookup missed is free in the same cycle.
  assign c_free = !l_advance && !c_want_q;

  always_comb begin
    c_after_l = c_state_q;
    if (l_advance) c_after_l = advance(c_state_q);
    if (l_hit_table) c_after_l.count = c_state_q.count - 1'b1;
  end

  always_comb begin
    l_item = '0;
    l_item.ctx = c_ctx_q;
    if (l_skip) begin
      l_item.kind = RsqGap;
    end else begin
      l_item.kind = RsqRelease;
      l_item.handle = l_hit_table ? tbl_handle : a2_q.handle;
      l_item.credit_cum = l_hit_table ? tbl_credit : a2_q.credit;
    end
  end

  // Speculative issue of the following sequence number, dropped by the next cycle's
  // validity when this one misses.
  assign issue_req = l_advance || c_want_q;
  assign lk_issue = issue_req && space_ok;
  assign lk_issue_seq = l_advance ? lk_seq_q + 1'b1 : c_state_q.next;

  // CLASSIFY
  ctx_state_t cur;
  ctx_state_t ns;
  logic [SeqW-1:0] distance;
  logic [SeqW-1:0] base;
  logic [SeqW-1:0] high_offset;
  logic is_late;
  logic is_outside;
  logic is_duplicate;
  logic do_release;
  logic do_store;
  logic is_full;
  logic moved;
  logic new_skip;
  logic need_lane;
  logic a_item_valid;
  rsq_out_t a_item;

  assign a2_on_p = a2_valid_q && p_own_q && (p_ctx_q == a2_q.ctx);

  always_comb begin
    if (a2_on_c) cur = c_after_l;
    else if (a2_on_p) cur = p_state_q;
    else if (last_wr_valid_q && last_wr_ctx_q == a2_q.ctx) cur = last_wr_state_q;
    else cur = a2_state_q;
  end

  assign distance = a2_q.seq - cur.next;
  assign base = cur.next - 1'b1;
  assign high_offset = cur.highest - base;
  assign is_late = distance >= LateFrom;
  assign is_outside = !is_late && (distance >= Window);
  assign is_duplicate = !is_late && !is_outside && ins_found;
  assign do_release = a2_arrival && !l_hit_arrival && !is_late && !is_outside && !is_duplicate &&
      (distance == '0) && !(a2_on_c && lk_issue);
  assign do_store = a2_arrival && !l_hit_arrival && !is_late && !is_outside && !is_duplicate &&
      !do_release && ins_room;
  assign is_full = a2_arrival && !l_hit_arrival && !is_late && !is_outside && !is_duplicate &&
      !do_release && !ins_room;
  assign ins_wr_en = do_store;

  always_comb begin
    ns = cur;
    new_skip = 1'b0;
    moved = 1'b0;
    if (a2_valid_q) begin
      case (a2_q.kind)
        OpArrival: begin
          if (do_release) begin
            ns = advance(cur);
            moved = 1'b1;
          end else if (do_store) begin
            ns.count = cur.count + 1'b1;
            if (distance != '0) begin
              if (SeqW'(a2_q.seq - base) > high_offset) ns.highest = a2_q.seq;
              ns.evidence = cur.evidence | (NumPlanes'(1) << a2_q.plane);
              if (rx_live_i != '0 && (ns.evidence & rx_live_i) == rx_live_i) begin
                ns = add_skip(ns, cur.next + 1'b1);
                new_skip = 1'b1;
              end
            end
          end
        end
        OpReport: begin
          if (ahead(a2_q.seq, cur.next) && SeqW'(a2_q.seq - cur.next) > high_offset) begin
            ns.highest = a2_q.seq - 1'b1;
          end
        end
        OpFlush: begin
          if (ahead(a2_q.seq, cur.next)) begin
            if (SeqW'(a2_q.seq - cur.next) > high_offset) ns.highest = a2_q.seq - 1'b1;
            ns = add_skip(ns, a2_q.seq);
            new_skip = 1'b1;
          end
        end
        OpTimer: begin
          ns.timer = 1'b0;
          if (ahead(cur.timer_to, cur.next)) begin
            ns = add_skip(ns, cur.timer_to);
            new_skip = 1'b1;
          end
        end
        OpStart: begin
          ns.start = 1'b0;
        end
        default: ;
      endcase

      // a gap without a timer starts one
      if (ns.highest != ns.next - 1'b1 && !ns.timer) begin
        ns.timer = 1'b1;
        ns.timer_to = ns.highest + 1'b1;
      end
    end
  end

  assign need_lane = a2_valid_q && (new_skip || (moved && (ns.count != '0 || ns.skip)) ||
                                    a2_q.kind == OpStart);

  // LANE HANDOVER
  // A context that needs the lane while it is busy waits in the next register, and moves
  // to the lane once its lookup misses. The old lane context is written back in that
  // cycle, so the move waits while the classified operation writes the RAM itself.
  logic a2_elsewhere;
  logic self_write;
  logic take_lane;
  logic move_next;
  logic to_next;

  assign a2_elsewhere = a2_valid_q && !a2_on_c && !a2_on_p;
  assign self_write = a2_elsewhere && !need_lane;
  assign take_lane = a2_elsewhere && need_lane && c_free && !p_own_q;
  assign move_next = c_free && p_own_q && !a2_on_c && !self_write;
  assign to_next = a2_elsewhere && need_lane && !take_lane && (!p_own_q || move_next);
  assign start_push = a2_elsewhere && need_lane && !take_lane && !to_next &&
      (!ns.start || a2_q.kind == OpStart);

  assign timer_push = a2_valid_q && ns.timer && !(cur.timer && a2_q.kind != OpTimer);
  assign timer_push_data = '{ctx: a2_q.ctx, start: now_q};

  // Context write: the classified context, or the lane's old context when it is replaced.
  always_comb begin
    ctx_wr_en = 1'b0;
    ctx_wr_ctx = a2_q.ctx;
    ctx_wr_state = ns;
    if (start_push) ctx_wr_state.start = 1'b1;
    if (take_lane || move_next) begin
      ctx_wr_en = c_own_q;
      ctx_wr_ctx = c_ctx_q;
      ctx_wr_state = c_state_q;
    end else if (a2_elsewhere && !to_next) begin
      ctx_wr_en = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
      c_own_q <= 1'b0;
      c_want_q <= 1'b0;
      p_own_q <= 1'b0;
    end else begin
      lk_valid_q <= lk_issue;
      if (take_lane || move_next) c_own_q <= 1'b1;
      c_want_q <= !lk_issue && (issue_req || (a2_on_c && need_lane) || take_lane || move_next);
      if (to_next) p_own_q <= 1'b1;
      else if (move_next) p_own_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_issue) lk_seq_q <= lk_issue_seq;
    if (take_lane) begin
      c_ctx_q <= a2_q.ctx;
      c_state_q <= ns;
    end else if (move_next) begin
      c_ctx_q <= p_ctx_q;
      c_state_q <= a2_on_p ? ns : p_state_q;
    end else if (a2_on_c) begin
      c_state_q <= ns;
    end else begin
      c_state_q <= c_after_l;
    end
    if (to_next) begin
      p_ctx_q <= a2_q.ctx;
      p_state_q <= ns;
    end else if (a2_on_p) begin
      p_state_q <= ns;
    end
  end

  always_comb begin
    a_item = '0;
    a_item.kind = do_release ? RsqRelease : RsqDrop;
    a_item.ctx = a2_q.ctx;
    a_item.handle = a2_q.handle;
    a_item.credit_cum = a2_q.credit;
  end

  assign a_item_valid = a2_arrival && !l_hit_arrival && !do_store;

  // OUTPUT QUEUE
  logic l_item_valid;

  assign l_item_valid = l_advance;

  chb_reseq_out #(
    .Depth(OutDepth)
  ) u_out (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lane_valid_i(l_item_valid),
    .lane_item_i (l_item),
    .arr_valid_i (a_item_valid),
    .arr_item_i  (a_item),
    .count_o     (out_count),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_o       (out_o),
    .done_valid_o(done_valid_o),
    .done_o      (done_o)
  );

  // COUNTERS
  rsq_ev_t ev;
  logic skip_count_q;

  always_comb begin
    ev = '0;
    ev.duplicate = a2_arrival && !l_hit_arrival && is_duplicate;
    ev.late = a2_arrival && !l_hit_arrival && is_late;
    ev.out_of_window = a2_arrival && !l_hit_arrival && is_outside;
    ev.stash_full = is_full;
    ev.gap_skip = skip_count_q;
  end

  // The skip count comes a cycle after its lookup compare, which is too deep to reach an
  // output in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) skip_count_q <= 1'b0;
    else skip_count_q <= l_skip;
  end

  assign ev_o = ev;

  // ASSERTIONS
  `CHB_ASSERT(a_no_accept_in_init, !init_done_q |-> !arr_ready_o && !flush_ready_o && !rpt_ready_o)
  `CHB_ASSERT(a_arr_hold, arr_valid_i && !arr_ready_o |=> arr_valid_i && $stable(arr_i))
  `CHB_ASSERT(a_flush_hold, flush_valid_i && !flush_ready_o |=> flush_valid_i && $stable(flush_i))
  `CHB_ASSERT(a_rpt_hold, rpt_valid_i && !rpt_ready_o |=> rpt_valid_i && $stable(rpt_i))
  `CHB_ASSERT(a_rpt_taken_at_once, rpt_hold_q |-> a0_valid && a0.kind == OpReport)
  `CHB_ASSERT(a_next_not_lane, p_own_q |-> c_own_q && p_ctx_q != c_ctx_q)
  `CHB_ASSERT(a_lookup_at_next, lk_valid_q |-> c_own_q && lk_seq_q == c_state_q.next)
  `CHB_ASSERT(a_count_positive, l_hit_table |-> c_state_q.count != '0)
  `CHB_ASSERT(a_highest_in_window, a2_valid_q |-> SeqW'(ns.highest - ns.next + 1'b1) <= Window)
  `CHB_ASSERT(a_skip_ahead, a2_valid_q && ns.skip |-> ahead(ns.skip_to, ns.next))
  `CHB_ASSERT(a_timer_queued, a2_valid_q && a2_q.kind == OpTimer |-> cur.timer)
  `CHB_ASSERT(a_one_arrival_outcome, a2_arrival |-> $onehot
                                     ({l_hit_arrival, do_release, do_store, is_full,
                                       is_duplicate && !l_hit_arrival, is_late && !l_hit_arrival,
                                       is_outside && !l_hit_arrival}))
  `CHB_ASSERT(a_a_item_room, a_item_valid |-> a2_arrival)
  `CHB_ASSERT_KNOWN(a_arr_ready_known, arr_ready_o)
  `CHB_ASSERT_KNOWN(a_a2_known, a2_valid_q ? {a2_q.ctx, a2_q.seq, cur.next, cur.count} : '0)

`ifndef SYNTHESIS
  // RELEASE ORDER AND STORED COUNT
  // Shadow copies in simulation only: releases and skips of a context must step through
  // its sequence numbers one by one, and the forwarded count must match every store and
  // every release from the table.
  logic [SeqW-1:0] shadow_next_q[NumContexts];
  int unsigned shadow_count_q[NumContexts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumContexts; i++) begin
        shadow_next_q[i] <= '0;
        shadow_count_q[i] <= 0;
      end
    end else begin
      if (l_item_valid) shadow_next_q[c_ctx_q] <= lk_seq_q + 1'b1;
      if (do_release) shadow_next_q[a2_q.ctx] <= a2_q.seq + 1'b1;
      if (do_store) shadow_count_q[a2_q.ctx] <= shadow_count_q[a2_q.ctx] + 1;
      if (l_hit_table) begin
        shadow_count_q[c_ctx_q] <= shadow_count_q[c_ctx_q] - 1 +
            ((do_store && a2_q.ctx == c_ctx_q) ? 1 : 0);
      end
    end
  end

  `CHB_ASSERT(a_lane_in_order, l_item_valid |-> lk_seq_q == shadow_next_q[c_ctx_q])
  `CHB_ASSERT(a_release_in_order,
              do_release |-> a2_q.seq == shadow_next_q[a2_q.ctx] + SeqW'(l_item_valid && a2_on_c))
  `CHB_ASSERT(
      a_count_conserved,
      a2_valid_q |-> 32'(cur.count) == shadow_count_q[a2_q.ctx] - ((a2_on_c && l_hit_table) ? 1 : 0))
`endif

endmodule
