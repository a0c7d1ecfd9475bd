// Resequencer in its in-order form: each context releases only its next expected cell.
module chb_reseq
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  // Gap timeout and the receive-live mask drive loss recovery, which this form does not have.
  /* verilator lint_off UNUSEDSIGNAL */
  input rsq_cfg_t cfg_i,
  input logic [NumPlanes-1:0] rx_live_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic arr_valid_i,
  output logic arr_ready_o,
  input rsq_arrival_t arr_i,
  output logic out_valid_o,
  input logic out_ready_i,
  output rsq_out_t out_o,
  output logic done_valid_o,
  output seq_done_t done_o,
  output logic init_done_o,
  output rsq_ev_t ev_o
);
  `include "chb_assert.svh"

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth) + 1;
  localparam logic [SeqW-1:0] Window = SeqW'(SeqWindow);
  localparam logic [SeqW-1:0] LateFrom = SeqW'((1 << SeqW) - SeqWindow);

  // Loss inference, the stored-cell count and gap timers add fields here.
  typedef struct packed {
    logic [SeqW-1:0] highest;  // highest in-window sequence seen
    logic [SeqW-1:0] next;
  } ctx_state_t;

  localparam int unsigned StateW = $bits(ctx_state_t);
  localparam ctx_state_t StateAfterReset = '{highest: '1, next: '0};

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

  // ARRIVAL AND CONTEXT READ
  logic accept;
  logic s1_valid_q;
  // The arrival plane feeds loss inference, which this form does not have.
  /* verilator lint_off UNUSEDSIGNAL */
  rsq_arrival_t s1_arr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OutCountW-1:0] out_count;

  assign arr_ready_o = init_done_q && ((32'(out_count) + 32'(s1_valid_q)) < OutDepth);
  assign accept = arr_valid_i && arr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= accept;
  end

  always_ff @(posedge clk_i) begin
    if (accept) s1_arr_q <= arr_i;
  end

  // CONTEXT RAM
  logic ram_wr_en;
  logic [CtxW-1:0] ram_wr_addr;
  ctx_state_t ram_wr_data;
  ctx_state_t ram_rd_data;

  chb_ram_1r1w #(
    .Words(NumContexts),
    .Width(StateW)
  ) u_ctx_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (accept),
    .rd_addr_i(arr_i.ctx),
    .rd_data_o(ram_rd_data),
    .wr_en_i  (ram_wr_en),
    .wr_addr_i(ram_wr_addr),
    .wr_data_i(ram_wr_data)
  );

  // FORWARDING
  // The read for an arrival overlaps the write of the one before it, so the last write is
  // held one cycle and replaces the RAM data when the contexts match.
  logic held_valid_q;
  logic [CtxW-1:0] held_ctx_q;
  ctx_state_t held_state_q;
  ctx_state_t current;

  assign current = (held_valid_q && held_ctx_q == s1_arr_q.ctx) ? held_state_q : ram_rd_data;

  // CLASSIFY
  logic [SeqW-1:0] distance;
  logic [SeqW-1:0] above_highest;
  logic release_cell;
  logic late_cell;
  logic outside_cell;
  logic ahead_cell;
  logic in_window;
  ctx_state_t updated;

  assign distance = s1_arr_q.seq - current.next;
  assign above_highest = s1_arr_q.seq - current.highest;
  assign release_cell = (distance == '0);
  assign late_cell = (distance >= LateFrom);
  assign in_window = (distance < Window);
  assign ahead_cell = in_window && !release_cell;
  assign outside_cell = !in_window && !late_cell;

  always_comb begin
    updated = current;
    if (release_cell) updated.next = current.next + 1'b1;
    if (in_window && above_highest != '0 && !above_highest[SeqW-1]) updated.highest = s1_arr_q.seq;
  end

  assign ram_wr_en = !init_done_q || s1_valid_q;
  assign ram_wr_addr = init_done_q ? s1_arr_q.ctx : init_ctx_q;
  assign ram_wr_data = init_done_q ? updated : StateAfterReset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_valid_q <= 1'b0;
    else held_valid_q <= s1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      held_ctx_q <= s1_arr_q.ctx;
      held_state_q <= updated;
    end
  end

  // OUTPUT QUEUE
  rsq_out_t s1_out;
  logic out_push_ready;

  always_comb begin
    s1_out.kind = release_cell ? RsqRelease : RsqDrop;
    s1_out.ctx = s1_arr_q.ctx;
    s1_out.handle = s1_arr_q.handle;
  end

  chb_fifo #(
    .T    (rsq_out_t),
    .Depth(OutDepth)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (s1_valid_q),
    .in_ready_o (out_push_ready),
    .in_data_i  (s1_out),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_o),
    .count_o    (out_count)
  );

  // RELEASE NOTICE AND COUNTERS
  logic done_valid_q;
  seq_done_t done_q;
  rsq_ev_t ev_d;
  rsq_ev_t ev_q;

  // Every cell behind next was released once, as this form never skips, but a resent copy
  // cannot be told from a cell of an earlier stream, so all of them count as late.
  always_comb begin
    ev_d = '0;
    ev_d.late = s1_valid_q && late_cell;
    ev_d.out_of_window = s1_valid_q && outside_cell;
    ev_d.ahead_drop = s1_valid_q && ahead_cell;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      ev_q <= '0;
    end else begin
      done_valid_q <= s1_valid_q && release_cell;
      ev_q <= ev_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && release_cell) begin
      done_q.ctx <= s1_arr_q.ctx;
      done_q.skipped <= 1'b0;
      done_q.credit_cum <= s1_arr_q.credit_cum;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign ev_o = ev_q;

  // ASSERTIONS
  `CHB_ASSERT(a_no_accept_in_init, !init_done_q |-> !arr_ready_o)
  `CHB_ASSERT(a_push_has_room, s1_valid_q |-> out_push_ready)
  `CHB_ASSERT(a_arr_hold, arr_valid_i && !arr_ready_o |=> arr_valid_i && $stable(arr_i))
  `CHB_ASSERT(a_out_hold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `CHB_ASSERT(a_one_class,
              s1_valid_q |-> $onehot({release_cell, late_cell, outside_cell, ahead_cell}))
  `CHB_ASSERT(a_highest_in_window,
              s1_valid_q |-> SeqW'(updated.highest - updated.next + 1'b1) <= Window)
  `CHB_ASSERT(a_no_gap_kind, out_valid_o |-> out_o.kind != RsqGap)
  `CHB_ASSERT_KNOWN(a_arr_valid_known, arr_valid_i)
  `CHB_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `CHB_ASSERT_KNOWN(a_done_valid_known, done_valid_o)
  `CHB_ASSERT_KNOWN(a_s1_known, s1_valid_q ? {s1_arr_q.ctx, s1_arr_q.seq, current} : '0)

endmodule
