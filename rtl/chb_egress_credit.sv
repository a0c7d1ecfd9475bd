// Egress credit scheduler: grants per source and class against reported demand and free buffer.
module chb_egress_credit
  import chb_pkg::*;
  import chb_ecs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input glb_cfg_t glb_i,
  input ecs_cfg_t cfg_i,
  input logic [AdapterIdW-1:0] self_id_i,
  input logic [7:0] grant_cap_i,  // largest grant step a source applies
  input logic [NumPorts-1:0] pause_i,
  input logic [GranuleW:0] free_granules_i,
  input logic open_valid_i,  // open packets of the reassembler
  input open_upd_t open_i,

  // RESEQUENCER
  input logic done_valid_i,
  input seq_done_t done_i,
  output logic kept_valid_o,  // next send sequence of a kept report
  output rsq_report_t kept_o,

  // CONTROL-CELL ENGINE
  input logic report_valid_i,
  input ctrl_msg_t report_msg_i,
  output logic gnt_pend_valid_o,
  output logic [AdapterW-1:0] gnt_pend_src_o,
  output logic gnt_pend_urgent_o,
  input logic gnt_rd_valid_i,
  input logic [AdapterW-1:0] gnt_rd_src_i,
  output logic gnt_msg_valid_o,
  output logic gnt_msg_last_o,
  output ctrl_msg_t gnt_msg_o,

  // PAIR RESYNC
  input logic rsy_op_valid_i,
  output logic rsy_op_ready_o,
  input rsy_egress_op_t rsy_op_i,
  output logic rsy_res_valid_o,
  output rsy_egress_res_t rsy_res_o,
  input logic rsy_rel_valid_i,
  output logic rsy_rel_ready_o,
  input rsy_release_op_t rsy_rel_i,
  output logic rsy_rel_res_valid_o,
  output logic [SeqW-1:0] rsy_rel_done_next_o,
  output logic [NumAdapters-1:0] src_busy_o,  // reservations or open packets of the source

  // GRANT CHECK OF ARRIVING CELLS
  output logic issued_wr_o,
  output logic [CtxW-1:0] issued_ctx_o,
  output logic [IssuedW-1:0] issued_o,
  output logic [NumVoqs-1:0] issued_known_o,
  output logic far_valid_o,  // report ahead past a catch-up: resync its class
  output logic [AdapterW-1:0] far_src_o,
  output logic [ClassW-1:0] far_cls_o,

  // EVENTS
  output logic report_stale_o,
  output logic report_bad_o,
  output logic release_bad_o,
  output logic focus_grant_o
);
  `include "chb_assert.svh"

  logic [AdapterW:0] src_count;

  assign src_count = (glb_i.adapter_count == '0 || glb_i.adapter_count > 9'(NumAdapters))
                   ? (AdapterW + 1)'(NumAdapters) : (AdapterW + 1)'(glb_i.adapter_count);

  // PER-CONTEXT FLAGS
  logic [NumVoqs-1:0] rpt_valid_q, rpt_valid_d;  // message lane RAMs written
  logic [NumVoqs-1:0] rel_valid_q, rel_valid_d;
  logic [NumVoqs-1:0] wants_q, wants_d;
  logic [NumAdapters-1:0][NumClasses-1:0] unacked_q, unacked_d;
  logic [NumAdapters-1:0][NumClasses-1:0] held_q, held_d;  // reserved with no demand reported
  logic [NumVoqs-1:0] settle_q, settle_d;
  logic [NumAdapters-1:0][NumClasses-1:0] gnt_new_q, gnt_new_d;
  logic [NumAdapters-1:0][NumClasses-1:0] gnt_sync_q, gnt_sync_d;

  // RESERVATIONS IN GRANTS
  logic [NumAdapters-1:0] src_ok_q;
  logic buffer_ok_q;
  logic normal_ok_q;
  logic [AdapterW-1:0] reserve_src;
  logic [SrcOutW-1:0] reserve_grants;
  logic release_valid;
  logic [AdapterW-1:0] release_src;
  logic [SrcOutW-1:0] release_count;
  logic grant_check;
  logic [AdapterW-1:0] grant_check_src;
  logic [NumAdapters-1:0] src_reserved;
  logic [NumAdapters-1:0] src_open;

  chb_egress_reserve u_reserve (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .source_cap_i    (cfg_i.source_cap),
    .low_water_i     (cfg_i.low_water),
    .src_count_i     (src_count),
    .free_granules_i (free_granules_i),
    .src_open_i      (src_open),
    .reserve_src_i   (reserve_src),
    .reserve_grants_i(reserve_grants),
    .release_valid_i (release_valid),
    .release_src_i   (release_src),
    .release_grants_i(release_count),
    .src_ok_o        (src_ok_q),
    .buffer_ok_o     (buffer_ok_q),
    .normal_ok_o     (normal_ok_q),
    .src_busy_o      (src_reserved),
    .grant_check_i   (grant_check),
    .grant_src_i     (grant_check_src)
  );

  // LOW-BUFFER WATERMARK
  // Grants to any context keep the watermark free beyond every reservation. Below it only
  // the focus, the context of the oldest open packet, is granted, and only until its grant
  // bytes reach the packet's end plus one cell payload.
  logic focus_valid;
  logic [CtxW-1:0] focus_ctx;
  logic [31:0] focus_limit;

  chb_egress_focus u_focus (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .open_valid_i (open_valid_i),
    .open_i       (open_i),
    .focus_valid_o(focus_valid),
    .focus_ctx_o  (focus_ctx),
    .focus_limit_o(focus_limit),
    .src_open_o   (src_open)
  );

  // A source that stops with a packet open and no grant reserved holds that packet's
  // granules, so it counts as busy for the silent source sweep too.
  assign src_busy_o = src_reserved | src_open;

  // SCHEDULER
  logic sched_req_valid;
  logic [CtxW-1:0] sched_req_ctx;
  logic sched_take;
  logic sched_done;
  logic sched_granted;

  chb_ctrl_grant_sched u_sched (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .class_strict_i(cfg_i.class_strict),
    .class_weight_i(cfg_i.class_weight),
    .port_rate_i   (cfg_i.port_rate),
    .pause_i       (pause_i),
    .wants_i       (wants_q),
    .src_ok_i      (src_ok_q),
    .buffer_ok_i   (buffer_ok_q),
    .focus_only_i  (!normal_ok_q),
    .focus_valid_i (focus_valid),
    .focus_ctx_i   (focus_ctx),
    .req_valid_o   (sched_req_valid),
    .req_ctx_o     (sched_req_ctx),
    .req_take_i    (sched_take),
    .done_valid_i  (sched_done),
    .done_granted_i(sched_granted)
  );

  // GRANT READ STREAM
  logic rd_active_q;
  logic [AdapterW-1:0] rd_src_q;
  logic [NumClasses-1:0] rd_mask_q;
  logic [NumClasses-1:0] rd_sync_q;
  logic [NumClasses-1:0] rd_mask_new;
  logic [NumClasses-1:0] rd_sync_new;
  logic [ClassW-1:0] rd_cls;
  logic rd_last;

  assign rd_mask_new = gnt_new_q[gnt_rd_src_i] | gnt_sync_q[gnt_rd_src_i];
  assign rd_sync_new = gnt_sync_q[gnt_rd_src_i] & ~gnt_new_q[gnt_rd_src_i];

  always_comb begin
    rd_cls = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (rd_mask_q[c]) rd_cls = ClassW'(c);
    end
    rd_last = (rd_mask_q & ~(NumClasses'(1) << rd_cls)) == '0;
  end

  // MESSAGE LANE, STAGE 0
  report_body_t report_body;
  logic [SpanW-1:0] body_span;
  mop_e m0_op;
  logic [CtxW-1:0] m0_ctx;
  logic m0_sync;
  logic m0_last;

  assign report_body = report_body_t'(report_msg_i.body);
  assign body_span = {report_body.grant_cum, GrantShift'(0)} - report_body.credit_cum[SpanW-1:0];

  always_comb begin
    m0_op = OpNone;
    m0_ctx = '0;
    m0_sync = 1'b0;
    m0_last = 1'b0;
    sched_take = 1'b0;
    if (report_valid_i) begin
      m0_op  = OpReport;
      m0_ctx = {report_msg_i.sender[AdapterW-1:0], report_msg_i.cls[ClassW-1:0]};
    end else if (rsy_op_valid_i) begin
      m0_op  = OpResync;
      m0_ctx = rsy_op_i.ctx;
    end else if (rd_active_q) begin
      m0_op   = OpRead;
      m0_ctx  = {rd_src_q, rd_cls};
      m0_sync = rd_sync_q[rd_cls];
      m0_last = rd_last;
    end else if (sched_req_valid) begin
      m0_op = OpIssue;
      m0_ctx = sched_req_ctx;
      sched_take = 1'b1;
    end
  end

  // MESSAGE LANE RAMS
  rpt_state_t rpt_rdata;
  logic m2_valid;
  mop_e m2_op;
  logic [CtxW-1:0] m2_ctx;
  rpt_state_t m2_rpt;

  chb_ram_1r1w #(
    .Words(NumVoqs),
    .Width($bits(rpt_state_t))
  ) u_rpt_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (m0_op != OpNone),
    .rd_addr_i(m0_ctx),
    .rd_data_o(rpt_rdata),
    .wr_en_i  (m2_valid),
    .wr_addr_i(m2_ctx),
    .wr_data_i(m2_rpt)
  );

  // MESSAGE LANE, STAGE 1
  logic m1_valid;
  mop_e m1_op;
  logic [CtxW-1:0] m1_ctx;
  logic m1_sync;
  logic m1_last;
  logic m1_rpt_valid;
  report_body_t m1_body;
  logic m1_body_in_range;  // credit_cum within the report's own grant bytes
  logic m1_src_in;  // sender below adapter_count
  rsy_egress_op_t m1_rsy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid <= 1'b0;
      m1_op <= OpNone;
      m1_ctx <= '0;
      m1_sync <= 1'b0;
      m1_last <= 1'b0;
      m1_rpt_valid <= 1'b0;
      m1_body <= '0;
      m1_body_in_range <= 1'b0;
      m1_src_in <= 1'b0;
      m1_rsy <= '0;
    end else begin
      m1_valid <= (m0_op != OpNone);
      m1_op <= m0_op;
      m1_ctx <= m0_ctx;
      m1_sync <= m0_sync;
      m1_last <= m0_last;
      m1_rpt_valid <= rpt_valid_q[m0_ctx];
      m1_body <= report_body;
      m1_body_in_range <= !body_span[SpanW-1];
      m1_src_in <= {1'b0, report_msg_i.sender[AdapterW-1:0]} < src_count;
      m1_rsy <= rsy_op_i;
    end
  end

  // MESSAGE LANE, STAGES 1 AND 2
  logic m1_granted;
  logic m2_stale;
  logic m2_bad;
  logic m2_granted;
  logic m2_focus;
  logic m2_accept;
  logic m2_sync;
  logic m2_last;
  logic m2_adopt;
  logic m2_catch;
  logic [7:0] m2_catch_gap;
  logic m2_far;

  chb_egress_apply u_apply (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .grant_cap_i       (grant_cap_i),
    .m1_valid_i        (m1_valid),
    .m1_op_i           (m1_op),
    .m1_ctx_i          (m1_ctx),
    .m1_sync_i         (m1_sync),
    .m1_last_i         (m1_last),
    .m1_rpt_valid_i    (m1_rpt_valid),
    .m1_body_i         (m1_body),
    .m1_body_in_range_i(m1_body_in_range),
    .m1_src_in_i       (m1_src_in),
    .m1_rsy_i          (m1_rsy),
    .rpt_rdata_i       (rpt_rdata),
    .src_ok_i          (src_ok_q),
    .buffer_ok_i       (buffer_ok_q),
    .normal_ok_i       (normal_ok_q),
    .focus_valid_i     (focus_valid),
    .focus_ctx_i       (focus_ctx),
    .focus_limit_i     (focus_limit),
    .m1_granted_o      (m1_granted),
    .m2_valid_o        (m2_valid),
    .m2_op_o           (m2_op),
    .m2_ctx_o          (m2_ctx),
    .m2_rpt_o          (m2_rpt),
    .m2_stale_o        (m2_stale),
    .m2_bad_o          (m2_bad),
    .m2_granted_o      (m2_granted),
    .m2_focus_o        (m2_focus),
    .m2_accept_o       (m2_accept),
    .m2_sync_o         (m2_sync),
    .m2_last_o         (m2_last),
    .m2_adopt_o        (m2_adopt),
    .m2_catch_o        (m2_catch),
    .m2_catch_gap_o    (m2_catch_gap),
    .m2_far_o          (m2_far)
  );

  assign sched_done = m2_valid && m2_op == OpIssue;
  assign sched_granted = m2_granted;

  // DONE LANE
  logic d2_valid;
  logic d2_settle;
  logic [CtxW-1:0] d2_ctx;
  logic d2_bad;
  logic settle_clear;
  logic [CtxW-1:0] settle_clear_ctx;
  logic [IssuedW-1:0] release_grants;
  logic [IssuedW-1:0] outstanding_after;
  logic rel_rd;
  logic [CtxW-1:0] rel_rd_ctx;
  logic [RelW-1:0] rel_rdata;
  logic rel_wr;
  logic [CtxW-1:0] rel_wr_ctx;
  logic [RelW-1:0] rel_wr_data;

  chb_egress_release u_release (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .done_valid_i       (done_valid_i),
    .done_i             (done_i),
    .settle_i           (settle_q),
    .rel_valid_i        (rel_valid_q),
    .rpt_valid_i        (rpt_valid_q),
    .copy_wr_i          (m2_valid),
    .copy_ctx_i         (m2_ctx),
    .copy_next_i        (m2_rpt.next),
    .copy_cum_i         (m2_rpt.cum),
    .copy_issued_i      (m2_rpt.issued),
    .rsy_valid_i        (rsy_rel_valid_i),
    .rsy_ready_o        (rsy_rel_ready_o),
    .rsy_i              (rsy_rel_i),
    .rsy_res_valid_o    (rsy_rel_res_valid_o),
    .rsy_done_next_o    (rsy_rel_done_next_o),
    .settle_clear_o     (settle_clear),
    .settle_clear_ctx_o (settle_clear_ctx),
    .valid_o            (d2_valid),
    .settle_o           (d2_settle),
    .ctx_o              (d2_ctx),
    .release_grants_o   (release_grants),
    .outstanding_after_o(outstanding_after),
    .bad_o              (d2_bad),
    .rel_rd_o           (rel_rd),
    .rel_rd_ctx_o       (rel_rd_ctx),
    .rel_rdata_i        (rel_rdata),
    .rel_wr_o           (rel_wr),
    .rel_wr_ctx_o       (rel_wr_ctx),
    .rel_wr_data_o      (rel_wr_data)
  );

  // The release positions stay here, where the testbench reads them.
  chb_ram_1r1w #(
    .Words(NumVoqs),
    .Width(RelW)
  ) u_rel_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (rel_rd),
    .rd_addr_i(rel_rd_ctx),
    .rd_data_o(rel_rdata),
    .wr_en_i  (rel_wr),
    .wr_addr_i(rel_wr_ctx),
    .wr_data_i(rel_wr_data)
  );

  // RELEASE IN WHOLE GRANTS
  logic [AdapterW-1:0] d2_src;
  logic [AdapterW-1:0] m2_src;
  logic [ClassW-1:0] d2_cls;
  logic [ClassW-1:0] m2_cls;
  logic issue_commit;

  assign d2_src = AdapterW'(d2_ctx >> ClassW);
  assign m2_src = AdapterW'(m2_ctx >> ClassW);
  assign d2_cls = d2_ctx[ClassW-1:0];
  assign m2_cls = m2_ctx[ClassW-1:0];
  assign issue_commit = m2_valid && m2_op == OpIssue && m2_granted;
  assign reserve_src = m2_src;
  assign reserve_grants = issue_commit ? SrcOutW'(1) :
      (m2_valid && m2_catch) ? SrcOutW'(m2_catch_gap) : '0;
  assign release_valid = d2_valid;
  assign release_src = d2_src;
  assign release_count = SrcOutW'(release_grants);

  // SYNC SWEEP
  logic sync_step;
  logic [AdapterW-1:0] sync_src;
  logic [NumClasses-1:0] sync_mask;

  chb_egress_sync u_sync (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (glb_i.enable),
    .sync_interval_i(cfg_i.sync_interval),
    .src_count_i    (src_count),
    .unacked_i      (unacked_q),
    .held_i         (held_q),
    .grant_valid_i  (issue_commit),
    .grant_src_i    (m2_src),
    .step_o         (sync_step),
    .step_src_o     (sync_src),
    .step_mask_o    (sync_mask),
    .pend_valid_o   (gnt_pend_valid_o),
    .pend_src_o     (gnt_pend_src_o),
    .pend_urgent_o  (gnt_pend_urgent_o)
  );

  // FLAG UPDATES
  logic rd_active_d;
  logic [NumClasses-1:0] rd_mask_d;

  always_comb begin
    rpt_valid_d = rpt_valid_q;
    rel_valid_d = rel_valid_q;
    wants_d = wants_q;
    unacked_d = unacked_q;
    held_d = held_q;
    settle_d = settle_q;
    gnt_new_d = gnt_new_q;
    gnt_sync_d = gnt_sync_q;
    rd_active_d = rd_active_q;
    rd_mask_d = rd_mask_q;

    if (gnt_rd_valid_i) begin
      gnt_new_d[gnt_rd_src_i] = '0;
      gnt_sync_d[gnt_rd_src_i] = '0;
      rd_active_d = (rd_mask_new != '0);
      rd_mask_d = rd_mask_new;
    end else if (m0_op == OpRead) begin
      rd_mask_d[rd_cls] = 1'b0;
      rd_active_d = !rd_last;
    end

    if (settle_clear) settle_d[settle_clear_ctx] = 1'b0;

    if (sync_step) gnt_sync_d[sync_src] = gnt_sync_d[sync_src] | sync_mask;

    // Done lane results
    if (rel_wr) rel_valid_d[rel_wr_ctx] = 1'b1;
    if (d2_valid) begin
      if (outstanding_after == '0) held_d[d2_src][d2_cls] = 1'b0;
    end

    // Message lane results, after the done lane so a new report wins
    if (m2_valid) begin
      rpt_valid_d[m2_ctx] = 1'b1;
      if (m2_accept || issue_commit || m2_far) begin
        wants_d[m2_ctx]   = wants_more(m2_rpt.backlog, m2_rpt.issued[15:0], m2_rpt.acked);
        unacked_d[m2_src][m2_cls] = (m2_rpt.issued[15:0] != m2_rpt.acked);
      end
      if (m2_accept) begin
        settle_d[m2_ctx] = 1'b1;
        if (m2_rpt.backlog == '0) held_d[m2_src][m2_cls] = 1'b1;
      end
      if (issue_commit) gnt_new_d[m2_src][m2_cls] = 1'b1;
      // An adopted context sends its count with the sync flag, and the source answers with
      // a report.
      if (m2_op == OpResync && m2_accept && m2_adopt) gnt_sync_d[m2_src][m2_cls] = 1'b1;
    end
  end

  // OUTPUT REGISTERS
  logic gnt_msg_valid_q;
  logic gnt_msg_last_q;
  ctrl_msg_t gnt_msg_q;
  grant_body_t gnt_body;

  always_comb begin
    gnt_body = '0;
    gnt_body.grant_cum = m2_rpt.issued[15:0];
    gnt_body.sync = m2_sync;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_valid_q <= '0;
      rel_valid_q <= '0;
      wants_q <= '0;
      unacked_q <= '0;
      held_q <= '0;
      settle_q <= '0;
      gnt_new_q <= '0;
      gnt_sync_q <= '0;
      rd_active_q <= 1'b0;
      rd_src_q <= '0;
      rd_mask_q <= '0;
      rd_sync_q <= '0;
      gnt_msg_valid_q <= 1'b0;
      gnt_msg_last_q <= 1'b0;
      gnt_msg_q <= '0;
    end else begin
      rpt_valid_q <= rpt_valid_d;
      rel_valid_q <= rel_valid_d;
      wants_q <= wants_d;
      unacked_q <= unacked_d;
      held_q <= held_d;
      settle_q <= settle_d;
      gnt_new_q <= gnt_new_d;
      gnt_sync_q <= gnt_sync_d;
      rd_active_q <= rd_active_d;
      rd_mask_q <= rd_mask_d;
      if (gnt_rd_valid_i) begin
        rd_src_q  <= gnt_rd_src_i;
        rd_sync_q <= rd_sync_new;
      end
      // An empty read is answered by one null message that closes the stream.
      if (gnt_rd_valid_i && rd_mask_new == '0) begin
        gnt_msg_valid_q <= 1'b1;
        gnt_msg_last_q <= 1'b1;
        gnt_msg_q <= '0;
      end else begin
        gnt_msg_valid_q <= m2_valid && m2_op == OpRead;
        gnt_msg_last_q <= m2_last;
        gnt_msg_q.mtype <= MsgGrant;
        gnt_msg_q.sender <= self_id_i;
        gnt_msg_q.cls <= ClassIdW'(m2_ctx[ClassW-1:0]);
        gnt_msg_q.body <= gnt_body;
      end
    end
  end

  assign gnt_msg_valid_o = gnt_msg_valid_q;
  assign gnt_msg_last_o = gnt_msg_last_q;
  assign gnt_msg_o = gnt_msg_q;
  assign rsy_op_ready_o = m0_op == OpResync;
  assign rsy_res_valid_o = m2_valid && m2_op == OpResync;
  assign rsy_res_o.issued = m2_rpt.issued;
  assign rsy_res_o.report_seq = m2_rpt.report_seq;
  assign rsy_res_o.next = m2_rpt.next;
  assign report_stale_o = m2_valid && m2_op == OpReport && m2_stale;
  assign report_bad_o = m2_valid && m2_op == OpReport && m2_bad;
  assign release_bad_o = d2_valid && d2_bad;
  assign focus_grant_o = issue_commit && m2_focus;
  assign kept_valid_o = m2_valid && m2_accept;
  assign kept_o = '{ctx: m2_ctx, next_seq: m2_rpt.next};
  assign far_valid_o = m2_far;
  assign far_src_o = m2_src;
  assign far_cls_o = m2_cls;
  assign issued_wr_o = m2_valid;
  assign issued_ctx_o = m2_ctx;
  assign issued_o = m2_rpt.issued;
  assign issued_known_o = rpt_valid_q;

  logic unused_bits;
  assign unused_bits = ^{report_msg_i.mtype, report_body.reserved};

  // ASSERTIONS
  logic m1_read;
  logic m2_read;

  assign grant_check = m1_valid && m1_op == OpIssue && m1_granted;
  assign grant_check_src = AdapterW'(m1_ctx >> ClassW);
  assign m1_read = m1_valid && m1_op == OpRead;
  assign m2_read = m2_valid && m2_op == OpRead;

  `CHB_ASSERT(a_reservation_never_negative, d2_valid |-> !outstanding_after[IssuedW-1])
  `CHB_ASSERT(a_read_one_at_a_time, gnt_rd_valid_i |-> !rd_active_q && !m1_read && !m2_read)
  `CHB_ASSERT_KNOWN(a_report_valid_known, report_valid_i)
  `CHB_ASSERT_KNOWN(a_rd_valid_known, gnt_rd_valid_i)
  `CHB_ASSERT_KNOWN(a_msg_valid_known, gnt_msg_valid_o)
  `CHB_COVER(c_report_release, d2_valid && d2_settle && release_grants != '0)
  `CHB_COVER(c_grant, issue_commit)
  `CHB_COVER(c_grant_cancel, m2_valid && m2_op == OpIssue && !m2_granted)
  `CHB_COVER(c_stale_report, report_stale_o)
  `CHB_COVER(c_focus_grant, focus_grant_o)

endmodule
