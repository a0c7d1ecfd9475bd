// Message lane of the egress credit scheduler: stage 1 applies each op to the report state.
module chb_egress_apply
  import chb_pkg::*;
  import chb_ecs_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [7:0] grant_cap_i,  // largest grant step a source applies

  // STAGE 1 INPUTS
  input logic m1_valid_i,
  input mop_e m1_op_i,
  input logic [CtxW-1:0] m1_ctx_i,
  input logic m1_sync_i,
  input logic m1_last_i,
  input logic m1_rpt_valid_i,
  input report_body_t m1_body_i,
  input logic m1_body_in_range_i,  // credit_cum within the report's own grant bytes
  input logic m1_src_in_i,  // sender below adapter_count
  input rsy_egress_op_t m1_rsy_i,
  input rpt_state_t rpt_rdata_i,

  // RESERVATIONS AND FOCUS
  input logic [NumAdapters-1:0] src_ok_i,
  input logic buffer_ok_i,
  input logic normal_ok_i,
  input logic focus_valid_i,
  input logic [CtxW-1:0] focus_ctx_i,
  input logic [31:0] focus_limit_i,

  // STAGE 1 RESULT AND STAGE 2
  output logic m1_granted_o,
  output logic m2_valid_o,
  output mop_e m2_op_o,
  output logic [CtxW-1:0] m2_ctx_o,
  output rpt_state_t m2_rpt_o,
  output logic m2_stale_o,
  output logic m2_bad_o,
  output logic m2_granted_o,
  output logic m2_focus_o,
  output logic m2_accept_o,
  output logic m2_sync_o,
  output logic m2_last_o,
  output logic m2_adopt_o,
  output logic m2_catch_o,
  output logic [7:0] m2_catch_gap_o,
  output logic m2_far_o  // report ahead of the grants issued past a catch-up
);
  `include "chb_assert.svh"

  // STAGE 1
  logic m2_valid;
  mop_e m2_op;
  logic [CtxW-1:0] m2_ctx;
  rpt_state_t m2_rpt;
  logic m2_catch;
  logic m3_valid;
  logic [CtxW-1:0] m3_ctx;
  rpt_state_t m3_rpt;

  rpt_state_t rpt_fwd;
  rpt_state_t rpt_new;
  logic m1_stale;
  logic m1_bad;
  logic m1_catch;
  logic m1_far;
  logic [15:0] catch_gap;
  logic catch_borrow;
  logic catch_ok;
  logic m1_granted;
  logic m1_focus_hit;
  logic [31:0] focus_left;
  logic [15:0] seq_diff;
  logic report_newer;
  logic report_ok;
  logic m3_catch;
  logic catch_landing;

  assign catch_landing = (m2_valid && m2_catch) || m3_catch;

  // A catch-up reserves its whole step at once, so the step is bounded apart from the
  // source's own grant_cap, which may cover a full round trip of grants.
  logic [15:0] catch_limit;

  assign catch_limit = (32'(grant_cap_i) < CatchMax) ? 16'(grant_cap_i) : 16'(CatchMax);

  always_comb begin
    if (m2_valid && m2_ctx == m1_ctx_i) rpt_fwd = m2_rpt;
    else if (m3_valid && m3_ctx == m1_ctx_i) rpt_fwd = m3_rpt;
    else rpt_fwd = m1_rpt_valid_i ? rpt_rdata_i : '0;
  end

  always_comb begin
    rpt_new = rpt_fwd;
    m1_stale = 1'b0;
    m1_bad = 1'b0;
    m1_catch = 1'b0;
    m1_far = 1'b0;
    m1_granted = 1'b0;
    seq_diff = m1_body_i.report_seq - rpt_fwd.report_seq;
    report_newer = (seq_diff != '0) && !seq_diff[15];
    report_ok = ($signed(rpt_fwd.issued[15:0] - m1_body_i.grant_cum) >= 0) &&
      within_granted(m1_body_i.credit_cum, rpt_fwd.issued);
    // A report up to grant_cap grants ahead, with its bytes inside its own count, shows a
    // grant applied at the source that was never issued here (forged or corrupted). It is
    // caught up: issued moves to its count and the difference is reserved.
    {catch_borrow, catch_gap} = {1'b0, m1_body_i.grant_cum} - {1'b0, rpt_fwd.issued[15:0]};
    catch_ok = m1_body_in_range_i && m1_src_in_i && src_ok_i[AdapterW'(m1_ctx_i >> ClassW)];
    focus_left = focus_limit_i - {rpt_fwd.issued, GrantShift'(0)};
    m1_focus_hit = focus_valid_i && (focus_ctx_i == m1_ctx_i) && (focus_left != '0) && !focus_left[31];
    unique case (m1_op_i)
      OpReport: begin
        // A sender at or above adapter_count is never granted, so its report is bad
        // whatever it counts.
        m1_stale = m1_src_in_i && !report_newer;
        m1_bad   = !m1_src_in_i || (report_newer && !report_ok);
        m1_catch = m1_bad && (catch_gap != '0) && !catch_gap[15] &&
            (catch_gap <= catch_limit) && catch_ok;
        // Further ahead than a catch-up may reach, only a pair resync brings the counts back.
        m1_far = m1_src_in_i && report_newer && !report_ok && !catch_gap[15] &&
            (catch_gap > catch_limit);
        if (m1_catch) begin
          rpt_new.issued = {
              rpt_fwd.issued[IssuedW-1:16] + (IssuedW - 16)'(catch_borrow), m1_body_i.grant_cum
          };
        end
        // The class resync that a far report starts adopts the source's applied count, so
        // a grant issued after the report could reach the source beyond it. The context
        // keeps no backlog and is granted nothing until a report is kept again.
        if (m1_far) rpt_new.backlog = '0;
        if (m1_src_in_i && report_newer && (report_ok || m1_catch)) begin
          rpt_new.backlog = m1_body_i.backlog;
          rpt_new.acked = m1_body_i.grant_cum;
          rpt_new.report_seq = m1_body_i.report_seq;
          rpt_new.next = m1_body_i.next_seq;
          rpt_new.cum = m1_body_i.credit_cum;
        end
      end
      // Serving clears the pair's reservation through the release lane, once every
      // sequence number below the kept report's next_seq is done. Adopting takes the
      // peer's counts, with the release position set beside it.
      OpResync: begin
        if (m1_rsy_i.op == RsyServe) begin
          rpt_new.backlog = '0;
          rpt_new.acked = rpt_fwd.issued[15:0];
          rpt_new.cum = {rpt_fwd.issued, GrantShift'(0)};
        end else if (m1_rsy_i.op == RsyAdopt) begin
          rpt_new.backlog = '0;
          rpt_new.acked = m1_rsy_i.issued[15:0];
          rpt_new.report_seq = m1_rsy_i.report_seq;
          rpt_new.next = m1_rsy_i.next;
          rpt_new.cum = {m1_rsy_i.issued, GrantShift'(0)};
          rpt_new.issued = m1_rsy_i.issued;
        end
      end
      OpIssue: begin
        // The demand, the buffer and the source cap are checked again with the latest
        // state. The flags lag the reservations by a cycle, so a catch-up reserved in this
        // or the last cycle cancels the grant, which the scheduler then asks again.
        m1_granted = wants_more(rpt_fwd.backlog, rpt_fwd.issued[15:0], rpt_fwd.acked) &&
            buffer_ok_i && (normal_ok_i || m1_focus_hit) &&
            src_ok_i[AdapterW'(m1_ctx_i >> ClassW)] && !catch_landing;
        if (m1_granted) rpt_new.issued = rpt_fwd.issued + 1'b1;
      end
      default: ;
    endcase
  end

  // STAGE 2 REGISTERS
  logic m2_stale;
  logic m2_bad;
  logic m2_granted;
  logic m2_focus;
  logic m2_accept;
  logic m2_sync;
  logic m2_last;
  logic m2_adopt;
  logic [7:0] m2_catch_gap;
  logic m2_far;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m2_valid <= 1'b0;
      m2_op <= OpNone;
      m2_ctx <= '0;
      m2_rpt <= '0;
      m2_stale <= 1'b0;
      m2_bad <= 1'b0;
      m2_granted <= 1'b0;
      m2_focus <= 1'b0;
      m2_accept <= 1'b0;
      m2_sync <= 1'b0;
      m2_last <= 1'b0;
      m2_adopt <= 1'b0;
      m2_catch <= 1'b0;
      m2_catch_gap <= '0;
      m2_far <= 1'b0;
      m3_valid <= 1'b0;
      m3_ctx <= '0;
      m3_rpt <= '0;
      m3_catch <= 1'b0;
    end else begin
      m2_valid <= m1_valid_i;
      m2_op <= m1_op_i;
      m2_ctx <= m1_ctx_i;
      m2_rpt <= rpt_new;
      m2_stale <= m1_stale;
      m2_bad <= m1_bad;
      m2_granted <= m1_granted;
      m2_focus <= m1_granted && !normal_ok_i;
      m2_accept <= ((m1_op_i == OpReport) && !m1_stale && (!m1_bad || m1_catch)) ||
          ((m1_op_i == OpResync) && m1_rsy_i.op != RsyRead);
      m2_sync <= m1_sync_i;
      m2_last <= m1_last_i;
      m2_adopt <= (m1_op_i == OpResync) && m1_rsy_i.op == RsyAdopt;
      m2_catch <= (m1_op_i == OpReport) && m1_catch;
      m2_catch_gap <= catch_gap[7:0];
      m2_far <= (m1_op_i == OpReport) && m1_far;
      m3_valid <= m2_valid;
      m3_ctx <= m2_ctx;
      m3_rpt <= m2_rpt;
      m3_catch <= m2_valid && m2_catch;
    end
  end

  assign m1_granted_o = m1_granted;
  assign m2_valid_o = m2_valid;
  assign m2_op_o = m2_op;
  assign m2_ctx_o = m2_ctx;
  assign m2_rpt_o = m2_rpt;
  assign m2_stale_o = m2_stale;
  assign m2_bad_o = m2_bad;
  assign m2_granted_o = m2_granted;
  assign m2_focus_o = m2_focus;
  assign m2_accept_o = m2_accept;
  assign m2_sync_o = m2_sync;
  assign m2_last_o = m2_last;
  assign m2_adopt_o = m2_adopt;
  assign m2_catch_o = m2_catch;
  assign m2_catch_gap_o = m2_catch_gap;
  assign m2_far_o = m2_valid && m2_far;

  logic unused_bits;
  assign unused_bits = ^{m1_body_i.reserved, m1_rsy_i.ctx};

  // ASSERTIONS
  logic issue_s1_focus_full;

  assign issue_s1_focus_full = m1_valid_i && m1_op_i == OpIssue && !normal_ok_i && focus_valid_i &&
      focus_ctx_i == m1_ctx_i && !m1_focus_hit;

  `CHB_ASSERT(a_catch_reserves_ahead, m2_valid && m2_catch |-> m2_catch_gap != '0)
  `CHB_ASSERT(a_far_is_bad, m2_valid && m2_far |-> m2_bad && !m2_catch)
  `CHB_COVER(c_focus_full, issue_s1_focus_full)
  `CHB_COVER(c_grant_after_catch, m1_valid_i && m1_op_i == OpIssue && catch_landing)

endmodule
