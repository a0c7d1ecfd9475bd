// Lookup lane of the resequencer: the cascade context, its lookups and the lane handover.
module chb_reseq_lane
  import chb_pkg::*;
  import chb_reseq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic space_ok_i,

  // CLASSIFY STAGE
  input logic a2_valid_i,
  // The arrival plane of the classified operation is not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  input op_t a2_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic a2_found_i,
  input ctx_state_t ns_i,  // outcome of an operation on another context
  input logic need_lane_i,
  input ctx_state_t lane_ns_i,  // outcome of an operation on the lane context
  input logic lane_need_i,
  output logic a2_on_lane_o,
  output logic a2_on_next_o,
  output logic hit_arrival_o,
  output logic miss_arrival_o,  // the lane takes this arrival if the table misses
  output logic [1:0] issue_on_lane_o,  // a lookup of the lane context, after a miss and a hit
  output ctx_state_t lane_state_o,  // lane context after this cycle's compare
  output ctx_state_t [1:0] lane_states_o,  // the same after a miss and a hit
  output ctx_state_t next_state_o,
  output logic next_busy_o,

  // TABLE LOOKUP PORT
  output logic lk_issue_o,
  output logic [CtxW-1:0] lk_ctx_o,
  output logic [SeqW-1:0] lk_seq_o,
  input logic tbl_hit_i,
  input logic [HandleW-1:0] tbl_handle_i,
  input logic [31:0] tbl_credit_i,
  output logic lk_valid_o,
  output logic hit_table_o,
  output logic [SeqW-1:0] lk_seq_q_o,

  // CONTEXT WRITE AND START QUEUE
  output logic ctx_wr_en_o,
  output logic [CtxW-1:0] ctx_wr_ctx_o,
  output ctx_state_t ctx_wr_state_o,
  output logic start_push_o,

  // LANE ITEM
  output logic item_valid_o,
  output rsq_out_t item_o
);
  `include "chb_assert.svh"

  // CASCADE CONTEXT
  // The lane works on one context, whose state lives in these registers while the lane
  // holds it. Its RAM word is stale until another context takes the lane.
  logic lk_valid_q;
  logic [SeqW-1:0] lk_seq_q;
  logic c_own_q;
  logic [CtxW-1:0] c_ctx_q;
  ctx_state_t c_state_q;
  logic c_want_q;  // a lookup of next expected is to be issued
  logic p_own_q;  // next context for the lane
  logic [CtxW-1:0] p_ctx_q;
  ctx_state_t p_state_q;

  // COMPARE
  // The lane acts first in a cycle. An arrival of the compared key in its classify stage
  // is a hit, since the table cannot hold it yet.
  // Every outcome is worked out for a table miss and for a table hit side by side, and
  // the compare of the table only selects one at the end. The table answer arrives late,
  // so nothing but this select lies after it.
  logic a2_arrival;
  logic a2_on_c;
  logic a2_on_p;
  logic hit_table;
  logic hit_arrival_miss;
  logic [1:0] hit_arrival_by;
  logic [1:0] miss_skip_by;
  logic [1:0] jump_run_by;
  logic [1:0] skip_one_by;
  logic [1:0] step_by;
  logic [1:0] more_by;
  logic [1:0] issue_req_by;
  logic [1:0] lk_issue_by;
  ctx_state_t [1:0] c_after_by;
  logic hit_arrival;
  logic jump_run;
  logic skip_one;
  logic step;
  logic issue_req;
  logic lk_issue;
  logic c_free;
  ctx_state_t c_after;
  rsq_out_t item;

  assign a2_arrival = a2_valid_i && (a2_i.kind == OpArrival);
  assign a2_on_c = a2_valid_i && c_own_q && (c_ctx_q == a2_i.ctx);
  assign a2_on_p = a2_valid_i && p_own_q && (p_ctx_q == a2_i.ctx);
  assign hit_table = lk_valid_q && tbl_hit_i;
  assign hit_arrival_miss = lk_valid_q && a2_arrival && a2_on_c && (a2_i.seq == lk_seq_q) &&
      !a2_found_i;

  // With nothing stored, a missed skip ends in one step at its target. The lookup of the
  // following number is issued speculatively and dropped by the next cycle's validity
  // when this one misses. A cascade with nothing left stored and no skip ends here,
  // without a lookup that must miss.
  for (genvar h = 0; h < 2; h++) begin : g_by_hit
    logic table_hit;

    assign table_hit = lk_valid_q && (h == 1);
    assign hit_arrival_by[h] = (h == 0) && hit_arrival_miss;
    assign miss_skip_by[h] = lk_valid_q && !table_hit && !hit_arrival_by[h] && c_state_q.skip;
    assign jump_run_by[h] = miss_skip_by[h] && (c_state_q.count == '0);
    assign skip_one_by[h] = miss_skip_by[h] && !jump_run_by[h];
    assign step_by[h] = table_hit || hit_arrival_by[h] || skip_one_by[h];

    always_comb begin
      c_after_by[h] = c_state_q;
      if (step_by[h]) c_after_by[h] = advance(c_state_q);
      if (table_hit) c_after_by[h].count = c_state_q.count - 1'b1;
      if (jump_run_by[h]) c_after_by[h] = jump(c_state_q);
    end

    assign more_by[h] = (table_hit ? (c_state_q.count > CountW'(1)) : (c_state_q.count != '0))
        || (c_state_q.skip && c_state_q.skip_to != c_state_q.next + 1'b1);
    assign issue_req_by[h] = (step_by[h] && more_by[h]) || c_want_q;
    assign lk_issue_by[h] = issue_req_by[h] && space_ok_i;
  end

  assign hit_arrival = hit_arrival_by[hit_table];
  assign jump_run = jump_run_by[hit_table];
  assign skip_one = skip_one_by[hit_table];
  assign step = step_by[hit_table];
  assign c_after = c_after_by[hit_table];
  assign issue_req = issue_req_by[hit_table];
  assign lk_issue = lk_issue_by[hit_table];

  always_comb begin
    item = '0;
    item.ctx = c_ctx_q;
    if (jump_run) begin
      item = gap_item(c_ctx_q, c_state_q.skip_to - c_state_q.next - 1'b1);
    end else if (skip_one) begin
      item = gap_item(c_ctx_q, '0);
    end else begin
      item.kind = RsqRelease;
      item.handle = hit_table ? tbl_handle_i : a2_i.handle;
      item.credit_cum = hit_table ? tbl_credit_i : a2_i.credit;
    end
  end

  // The lane is handed over only in a cycle without an item, so the write-back takes the
  // state from registers and not from this cycle's compare, which would not meet timing.
  assign c_free = !step && !jump_run && !c_want_q;

  // LANE HANDOVER
  // A context that needs the lane while it is busy waits in the next register, and moves
  // to the lane once the lane is free. The old lane context is written back in that
  // cycle, so the move waits while the classified operation writes the RAM itself.
  logic a2_elsewhere;
  logic self_write;
  logic take_lane;
  logic move_next;
  logic to_next;
  logic start_push;

  assign a2_elsewhere = a2_valid_i && !a2_on_c && !a2_on_p;
  assign self_write = a2_elsewhere && !need_lane_i;
  assign take_lane = a2_elsewhere && need_lane_i && c_free && !p_own_q;
  assign move_next = c_free && p_own_q && !a2_on_c && !self_write;
  assign to_next = a2_elsewhere && need_lane_i && !take_lane && (!p_own_q || move_next);
  assign start_push = a2_elsewhere && need_lane_i && !take_lane && !to_next &&
      (!ns_i.start || a2_i.kind == OpStart);

  // Context write: the classified context, or the old lane context when it is replaced.
  always_comb begin
    ctx_wr_en_o = 1'b0;
    ctx_wr_ctx_o = a2_i.ctx;
    ctx_wr_state_o = ns_i;
    if (start_push) ctx_wr_state_o.start = 1'b1;
    if (take_lane || move_next) begin
      ctx_wr_en_o = c_own_q;
      ctx_wr_ctx_o = c_ctx_q;
      ctx_wr_state_o = c_state_q;
    end else if (a2_elsewhere && !to_next) begin
      ctx_wr_en_o = 1'b1;
    end
  end

  // LANE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
      c_own_q <= 1'b0;
      c_want_q <= 1'b0;
      p_own_q <= 1'b0;
    end else begin
      lk_valid_q <= lk_issue;
      if (take_lane || move_next) c_own_q <= 1'b1;
      c_want_q <= !lk_issue && (issue_req || (a2_on_c && lane_need_i) || take_lane || move_next);
      if (to_next) p_own_q <= 1'b1;
      else if (move_next) p_own_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_issue) lk_seq_q <= lk_seq_o;
    if (take_lane) begin
      c_ctx_q <= a2_i.ctx;
      c_state_q <= ns_i;
    end else if (move_next) begin
      c_ctx_q <= p_ctx_q;
      c_state_q <= a2_on_p ? ns_i : p_state_q;
    end else if (a2_on_c) begin
      c_state_q <= lane_ns_i;
    end else begin
      c_state_q <= c_after;
    end
    if (to_next) begin
      p_ctx_q <= a2_i.ctx;
      p_state_q <= ns_i;
    end else if (a2_on_p) begin
      p_state_q <= ns_i;
    end
  end

  // OUTPUTS
  assign a2_on_lane_o = a2_on_c;
  assign a2_on_next_o = a2_on_p;
  assign hit_arrival_o = hit_arrival;
  assign miss_arrival_o = hit_arrival_miss;
  assign issue_on_lane_o = {a2_on_c && lk_issue_by[1], a2_on_c && lk_issue_by[0]};
  assign lane_state_o = c_after;
  assign lane_states_o = c_after_by;
  assign next_state_o = p_state_q;
  assign next_busy_o = p_own_q;
  assign lk_issue_o = lk_issue;
  assign lk_ctx_o = c_ctx_q;
  assign lk_seq_o = step ? lk_seq_q + 1'b1 : c_state_q.next;
  assign lk_valid_o = lk_valid_q;
  assign hit_table_o = hit_table;
  assign lk_seq_q_o = lk_seq_q;
  assign start_push_o = start_push;
  assign item_valid_o = step || jump_run;
  assign item_o = item;

  // ASSERTIONS
  `CHB_ASSERT(a_next_not_lane, p_own_q |-> c_own_q && p_ctx_q != c_ctx_q)
  `CHB_ASSERT(a_lookup_at_next, lk_valid_q |-> c_own_q && lk_seq_q == c_state_q.next)
  `CHB_ASSERT(a_count_positive, hit_table |-> c_state_q.count != '0)
  `CHB_ASSERT(a_next_has_work, p_own_q |-> p_state_q.count != '0 || p_state_q.skip)
  `CHB_ASSERT(a_jump_ahead, jump_run |-> ahead(c_state_q.skip_to, c_state_q.next))
  `CHB_ASSERT(a_one_lane_outcome, $onehot0({hit_table, hit_arrival, skip_one, jump_run}))

endmodule
