// Request and credit unit: per-VOQ byte credit, dequeue tokens, sequence stamps and reports.
module chb_req_credit
  import chb_pkg::*;
  import chb_credit_pkg::*;
#(
    // Cycles by which the VOQ update of a dequeue leads its departure
    parameter int unsigned DepLag = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input glb_cfg_t glb_i,
    input ctrl_cfg_t cfg_i,
    input logic [AdapterIdW-1:0] self_id_i,

    // VOQ MANAGER
    input logic voq_upd_valid_i,
    input voq_upd_t voq_upd_i,
    input logic flush_valid_i,
    input logic [VoqW-1:0] flush_voq_i,

    // SPRAY SCHEDULER
    input logic dep_valid_i,
    input departure_t dep_i,
    output logic stamp_valid_o,
    output stamp_t stamp_o,
    output logic elig_valid_o,
    output elig_upd_t elig_o,
    output logic [NumVoqs-1:0] credit_idle_o,

    // CONTROL-CELL ENGINE
    input logic grant_valid_i,
    input ctrl_msg_t grant_msg_i,
    output logic rpt_pend_valid_o,
    output logic [AdapterW-1:0] rpt_pend_dest_o,
    output logic rpt_pend_urgent_o,
    input logic rpt_rd_valid_i,
    input logic [AdapterW-1:0] rpt_rd_dest_i,
    output logic rpt_msg_valid_o,
    output logic rpt_msg_last_o,
    output ctrl_msg_t rpt_msg_o,

    // PAIR RESYNC
    input logic rsy_op_valid_i,
    output logic rsy_op_ready_o,
    input rsy_credit_op_t rsy_op_i,
    output logic rsy_res_valid_o,
    output rsy_credit_res_t rsy_res_o,

    // EVENTS
    output logic grant_stale_o,
    output logic grant_over_cap_o
);
  `include "chb_assert.svh"

  localparam int unsigned GrantDepth = 4;

  typedef struct packed {
    logic [VoqW-1:0] voq;
    logic [15:0] count;
    logic sync;
  } grant_in_t;

  // VOQ MANAGER INPUTS
  // Updates and flushes are held DepLag cycles so that the update of a dequeue is taken in
  // the cycle of its departure. The lane then never sees the cell gone while its token and
  // charge are still out.
  logic upd_valid;
  voq_upd_t upd;
  logic flush_valid;
  logic [VoqW-1:0] flush_voq;
  logic upd_next_valid;  // update taken in the next cycle
  logic [VoqW-1:0] upd_next_voq;
  logic early_valid;  // update that stage 1 sees one cycle ahead of the lane, evaluated now
  logic [VoqW-1:0] early_voq;
  logic ahead_valid;  // update taken in the next cycle, other than a flush
  voq_upd_t ahead;

  if (DepLag == 0) begin : g_no_lag
    assign upd_valid = voq_upd_valid_i;
    assign upd = voq_upd_i;
    assign flush_valid = flush_valid_i;
    assign flush_voq = flush_voq_i;
    assign upd_next_valid = 1'b0;
    assign upd_next_voq = '0;
    assign early_valid = voq_upd_valid_i && !flush_valid_i;
    assign early_voq = voq_upd_i.voq;
    assign ahead_valid = 1'b0;
    assign ahead = '0;
  end else begin : g_lag
    logic [DepLag-1:0] upd_valid_q;
    voq_upd_t [DepLag-1:0] upd_q;
    logic [DepLag-1:0] flush_valid_q;
    logic [DepLag-1:0][VoqW-1:0] flush_voq_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        upd_valid_q <= '0;
        upd_q <= '0;
        flush_valid_q <= '0;
        flush_voq_q <= '0;
      end else begin
        upd_valid_q[0] <= voq_upd_valid_i;
        upd_q[0] <= voq_upd_i;
        flush_valid_q[0] <= flush_valid_i;
        flush_voq_q[0] <= flush_voq_i;
        for (int k = 1; k < DepLag; k++) begin
          upd_valid_q[k] <= upd_valid_q[k-1];
          upd_q[k] <= upd_q[k-1];
          flush_valid_q[k] <= flush_valid_q[k-1];
          flush_voq_q[k] <= flush_voq_q[k-1];
        end
      end
    end

    assign upd_valid = upd_valid_q[DepLag-1];
    assign upd = upd_q[DepLag-1];
    if (DepLag == 1) begin : g_next_in
      assign upd_next_valid = voq_upd_valid_i;
      assign upd_next_voq = voq_upd_i.voq;
      assign ahead_valid = 1'b0;
      assign ahead = '0;
    end else begin : g_next_lag
      assign upd_next_valid = upd_valid_q[DepLag-2];
      assign upd_next_voq = upd_q[DepLag-2].voq;
      assign ahead_valid = upd_valid_q[DepLag-2] && !flush_valid_q[DepLag-2];
      assign ahead = upd_q[DepLag-2];
    end
    assign flush_valid = flush_valid_q[DepLag-1];
    assign flush_voq = flush_voq_q[DepLag-1];

    // An evaluation starts from an update DepLag cycles before the lane takes it, so that
    // stage 1 meets it a cycle ahead of the lane and its tokens need not wait for the lag.
    // A flush is left to the lane.
    if (DepLag == 1) begin : g_early_none
      assign early_valid = 1'b0;
      assign early_voq = '0;
    end else if (DepLag == 2) begin : g_early_in
      assign early_valid = voq_upd_valid_i && !flush_valid_i;
      assign early_voq = voq_upd_i.voq;
    end else begin : g_early_lag
      assign early_valid = upd_valid_q[DepLag-3] && !flush_valid_q[DepLag-3];
      assign early_voq = upd_q[DepLag-3].voq;
    end
  end

  // TIME BASE
  logic [TimeW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // GRANT QUEUE
  logic grant_in_ready;
  logic grant_out_valid;
  logic grant_pop;
  grant_in_t grant_in;
  grant_in_t grant_out;
  grant_body_t grant_body;
  logic [$clog2(GrantDepth):0] unused_grant_count;

  assign grant_body = grant_body_t'(grant_msg_i.body);
  assign grant_in.voq = {grant_msg_i.sender[AdapterW-1:0], grant_msg_i.cls[ClassW-1:0]};
  assign grant_in.count = grant_body.grant_cum;
  assign grant_in.sync = grant_body.sync;

  chb_fifo #(
      .T    (grant_in_t),
      .Depth(GrantDepth)
  ) u_grant_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (grant_valid_i),
      .in_ready_o (grant_in_ready),
      .in_data_i  (grant_in),
      .out_valid_o(grant_out_valid),
      .out_ready_i(grant_pop),
      .out_data_o (grant_out),
      .count_o    (unused_grant_count)
  );

  // BACKGROUND PICKERS
  // Candidates are registered for timing. An eval candidate may be stale, which costs one
  // harmless evaluation. A flush candidate is checked against the ops that may have taken
  // its sequence number since it was picked. With no VOQ marked, the eval candidate is the
  // VOQ of the update taken in the next cycle, so a cell that finds credit held gets its
  // token without waiting for the update lane to mark it.
  logic [NumVoqs-1:0] flush_q;  // sequence number owed to a flush
  logic [NumVoqs-1:0] gap_q;  // flush number used up, no cell sent since
  logic [NumVoqs-1:0] dirty_q;  // tokens may be due
  logic flush_any;
  logic [VoqW-1:0] flush_pick;
  logic flush_cand_valid_q;
  logic [VoqW-1:0] flush_cand_q;
  logic eval_any;
  logic [VoqW-1:0] eval_pick;
  logic eval_cand_valid_q;
  logic [VoqW-1:0] eval_cand_q;

  chb_ctrl_pick #(
      .Width(NumVoqs)
  ) u_flush_pick (
      .req_i  (flush_q),
      .start_i('0),
      .valid_o(flush_any),
      .index_o(flush_pick)
  );

  chb_ctrl_pick #(
      .Width(NumVoqs)
  ) u_eval_pick (
      .req_i  (dirty_q),
      .start_i('0),
      .valid_o(eval_any),
      .index_o(eval_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_cand_valid_q <= 1'b0;
      flush_cand_q <= '0;
      eval_cand_valid_q <= 1'b0;
      eval_cand_q <= '0;
    end else begin
      flush_cand_valid_q <= flush_any;
      flush_cand_q <= flush_pick;
      eval_cand_valid_q <= eval_any || upd_next_valid;
      eval_cand_q <= eval_any ? eval_pick : upd_next_voq;
    end
  end

  // CREDIT LANE, STAGE 0: OP SELECT
  logic o1_valid;
  credit_op_e o1_op;
  logic [VoqW-1:0] o1_voq;
  logic o1_take;
  logic o2_valid;
  credit_op_e o2_op;
  logic [VoqW-1:0] o2_voq;
  logic rd_active;
  logic [VoqW-1:0] rd_voq;
  logic rd_last;
  logic flush_ready;
  logic eval_ready;
  credit_op_e o0_op;
  logic o0_early;
  logic [VoqW-1:0] o0_voq;
  logic [15:0] o0_count;
  logic o0_sync;
  logic o0_last;

  assign flush_ready = flush_cand_valid_q
      && !(o1_valid && o1_voq == flush_cand_q && (o1_op == OpDep || o1_op == OpFlush))
      && !(o2_valid && o2_voq == flush_cand_q && o2_op == OpDep);
  assign eval_ready = eval_cand_valid_q && !(o1_valid && o1_voq == eval_cand_q && o1_op == OpEval);

  always_comb begin
    o0_op = OpNone;
    o0_early = 1'b0;
    o0_voq = '0;
    o0_count = '0;
    o0_sync = 1'b0;
    o0_last = 1'b0;
    grant_pop = 1'b0;
    if (dep_valid_i) begin
      o0_op  = OpDep;
      o0_voq = dep_i.voq;
    end else if (grant_out_valid) begin
      o0_op = OpGrant;
      o0_voq = grant_out.voq;
      o0_count = grant_out.count;
      o0_sync = grant_out.sync;
      grant_pop = 1'b1;
    end else if (flush_ready) begin
      o0_op  = OpFlush;
      o0_voq = flush_cand_q;
    end else if (rd_active) begin
      o0_op   = OpReport;
      o0_voq  = rd_voq;
      o0_last = rd_last;
    end else if (rsy_op_valid_i) begin
      o0_op  = OpResync;
      o0_voq = rsy_op_i.voq;
    end else if (eval_ready) begin
      o0_op  = OpEval;
      o0_voq = eval_cand_q;
    end else if (early_valid) begin
      o0_op = OpEval;
      o0_early = 1'b1;
      o0_voq = early_voq;
    end
  end

  // LANES
  seq_state_t o2_seq;
  credit_state_t o2_cred;
  logic [SeqW-1:0] o2_stamp_seq;
  logic o2_stale;
  logic o2_overcap;
  logic o2_force;
  logic o2_last;
  credit_eval_t o2_eval;
  logic u2_valid;
  logic [VoqW-1:0] u2_voq;
  credit_state_t u2_cred;
  credit_eval_t u2_eval;
  logic tok_valid;
  logic [1:0] tok_count;
  logic o2_more;
  logic u2_more;
  logic o2_busy;

  chb_credit_lane #(
      .DepLag(DepLag)
  ) u_lane (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .now_i         (now_q),
      .op_i          (o0_op),
      .op_early_i    (o0_early),
      .op_voq_i      (o0_voq),
      .op_charge_i   (dep_i.charge),
      .op_count_i    (o0_count),
      .op_sync_i     (o0_sync),
      .op_last_i     (o0_last),
      .op_rsy_i      (rsy_op_i),
      .flush_owed_i  (flush_q),
      .upd_valid_i   (upd_valid),
      .upd_i         (upd),
      .ahead_valid_i (ahead_valid),
      .ahead_i       (ahead),
      .void_valid_i  (flush_valid),
      .void_voq_i    (flush_voq),
      .flush_valid_i (flush_valid_i),
      .flush_voq_i   (flush_voq_i),
      .o1_valid_o    (o1_valid),
      .o1_op_o       (o1_op),
      .o1_voq_o      (o1_voq),
      .o1_take_o     (o1_take),
      .o2_valid_o    (o2_valid),
      .o2_op_o       (o2_op),
      .o2_voq_o      (o2_voq),
      .o2_seq_o      (o2_seq),
      .o2_cred_o     (o2_cred),
      .o2_stamp_seq_o(o2_stamp_seq),
      .o2_stale_o    (o2_stale),
      .o2_overcap_o  (o2_overcap),
      .o2_force_o    (o2_force),
      .o2_last_o     (o2_last),
      .o2_eval_o     (o2_eval),
      .o2_busy_o     (o2_busy),
      .u2_valid_o    (u2_valid),
      .u2_voq_o      (u2_voq),
      .u2_cred_o     (u2_cred),
      .u2_eval_o     (u2_eval),
      .tok_valid_o   (tok_valid),
      .tok_count_o   (tok_count),
      .o2_more_o     (o2_more),
      .u2_more_o     (u2_more)
  );

  // REPORTS
  chb_credit_report u_report (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .glb_i            (glb_i),
      .cfg_i            (cfg_i),
      .self_id_i        (self_id_i),
      .now_i            (now_q),
      .o2_valid_i       (o2_valid),
      .o2_op_i          (o2_op),
      .o2_voq_i         (o2_voq),
      .o2_seq_i         (o2_seq),
      .o2_cred_i        (o2_cred),
      .o2_eval_i        (o2_eval),
      .o2_force_i       (o2_force),
      .o2_last_i        (o2_last),
      .u2_valid_i       (u2_valid),
      .u2_voq_i         (u2_voq),
      .u2_cred_i        (u2_cred),
      .u2_eval_i        (u2_eval),
      .report_taken_i   (o0_op == OpReport),
      .rd_active_o      (rd_active),
      .rd_voq_o         (rd_voq),
      .rd_last_o        (rd_last),
      .rpt_pend_valid_o (rpt_pend_valid_o),
      .rpt_pend_dest_o  (rpt_pend_dest_o),
      .rpt_pend_urgent_o(rpt_pend_urgent_o),
      .rpt_rd_valid_i   (rpt_rd_valid_i),
      .rpt_rd_dest_i    (rpt_rd_dest_i),
      .rpt_msg_valid_o  (rpt_msg_valid_o),
      .rpt_msg_last_o   (rpt_msg_last_o),
      .rpt_msg_o        (rpt_msg_o)
  );

  // FLAG UPDATES
  logic [NumVoqs-1:0] flush_d;
  logic [NumVoqs-1:0] gap_d;
  logic [NumVoqs-1:0] dirty_d;
  logic [NumVoqs-1:0] idle_q;
  logic [NumVoqs-1:0] idle_d;

  // A flush while an earlier flush's number is still owed or used up with no cell sent
  // since uses up none, so back-to-back flushes leave one gap. A departure one stage ahead
  // of the flush came before it and ends the earlier gap.
  logic o1_dep;
  logic flush_gap_open;

  assign o1_dep = o1_valid && o1_op == OpDep;
  assign flush_gap_open = (flush_q[flush_voq] && !(o1_take && o1_voq == flush_voq))
      || (gap_q[flush_voq] && !(o1_dep && o1_voq == flush_voq));

  always_comb begin
    flush_d = flush_q;
    gap_d = gap_q;
    dirty_d = dirty_q;
    idle_d  = idle_q;
    if (o1_take) flush_d[o1_voq] = 1'b0;
    if (o1_dep) gap_d[o1_voq] = 1'b0;
    if (o0_op == OpFlush) begin
      flush_d[flush_cand_q] = 1'b0;
      gap_d[flush_cand_q] = 1'b1;
    end
    if (o0_op == OpResync && rsy_op_i.op == RsyAdopt) gap_d[rsy_op_i.voq] = 1'b0;
    if (flush_valid && !flush_gap_open) flush_d[flush_voq] = 1'b1;
    if (o0_op == OpEval) dirty_d[eval_cand_q] = 1'b0;
    if (o2_more) dirty_d[o2_voq] = 1'b1;
    if (u2_more) dirty_d[u2_voq] = 1'b1;
    if (u2_valid) idle_d[u2_voq] = u2_eval.idle;
    if (o2_valid) idle_d[o2_voq] = o2_eval.idle;
  end

  // OUTPUT REGISTERS
  logic elig_valid_q;
  elig_upd_t elig_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '0;
      gap_q <= '0;
      dirty_q <= '0;
      idle_q <= '0;
      elig_valid_q <= 1'b0;
      elig_q <= '0;
    end else begin
      flush_q <= flush_d;
      gap_q <= gap_d;
      dirty_q <= dirty_d;
      idle_q <= idle_d;
      elig_valid_q <= tok_valid;
      elig_q.voq <= o2_voq;
      elig_q.tokens <= tok_count;
    end
  end

  // OUTPUTS
  assign stamp_valid_o = o2_valid && o2_op == OpDep;
  assign stamp_o.seq = o2_stamp_seq;
  assign stamp_o.credit_cum = o2_seq.cum;
  assign elig_valid_o = elig_valid_q;
  assign elig_o = elig_q;
  assign credit_idle_o = idle_q;
  assign rsy_op_ready_o = o0_op == OpResync;
  assign rsy_res_valid_o = o2_valid && o2_op == OpResync;
  assign rsy_res_o.busy = o2_busy;
  assign rsy_res_o.seq = o2_seq.seq;
  assign rsy_res_o.credit_cum = o2_seq.cum;
  assign rsy_res_o.report_seq = o2_seq.report_seq;
  assign grant_stale_o = o2_valid && o2_op == OpGrant && o2_stale;
  assign grant_over_cap_o = o2_valid && o2_op == OpGrant && o2_overcap;

  logic unused_bits;
  assign unused_bits = ^{grant_msg_i.mtype, grant_body.reserved};

  // ASSERTIONS
  // A departure is taken with the update of its own dequeue, which the lane relies on to
  // keep tokens within the cells it knows of.
  `CHB_ASSERT(a_dep_meets_update, dep_valid_i |-> upd_valid && upd.voq == dep_i.voq)
  // A flush comes with its own update, so the tokens it voids never meet the cells it removed.
  `CHB_ASSERT(
      a_flush_meets_update,
      flush_valid_i |-> voq_upd_valid_i && voq_upd_i.voq == flush_voq_i && voq_upd_i.cells == '0)
  `CHB_ASSERT(a_stamp_latency, dep_valid_i |-> ##StampLatency stamp_valid_o)
  `CHB_ASSERT(a_grant_room, grant_valid_i |-> grant_in_ready)
  `CHB_ASSERT(a_dep_voq_range, dep_valid_i |-> 32'(dep_i.voq) < NumVoqs)
  `CHB_ASSERT(a_dep_charge_range, dep_valid_i |-> dep_i.charge <= 8'(PayloadBytes))
  `CHB_ASSERT(a_flush_once, o0_op == OpFlush |-> flush_q[flush_cand_q])
  `CHB_ASSERT(a_flush_owed_or_used, (flush_q & gap_q) == '0)
  `CHB_COVER(c_flush_merged, flush_valid && flush_gap_open)
  `CHB_ASSERT_KNOWN(a_dep_valid_known, dep_valid_i)
  `CHB_ASSERT_KNOWN(a_upd_valid_known, voq_upd_valid_i)
  `CHB_ASSERT_KNOWN(a_grant_valid_known, grant_valid_i)
  `CHB_ASSERT_KNOWN(a_stamp_known, stamp_valid_o)
  `CHB_ASSERT_KNOWN(a_elig_known, elig_valid_o)
  `CHB_COVER(c_grant_applied, o2_valid && o2_op == OpGrant && !o2_stale && !o2_overcap)
  `CHB_COVER(c_eval_issues, o2_valid && o2_op == OpEval && tok_valid)

endmodule
