// Report triggers, hold-off, refresh sweep and report read stream of the credit unit.
module chb_credit_report
  import chb_pkg::*;
  import chb_credit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input glb_cfg_t glb_i,
    input ctrl_cfg_t cfg_i,
    input logic [AdapterIdW-1:0] self_id_i,
    input logic [TimeW-1:0] now_i,

    // LANE RESULTS
    input logic o2_valid_i,
    input credit_op_e o2_op_i,
    input logic [VoqW-1:0] o2_voq_i,
    input seq_state_t o2_seq_i,
    input credit_state_t o2_cred_i,
    input credit_eval_t o2_eval_i,
    input logic o2_force_i,
    input logic o2_last_i,
    input logic u2_valid_i,
    input logic [VoqW-1:0] u2_voq_i,
    input credit_state_t u2_cred_i,
    input credit_eval_t u2_eval_i,

    // READ STREAM TO THE CREDIT LANE
    input logic report_taken_i,
    output logic rd_active_o,
    output logic [VoqW-1:0] rd_voq_o,
    output logic rd_last_o,

    // CONTROL-CELL ENGINE
    output logic rpt_pend_valid_o,
    output logic [AdapterW-1:0] rpt_pend_dest_o,
    output logic rpt_pend_urgent_o,
    input logic rpt_rd_valid_i,
    input logic [AdapterW-1:0] rpt_rd_dest_i,
    output logic rpt_msg_valid_o,
    output logic rpt_msg_last_o,
    output ctrl_msg_t rpt_msg_o
);
  `include "chb_assert.svh"

  localparam int unsigned HoldoffDepth = 16;

  typedef struct packed {
    logic [VoqW-1:0]  voq;
    logic [TimeW-1:0] due;
  } holdoff_t;

  function automatic logic [AdapterW-1:0] dest_of(input logic [VoqW-1:0] voq);
    return AdapterW'(voq >> ClassW);
  endfunction

  // Per destination and class, so a destination's row is read by its own index
  typedef logic [NumAdapters-1:0][NumClasses-1:0] voq_map_t;

  voq_map_t rpt_voq_q, rpt_voq_d;  // report owed to the destination
  voq_map_t refresh_q, refresh_d;
  logic [NumVoqs-1:0] held_q, held_d;  // waiting in the hold-off queue
  logic [NumAdapters-1:0] dest_urg_q, dest_urg_d;
  logic [NumAdapters-1:0] dest_norm_q, dest_norm_d;

  // READ STREAM
  logic rd_active_q;
  logic [AdapterW-1:0] rd_dest_q;
  logic [NumClasses-1:0] rd_mask_q;
  logic [NumClasses-1:0] rd_mask_d;
  logic rd_active_d;
  logic [NumClasses-1:0] rd_mask_new;
  logic [ClassW-1:0] rd_cls;
  logic rd_last;

  assign rd_mask_new = rpt_voq_q[rpt_rd_dest_i];

  always_comb begin
    rd_cls = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (rd_mask_q[c]) rd_cls = ClassW'(c);
    end
    rd_last = (rd_mask_q & ~(NumClasses'(1) << rd_cls)) == '0;
  end

  assign rd_active_o = rd_active_q;
  assign rd_voq_o = {rd_dest_q, rd_cls};
  assign rd_last_o = rd_last;

  // REPORT NEEDS
  logic u_need;
  logic o_need;

  assign u_need = u2_valid_i && u2_eval_i.need;
  assign o_need = o2_valid_i && (((o2_op_i == OpGrant || o2_op_i == OpFlush)
                && (o2_eval_i.need || o2_force_i)) || (o2_op_i == OpResync && o2_force_i));

  // HOLD-OFF QUEUE
  logic hold_push;
  logic hold_in_ready;
  holdoff_t hold_in;
  logic hold_out_valid;
  holdoff_t hold_out;
  logic hold_pop;
  logic [TimeW-1:0] hold_wait;
  logic [$clog2(HoldoffDepth):0] unused_hold_count;

  assign hold_wait = now_i - hold_out.due;
  assign hold_pop  = hold_out_valid && !hold_wait[TimeW-1];

  chb_fifo #(
      .T    (holdoff_t),
      .Depth(HoldoffDepth)
  ) u_holdoff_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hold_push),
      .in_ready_o (hold_in_ready),
      .in_data_i  (hold_in),
      .out_valid_o(hold_out_valid),
      .out_ready_i(hold_pop),
      .out_data_o (hold_out),
      .count_o    (unused_hold_count)
  );

  // REFRESH SWEEP
  logic [TimeW-1:0] refresh_cnt_q;
  logic [AdapterW-1:0] refresh_ptr_q;
  logic refresh_step;
  logic [AdapterW:0] dest_count;
  logic [NumClasses-1:0] refresh_mask;

  assign dest_count = (glb_i.adapter_count == '0 || glb_i.adapter_count > 9'(NumAdapters))
                    ? (AdapterW + 1)'(NumAdapters) : (AdapterW + 1)'(glb_i.adapter_count);
  assign refresh_step = glb_i.enable && (cfg_i.refresh != '0)
                      && (refresh_cnt_q >= cfg_i.refresh - 16'd1);
  assign refresh_mask = refresh_q[refresh_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_cnt_q <= '0;
      refresh_ptr_q <= '0;
    end else begin
      refresh_cnt_q <= refresh_step ? '0 : refresh_cnt_q + 1'b1;
      if (refresh_step) begin
        refresh_ptr_q <= ((AdapterW + 1)'(refresh_ptr_q) + 1'b1 >= dest_count)
                       ? '0 : refresh_ptr_q + 1'b1;
      end
    end
  end

  // PENDING DESTINATIONS TO THE ENGINE
  logic urg_any;
  logic [AdapterW-1:0] urg_pick;
  logic norm_any;
  logic [AdapterW-1:0] norm_pick;

  chb_ctrl_pick #(
      .Width(NumAdapters)
  ) u_urg_pick (
      .req_i  (dest_urg_q),
      .start_i('0),
      .valid_o(urg_any),
      .index_o(urg_pick)
  );

  chb_ctrl_pick #(
      .Width(NumAdapters)
  ) u_norm_pick (
      .req_i  (dest_norm_q),
      .start_i('0),
      .valid_o(norm_any),
      .index_o(norm_pick)
  );

  // FLAG UPDATES
  logic [ClassW-1:0] o2_cls;
  logic [ClassW-1:0] u2_cls;
  logic [ClassW-1:0] hold_cls;
  logic pend_valid_d;
  logic [AdapterW-1:0] pend_dest_d;
  logic pend_urgent_d;

  // Whether a VOQ leaving the hold-off queue still owes its report, as the flag updates
  // below leave it. Built beside them, so the pop does not wait for their result.
  logic hold_owed;

  assign hold_owed = (rpt_voq_q[dest_of(
      hold_out.voq
  )][hold_cls] && !(rpt_rd_valid_i && rpt_rd_dest_i == dest_of(
      hold_out.voq
  ))) || (u_need && u2_voq_i == hold_out.voq) || (o_need && o2_voq_i == hold_out.voq) ||
      (refresh_step && refresh_ptr_q == dest_of(
      hold_out.voq
  ) && refresh_mask[hold_cls]);
  assign o2_cls = o2_voq_i[ClassW-1:0];
  assign u2_cls = u2_voq_i[ClassW-1:0];
  assign hold_cls = hold_out.voq[ClassW-1:0];

  always_comb begin
    rpt_voq_d = rpt_voq_q;
    refresh_d = refresh_q;
    held_d = held_q;
    dest_urg_d = dest_urg_q;
    dest_norm_d = dest_norm_q;
    hold_push = 1'b0;
    hold_in = '0;
    rd_active_d = rd_active_q;
    rd_mask_d = rd_mask_q;
    pend_valid_d = 1'b0;
    pend_dest_d = '0;
    pend_urgent_d = 1'b0;

    // Clears come first so that a set in the same cycle is never lost.
    if (urg_any) begin
      pend_valid_d = 1'b1;
      pend_dest_d = urg_pick;
      pend_urgent_d = 1'b1;
      dest_urg_d[urg_pick] = 1'b0;
    end else if (norm_any) begin
      pend_valid_d = 1'b1;
      pend_dest_d = norm_pick;
      dest_norm_d[norm_pick] = 1'b0;
    end

    if (rpt_rd_valid_i) begin
      rpt_voq_d[rpt_rd_dest_i] = '0;
      dest_urg_d[rpt_rd_dest_i] = 1'b0;
      dest_norm_d[rpt_rd_dest_i] = 1'b0;
      rd_active_d = (rd_mask_new != '0);
      rd_mask_d = rd_mask_new;
    end else if (report_taken_i) begin
      rd_mask_d[rd_cls] = 1'b0;
      rd_active_d = !rd_last;
    end

    if (refresh_step) begin
      refresh_d[refresh_ptr_q] = '0;
      rpt_voq_d[refresh_ptr_q] = rpt_voq_d[refresh_ptr_q] | refresh_mask;
      if (refresh_mask != '0) dest_norm_d[refresh_ptr_q] = 1'b1;
    end

    // A later refresh carries the new next_seq, so the destination learns of a lost last cell.
    if (o2_valid_i && (o2_op_i == OpDep || o2_op_i == OpFlush))
      refresh_d[dest_of(o2_voq_i)][o2_cls] = 1'b1;
    if (o2_valid_i && o2_op_i == OpReport && o2_eval_i.dem_nz)
      refresh_d[dest_of(o2_voq_i)][o2_cls] = 1'b1;

    // Report triggers. A VOQ that leaves the hold-off queue in this cycle is flagged by
    // its pop, so it is not queued again.
    if (hold_pop) held_d[hold_out.voq] = 1'b0;
    if (u_need) begin
      rpt_voq_d[dest_of(u2_voq_i)][u2_cls] = 1'b1;
      refresh_d[dest_of(u2_voq_i)][u2_cls] = 1'b1;
      if (u2_eval_i.urgent) begin
        dest_urg_d[dest_of(u2_voq_i)] = 1'b1;
      end else if (u2_eval_i.gap_ok) begin
        dest_norm_d[dest_of(u2_voq_i)] = 1'b1;
      end else if (!held_q[u2_voq_i]) begin
        if (hold_in_ready) begin
          hold_push = 1'b1;
          hold_in.voq = u2_voq_i;
          hold_in.due = u2_cred_i.rep_time + {4'd0, cfg_i.report_gap, 4'd0};
          held_d[u2_voq_i] = 1'b1;
        end else begin
          dest_norm_d[dest_of(u2_voq_i)] = 1'b1;
        end
      end
    end
    if (o_need) begin
      rpt_voq_d[dest_of(o2_voq_i)][o2_cls] = 1'b1;
      refresh_d[dest_of(o2_voq_i)][o2_cls] = 1'b1;
      if (o2_eval_i.urgent) begin
        dest_urg_d[dest_of(o2_voq_i)] = 1'b1;
      end else if (o2_eval_i.gap_ok) begin
        dest_norm_d[dest_of(o2_voq_i)] = 1'b1;
      end else if (!held_q[o2_voq_i] && !(hold_push && u2_voq_i == o2_voq_i)) begin
        // Only one push per cycle, so a second one is flagged at once.
        if (!hold_push && hold_in_ready) begin
          hold_push = 1'b1;
          hold_in.voq = o2_voq_i;
          hold_in.due = o2_cred_i.rep_time + {4'd0, cfg_i.report_gap, 4'd0};
          held_d[o2_voq_i] = 1'b1;
        end else begin
          dest_norm_d[dest_of(o2_voq_i)] = 1'b1;
        end
      end
    end
    if (hold_pop && hold_owed) dest_norm_d[dest_of(hold_out.voq)] = 1'b1;
  end

  // REPORT BODY
  report_body_t rpt_body;

  always_comb begin
    rpt_body = '0;
    rpt_body.backlog = o2_cred_i.rep_demand;
    rpt_body.grant_cum = o2_seq_i.applied;
    rpt_body.report_seq = o2_seq_i.report_seq;
    rpt_body.credit_cum = o2_seq_i.cum;
    rpt_body.next_seq = o2_seq_i.seq;
  end

  // REGISTERS
  logic rpt_msg_valid_q;
  logic rpt_msg_last_q;
  ctrl_msg_t rpt_msg_q;
  logic pend_valid_q;
  logic [AdapterW-1:0] pend_dest_q;
  logic pend_urgent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_voq_q <= '0;
      refresh_q <= '0;
      held_q <= '0;
      dest_urg_q <= '0;
      dest_norm_q <= '0;
      rd_active_q <= 1'b0;
      rd_dest_q <= '0;
      rd_mask_q <= '0;
      rpt_msg_valid_q <= 1'b0;
      rpt_msg_last_q <= 1'b0;
      rpt_msg_q <= '0;
      pend_valid_q <= 1'b0;
      pend_dest_q <= '0;
      pend_urgent_q <= 1'b0;
    end else begin
      rpt_voq_q <= rpt_voq_d;
      refresh_q <= refresh_d;
      held_q <= held_d;
      dest_urg_q <= dest_urg_d;
      dest_norm_q <= dest_norm_d;
      rd_active_q <= rd_active_d;
      rd_mask_q <= rd_mask_d;
      if (rpt_rd_valid_i) rd_dest_q <= rpt_rd_dest_i;
      // An empty read is answered by one null message that closes the stream.
      if (rpt_rd_valid_i && rd_mask_new == '0) begin
        rpt_msg_valid_q <= 1'b1;
        rpt_msg_last_q <= 1'b1;
        rpt_msg_q <= '0;
      end else begin
        rpt_msg_valid_q <= o2_valid_i && o2_op_i == OpReport;
        rpt_msg_last_q <= o2_last_i;
        rpt_msg_q.mtype <= MsgReport;
        rpt_msg_q.sender <= self_id_i;
        rpt_msg_q.cls <= ClassIdW'(o2_voq_i[ClassW-1:0]);
        rpt_msg_q.body <= rpt_body;
      end
      pend_valid_q  <= pend_valid_d;
      pend_dest_q   <= pend_dest_d;
      pend_urgent_q <= pend_urgent_d;
    end
  end

  assign rpt_pend_valid_o = pend_valid_q;
  assign rpt_pend_dest_o = pend_dest_q;
  assign rpt_pend_urgent_o = pend_urgent_q;
  assign rpt_msg_valid_o = rpt_msg_valid_q;
  assign rpt_msg_last_o = rpt_msg_last_q;
  assign rpt_msg_o = rpt_msg_q;

  logic unused_bits;
  assign unused_bits = ^{cfg_i, o2_cred_i, o2_eval_i, u2_cred_i, u2_eval_i};

  // ASSERTIONS
  logic o2_report;

  assign o2_report = o2_valid_i && o2_op_i == OpReport;

  `CHB_ASSERT(a_hold_push_room, hold_push |-> hold_in_ready)
  `CHB_ASSERT(a_read_one_at_a_time,
              rpt_rd_valid_i |-> !rd_active_q && !report_taken_i && !o2_report)
  `CHB_ASSERT_KNOWN(a_rd_valid_known, rpt_rd_valid_i)
  `CHB_ASSERT_KNOWN(a_msg_known, rpt_msg_valid_o)

endmodule
