// Resequencer: per-context release order, hashed store of early cells and gap recovery.
module chb_reseq
  import chb_pkg::*;
  import chb_reseq_pkg::*;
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
  output logic rpt_room_o,  // room for the reports the engine may have sent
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
  localparam int unsigned StateW = $bits(ctx_state_t);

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

  // PLANES FOR LOSS INFERENCE
  // A plane that leaves rx_live_i stays in the mask for one gap timeout. The source hands
  // the cells queued for a plane that went down to other planes, where they arrive behind
  // later cells of their flow, so inference must not take the plane's silence as loss
  // until those cells have had time to arrive. Loss on that plane is then left to the gap
  // timer, which takes no longer.
  logic [NumPlanes-1:0][15:0] leave_hold_q;
  logic [NumPlanes-1:0] infer_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leave_hold_q <= '0;
      infer_live_q <= '0;
    end else begin
      for (int p = 0; p < NumPlanes; p++) begin
        if (rx_live_i[p]) leave_hold_q[p] <= cfg_i.gap_timeout;
        else if (leave_hold_q[p] != '0) leave_hold_q[p] <= leave_hold_q[p] - 16'd1;
        infer_live_q[p] <= rx_live_i[p] || (leave_hold_q[p] != '0);
      end
    end
  end

  // PIPELINE REGISTERS
  logic a0_valid;
  op_t a0;
  logic a1_valid_q;
  op_t a1_q;
  logic a2_valid_q;
  op_t a2_q;
  ctx_state_t a2_state_q;

  // OUTPUT SPACE
  // Each operation in flight and each lookup may give one item, so new work is taken only
  // while the queue has room for all of them. The lookup lane stops one item earlier, so a
  // cascade never takes the room of an arrival while the queue drains one item a cycle.
  logic [OutPtrW:0] out_count;
  logic lk_valid;
  logic space_ok;
  logic lane_space_ok;

  assign space_ok = (32'(out_count) + 32'(a1_valid_q) + 32'(a2_valid_q) + 32'(lk_valid) + 2)
      <= OutDepth;
  assign lane_space_ok = (32'(out_count) + 32'(a1_valid_q) + 32'(a2_valid_q) + 32'(lk_valid) + 3)
      <= OutDepth;

  // OPERATION SELECT
  logic start_in_flight;
  logic next_busy;
  logic timer_push;
  logic start_push;

  assign start_in_flight = (a1_valid_q && a1_q.kind == OpStart) ||
      (a2_valid_q && a2_q.kind == OpStart);

  chb_reseq_select u_select (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_i            (cfg_i),
    .init_done_i      (init_done_q),
    .space_ok_i       (space_ok),
    .start_in_flight_i(start_in_flight),
    .next_busy_i      (next_busy),
    .arr_valid_i      (arr_valid_i),
    .arr_ready_o      (arr_ready_o),
    .arr_i            (arr_i),
    .flush_valid_i    (flush_valid_i),
    .flush_ready_o    (flush_ready_o),
    .flush_i          (flush_i),
    .rpt_valid_i      (rpt_valid_i),
    .rpt_ready_o      (rpt_ready_o),
    .rpt_room_o       (rpt_room_o),
    .rpt_i            (rpt_i),
    .timer_push_i     (timer_push),
    .start_push_i     (start_push),
    .push_ctx_i       (a2_q.ctx),
    .valid_o          (a0_valid),
    .op_o             (a0)
  );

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
  logic do_store;
  logic lk_issue;
  logic [CtxW-1:0] lk_ctx;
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
    .ins_wr_en_i (do_store),
    .ins_handle_i(a2_q.handle),
    .ins_credit_i(a2_q.credit),
    .lk_rd_en_i  (lk_issue),
    .lk_ctx_i    (lk_ctx),
    .lk_seq_i    (lk_issue_seq),
    .lk_hit_o    (tbl_hit),
    .lk_handle_o (tbl_handle),
    .lk_credit_o (tbl_credit)
  );

  // LOOKUP LANE
  // classify outcomes
  localparam int unsigned OffLane = 0;
  localparam int unsigned LaneMiss = 1;
  localparam int unsigned LaneHit = 2;

  ctx_state_t [2:0] ns_by_case;
  logic need_lane;
  ctx_state_t lane_ns;
  logic lane_need;
  logic a2_on_c;
  logic a2_on_p;
  logic l_hit_arrival;
  logic l_hit_arrival_miss;
  logic l_hit_table;
  logic [1:0] issue_on_c;
  // The lane state after the compare is read only by the shadow checks.
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_state_t c_after_l;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_state_t [1:0] c_after_by_hit;
  ctx_state_t p_state;
  logic [SeqW-1:0] lk_seq_q;
  logic l_item_valid;
  rsq_out_t l_item;

  chb_reseq_lane u_lane (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .space_ok_i         (lane_space_ok),
    .a2_valid_i         (a2_valid_q),
    .a2_i               (a2_q),
    .a2_found_i         (ins_found),
    .ns_i               (ns_by_case[OffLane]),
    .need_lane_i        (need_lane),
    .lane_ns_i          (lane_ns),
    .lane_need_i   (lane_need),
    .a2_on_lane_o       (a2_on_c),
    .a2_on_next_o       (a2_on_p),
    .hit_arrival_o      (l_hit_arrival),
    .miss_arrival_o (l_hit_arrival_miss),
    .issue_on_lane_o    (issue_on_c),
    .lane_state_o       (c_after_l),
    .lane_states_o(c_after_by_hit),
    .next_state_o       (p_state),
    .next_busy_o        (next_busy),
    .lk_issue_o         (lk_issue),
    .lk_ctx_o           (lk_ctx),
    .lk_seq_o           (lk_issue_seq),
    .tbl_hit_i          (tbl_hit),
    .tbl_handle_i       (tbl_handle),
    .tbl_credit_i       (tbl_credit),
    .lk_valid_o         (lk_valid),
    .hit_table_o        (l_hit_table),
    .lk_seq_q_o         (lk_seq_q),
    .ctx_wr_en_o        (ctx_wr_en),
    .ctx_wr_ctx_o       (ctx_wr_ctx),
    .ctx_wr_state_o     (ctx_wr_state),
    .start_push_o       (start_push),
    .item_valid_o       (l_item_valid),
    .item_o             (l_item)
  );

  // CLASSIFY
  // The operation is classified three times: off the lane, and on the lane state after a
  // table miss or after a hit. The lookup's compare arrives late from the table RAM, so it
  // only selects among the outcomes, and the context RAM takes the write of another
  // context from the first one alone.
  ctx_state_t cur_off_lane;
  ctx_state_t [2:0] cur_by_case;
  logic [2:0] hit_arrival_by_case;
  logic [2:0] issue_by_case;
  logic [2:0] need_lane_by_case;
  logic [2:0] release_by_case;
  logic [2:0] store_by_case;
  logic [2:0] full_by_case;
  logic [2:0] duplicate_by_case;
  logic [2:0] late_by_case;
  logic [2:0] outside_by_case;
  logic [2:0] item_valid_by_case;
  rsq_out_t [2:0] item_by_case;
  logic [1:0] pick;
  // The timer push and the assertions read a few fields of the selected states.
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_state_t cur;
  ctx_state_t ns;
  /* verilator lint_on UNUSEDSIGNAL */
  logic do_release;
  logic is_full;
  logic is_duplicate;
  logic is_late;
  logic is_outside;
  logic a_item_valid;
  rsq_out_t a_item;

  always_comb begin
    if (a2_on_p) cur_off_lane = p_state;
    else if (last_wr_valid_q && last_wr_ctx_q == a2_q.ctx) cur_off_lane = last_wr_state_q;
    else cur_off_lane = a2_state_q;
  end

  assign cur_by_case = {c_after_by_hit[1], c_after_by_hit[0], cur_off_lane};
  assign hit_arrival_by_case = {1'b0, l_hit_arrival_miss, 1'b0};
  assign issue_by_case = {issue_on_c, 1'b0};

  for (genvar k = 0; k < 3; k++) begin : g_classify
    chb_reseq_classify u_classify (
      .rx_live_i      (infer_live_q),
      .valid_i        (a2_valid_q),
      .op_i           (a2_q),
      .cur_i          (cur_by_case[k]),
      .cur_off_lane_i (cur_off_lane),
      .on_lane_i      (k != OffLane),
      .hit_arrival_i  (hit_arrival_by_case[k]),
      .issue_on_lane_i(issue_by_case[k]),
      .ins_found_i    (ins_found),
      .ins_room_i     (ins_room),
      .ns_o           (ns_by_case[k]),
      .need_lane_o    (need_lane_by_case[k]),
      .release_o      (release_by_case[k]),
      .store_o        (store_by_case[k]),
      .full_o         (full_by_case[k]),
      .duplicate_o    (duplicate_by_case[k]),
      .late_o         (late_by_case[k]),
      .outside_o      (outside_by_case[k]),
      .item_valid_o   (item_valid_by_case[k]),
      .item_o         (item_by_case[k])
    );
  end

  assign pick = !a2_on_c ? 2'(OffLane) : (l_hit_table ? 2'(LaneHit) : 2'(LaneMiss));
  assign cur = cur_by_case[pick];
  assign lane_ns = l_hit_table ? ns_by_case[LaneHit] : ns_by_case[LaneMiss];
  assign lane_need = l_hit_table ? need_lane_by_case[LaneHit] : need_lane_by_case[LaneMiss];
  assign ns = ns_by_case[pick];
  assign need_lane = need_lane_by_case[OffLane];
  assign do_release = release_by_case[pick];
  assign do_store = store_by_case[pick];
  assign is_full = full_by_case[pick];
  assign is_duplicate = duplicate_by_case[pick];
  assign is_late = late_by_case[pick];
  assign is_outside = outside_by_case[pick];
  assign a_item_valid = item_valid_by_case[pick];
  assign a_item = item_by_case[pick];

  assign timer_push = a2_valid_q && ns.timer && !(cur.timer && a2_q.kind != OpTimer);

  // OUTPUT QUEUE
  logic [SkipCountW-1:0] skip_count;

  chb_reseq_out #(
    .Depth(OutDepth)
  ) u_out (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lane_valid_i (l_item_valid),
    .lane_item_i  (l_item),
    .arr_valid_i  (a_item_valid),
    .arr_item_i   (a_item),
    .count_o      (out_count),
    .out_valid_o  (out_valid_o),
    .out_ready_i  (out_ready_i),
    .out_o        (out_o),
    .done_valid_o (done_valid_o),
    .done_o       (done_o),
    .skip_count_o (skip_count)
  );

  // COUNTERS
  always_comb begin
    ev_o = '0;
    ev_o.duplicate = is_duplicate;
    ev_o.late = is_late;
    ev_o.out_of_window = is_outside;
    ev_o.stash_full = is_full;
    ev_o.gap_skip = skip_count;
  end

  // ASSERTIONS
  `CHB_ASSERT(a_highest_in_window, a2_valid_q |-> SeqW'(ns.highest - ns.next + 1'b1) <= Window)
  `CHB_ASSERT(a_skip_ahead, a2_valid_q && ns.skip |-> ahead(ns.skip_to, ns.next))
  `CHB_ASSERT(a_timer_queued, a2_valid_q && a2_q.kind == OpTimer |-> cur.timer)
  `CHB_ASSERT(a_one_arrival_outcome, a2_valid_q && a2_q.kind == OpArrival |-> $onehot
                                     ({l_hit_arrival, do_release, do_store, is_full, is_duplicate,
                                       is_late, is_outside}))
  `CHB_ASSERT(a_skip_needs_count, a2_valid_q && !a2_on_c && ns.skip |-> ns.count != '0)
  `CHB_ASSERT(a_skip_had_count, a2_valid_q && !a2_on_c && cur.skip |-> cur.count != '0)
  `CHB_ASSERT_KNOWN(a_arr_ready_known, arr_ready_o)
  `CHB_ASSERT_KNOWN(a_a2_known, a2_valid_q ? {a2_q.ctx, a2_q.seq, cur.next, cur.count} : '0)

`ifndef SYNTHESIS
  // RELEASE ORDER AND STORED COUNT
  // Shadow copies in simulation only: releases and skips of a context must continue from
  // where the last one ended, and the forwarded count must match every store and every
  // release from the table.
  logic [SeqW-1:0] shadow_next_q[NumContexts];
  int unsigned shadow_count_q[NumContexts];
  logic a_jump;

  assign a_jump = a_item_valid && a_item.kind == RsqGap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumContexts; i++) begin
        shadow_next_q[i] <= '0;
        shadow_count_q[i] <= 0;
      end
    end else begin
      if (l_item_valid) shadow_next_q[lk_ctx] <= c_after_l.next;
      if (do_release || a_jump) shadow_next_q[a2_q.ctx] <= ns.next;
      if (do_store) shadow_count_q[a2_q.ctx] <= shadow_count_q[a2_q.ctx] + 1;
      if (l_hit_table) begin
        shadow_count_q[lk_ctx] <= shadow_count_q[lk_ctx] - 1 +
            ((do_store && a2_q.ctx == lk_ctx) ? 1 : 0);
      end
    end
  end

  `CHB_ASSERT(a_lane_in_order, l_item_valid |-> lk_seq_q == shadow_next_q[lk_ctx])
  `CHB_ASSERT(a_release_in_order,
              do_release |-> a2_q.seq == ((l_item_valid && a2_on_c) ? c_after_l.next :
                                          shadow_next_q[a2_q.ctx]))
  `CHB_ASSERT(a_jump_in_order, a_jump |-> cur.next == shadow_next_q[a2_q.ctx])
  `CHB_ASSERT(
      a_count_conserved,
      a2_valid_q |-> 32'(cur.count) == shadow_count_q[a2_q.ctx] - ((a2_on_c && l_hit_table) ? 1 : 0))
`endif

endmodule
