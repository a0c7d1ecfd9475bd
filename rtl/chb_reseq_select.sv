// Operation select of the resequencer: report, due timer, cascade start, flush or arrival.
module chb_reseq_select
  import chb_pkg::*;
  import chb_reseq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input rsq_cfg_t cfg_i,
  input logic init_done_i,
  input logic space_ok_i,
  input logic start_in_flight_i,
  input logic next_busy_i,  // the lane's next register is taken

  // INPUTS
  input logic arr_valid_i,
  output logic arr_ready_o,
  input rsq_arrival_t arr_i,
  input logic flush_valid_i,
  output logic flush_ready_o,
  input rsq_flush_t flush_i,
  input logic rpt_valid_i,
  output logic rpt_ready_o,
  input rsq_report_t rpt_i,

  // TIMER AND START QUEUES
  input logic timer_push_i,
  input logic start_push_i,
  input logic [CtxW-1:0] push_ctx_i,

  // OPERATION
  output logic valid_o,
  output op_t op_o
);
  `include "chb_assert.svh"

  // CYCLE TIME
  logic [TimeW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // QUEUES
  timer_t timer_push_data;
  logic timer_head_valid;
  timer_t timer_head;
  logic timer_pop;
  logic timer_due;
  logic start_head_valid;
  logic [CtxW-1:0] start_head;
  logic start_pop;
  logic start_go;

  assign timer_push_data = '{ctx: push_ctx_i, start: now_q};

  chb_reseq_queue #(
    .Depth(NumContexts),
    .Width($bits(timer_t))
  ) u_timer_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (timer_push_i),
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
    .push_i      (start_push_i),
    .push_data_i (push_ctx_i),
    .head_valid_o(start_head_valid),
    .head_o      (start_head),
    .pop_i       (start_pop)
  );

  assign timer_due = timer_head_valid &&
      (TimeW'(now_q - timer_head.start) >= TimeW'(cfg_i.gap_timeout));
  assign start_go = start_head_valid && !next_busy_i && !start_in_flight_i;

  // SELECT
  // A flush waits one cycle in a flag so that every ready is taken from registers. A report
  // is always taken into a holding register and goes first in the next cycle. It gives no
  // item, so it needs no output space, and the sender never has to hold it.
  logic flush_wait_q;
  logic rpt_hold_q;
  rsq_report_t rpt_q;
  logic base_ok;

  assign base_ok = init_done_i && space_ok_i && !timer_due && !start_go && !rpt_hold_q;
  assign flush_ready_o = base_ok && flush_wait_q;
  assign rpt_ready_o = init_done_i;
  assign arr_ready_o = base_ok && !flush_wait_q;
  assign timer_pop = init_done_i && space_ok_i && timer_due && !rpt_hold_q;
  assign start_pop = init_done_i && space_ok_i && !timer_due && start_go && !rpt_hold_q;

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
    op_o = '0;
    op_o.kind = OpArrival;
    op_o.ctx = arr_i.ctx;
    op_o.seq = arr_i.seq;
    op_o.handle = arr_i.handle;
    op_o.plane = arr_i.plane;
    op_o.credit = arr_i.credit_cum;
    valid_o = arr_valid_i && arr_ready_o;
    if (rpt_hold_q) begin
      op_o = '0;
      op_o.kind = OpReport;
      op_o.ctx = rpt_q.ctx;
      op_o.seq = rpt_q.next_seq;
      valid_o = 1'b1;
    end else if (timer_pop) begin
      op_o = '0;
      op_o.kind = OpTimer;
      op_o.ctx = timer_head.ctx;
      valid_o = 1'b1;
    end else if (start_pop) begin
      op_o = '0;
      op_o.kind = OpStart;
      op_o.ctx = start_head;
      valid_o = 1'b1;
    end else if (flush_valid_i && flush_ready_o) begin
      op_o = '0;
      op_o.kind = OpFlush;
      op_o.ctx = flush_i.ctx;
      op_o.seq = flush_i.seq;
      valid_o = 1'b1;
    end
  end

  // ASSERTIONS
  `CHB_ASSERT(a_no_accept_in_init, !init_done_i |-> !arr_ready_o && !flush_ready_o && !rpt_ready_o)
  `CHB_ASSERT(a_arr_hold, arr_valid_i && !arr_ready_o |=> arr_valid_i && $stable(arr_i))
  `CHB_ASSERT(a_flush_hold, flush_valid_i && !flush_ready_o |=> flush_valid_i && $stable(flush_i))
  `CHB_ASSERT(a_rpt_hold, rpt_valid_i && !rpt_ready_o |=> rpt_valid_i && $stable(rpt_i))
  `CHB_ASSERT(a_rpt_taken_at_once, rpt_hold_q |-> valid_o && op_o.kind == OpReport)

endmodule
