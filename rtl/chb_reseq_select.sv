// Operation select of the resequencer: arrivals take turns with reports, timers, starts and flushes.
module chb_reseq_select
  import chb_pkg::*;
  import chb_reseq_pkg::*;
#(
  parameter int unsigned RptDepth = 16,
  parameter int unsigned RptInFlight = 5  // reports the engine can send before it sees no room
) (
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
  output logic rpt_room_o,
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

  localparam int unsigned RptCountW = $clog2(RptDepth + 1);
  localparam int unsigned ArrTurns = 2;  // arrivals taken in a row while others wait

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

  // REPORT QUEUE
  // The engine stops sending reports while the queue has less room than the reports it may
  // already have sent, so a kept report always finds a free entry.
  logic rpt_in_ready;
  logic rpt_head_valid;
  rsq_report_t rpt_head;
  logic rpt_pop;
  logic [RptCountW-1:0] rpt_count;

  chb_fifo #(
    .T    (rsq_report_t),
    .Depth(RptDepth)
  ) u_report_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (rpt_valid_i && rpt_ready_o),
    .in_ready_o (rpt_in_ready),
    .in_data_i  (rpt_i),
    .out_valid_o(rpt_head_valid),
    .out_ready_i(rpt_pop),
    .out_data_o (rpt_head),
    .count_o    (rpt_count)
  );

  assign rpt_ready_o = init_done_i && rpt_in_ready;
  assign rpt_room_o = init_done_i && (32'(rpt_count) + RptInFlight <= RptDepth);

  // FLUSH HOLD
  logic flush_hold_q;
  rsq_flush_t flush_q;
  logic flush_pop;

  assign flush_ready_o = init_done_i && !flush_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_hold_q <= 1'b0;
    else if (flush_valid_i && flush_ready_o) flush_hold_q <= 1'b1;
    else if (flush_pop) flush_hold_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (flush_valid_i && flush_ready_o) flush_q <= flush_i;
  end

  // SELECT
  // Other work goes first only once arrivals have had their turns, so an arrival waits at
  // most one cycle for it. A report gives no item and needs no output space.
  logic [1:0] turns_q;  // arrivals taken since other work last went
  logic others_first;
  logic item_work;
  logic other_waiting;
  logic arr_take;
  logic lane_free;
  logic other_take;

  assign others_first = (turns_q == 2'(ArrTurns));
  assign item_work = space_ok_i && (timer_due || start_go || flush_hold_q);
  assign other_waiting = item_work || rpt_head_valid;
  assign arr_ready_o = init_done_i && space_ok_i && !(others_first && other_waiting);
  assign arr_take = arr_valid_i && arr_ready_o;
  assign lane_free = init_done_i && !arr_take;

  assign timer_pop = lane_free && space_ok_i && timer_due;
  assign start_pop = lane_free && space_ok_i && !timer_due && start_go;
  assign flush_pop = lane_free && space_ok_i && !timer_due && !start_go && flush_hold_q;
  assign rpt_pop = lane_free && !item_work && rpt_head_valid;
  assign other_take = timer_pop || start_pop || flush_pop || rpt_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) turns_q <= '0;
    else if (other_take) turns_q <= '0;
    else if (arr_take && !others_first) turns_q <= turns_q + 1'b1;
  end

  always_comb begin
    op_o = '0;
    valid_o = 1'b1;
    if (arr_take) begin
      op_o.kind = OpArrival;
      op_o.ctx = arr_i.ctx;
      op_o.seq = arr_i.seq;
      op_o.handle = arr_i.handle;
      op_o.plane = arr_i.plane;
      op_o.no_evidence = arr_i.no_evidence;
      op_o.credit = arr_i.credit_cum;
    end else if (timer_pop) begin
      op_o.kind = OpTimer;
      op_o.ctx = timer_head.ctx;
    end else if (start_pop) begin
      op_o.kind = OpStart;
      op_o.ctx = start_head;
    end else if (flush_pop) begin
      op_o.kind = OpFlush;
      op_o.ctx = flush_q.ctx;
      op_o.seq = flush_q.seq;
    end else if (rpt_pop) begin
      op_o.kind = OpReport;
      op_o.ctx = rpt_head.ctx;
      op_o.seq = rpt_head.next_seq;
    end else begin
      valid_o = 1'b0;
    end
  end

  // ASSERTIONS
  `CHB_ASSERT(a_no_accept_in_init, !init_done_i |-> !arr_ready_o && !flush_ready_o && !rpt_ready_o)
  `CHB_ASSERT(a_arr_hold, arr_valid_i && !arr_ready_o |=> arr_valid_i && $stable(arr_i))
  `CHB_ASSERT(a_flush_hold, flush_valid_i && !flush_ready_o |=> flush_valid_i && $stable(flush_i))
  `CHB_ASSERT(a_rpt_hold, rpt_valid_i && !rpt_ready_o |=> rpt_valid_i && $stable(rpt_i))
  `CHB_ASSERT(a_one_operation, $onehot0({arr_take, timer_pop, start_pop, flush_pop, rpt_pop}))
  `CHB_ASSERT(a_turns_range, turns_q <= 2'(ArrTurns))
  `CHB_ASSERT(a_arrival_wait_one, arr_valid_i && !arr_ready_o && space_ok_i && init_done_i
                                  |-> other_take)
  `CHB_ASSERT(a_arrival_next, arr_valid_i && !arr_ready_o && space_ok_i && init_done_i
                              |=> arr_ready_o || !space_ok_i)
  `CHB_ASSERT(a_other_served, other_waiting && init_done_i && !other_take |-> arr_take)
  `CHB_COVER(c_report_queue_no_room, init_done_i && !rpt_room_o)
  `CHB_COVER(c_arrival_waits_for_other, arr_valid_i && others_first && other_take)

endmodule
