// Release lane of the egress credit scheduler: reservations freed by done cells and reports.
module chb_egress_release
  import chb_pkg::*;
#(
  localparam int unsigned GrantShift = $clog2(GrantBytes),
  localparam int unsigned IssuedW = 32 - GrantShift,
  localparam int unsigned RelW = 32 + SeqW
) (
  input logic clk_i,
  input logic rst_ni,
  input logic done_valid_i,
  input seq_done_t done_i,
  input logic [NumVoqs-1:0] settle_i,  // contexts with a report not yet settled
  input logic [NumVoqs-1:0] rel_valid_i,
  input logic [NumVoqs-1:0] rpt_valid_i,
  input logic copy_wr_i,
  input logic [CtxW-1:0] copy_ctx_i,
  input logic [SeqW-1:0] copy_next_i,
  input logic [31:0] copy_cum_i,
  input logic [IssuedW-1:0] copy_issued_i,
  input logic rsy_valid_i,
  output logic rsy_ready_o,
  input rsy_release_op_t rsy_i,
  output logic rsy_res_valid_o,
  output logic [SeqW-1:0] rsy_done_next_o,
  output logic settle_clear_o,
  output logic [CtxW-1:0] settle_clear_ctx_o,
  output logic valid_o,
  output logic settle_o,
  output logic [CtxW-1:0] ctx_o,
  output logic [IssuedW-1:0] release_grants_o,
  output logic [IssuedW-1:0] outstanding_after_o,
  output logic bad_o,
  output logic rel_rd_o,  // release position RAM, kept by the caller
  output logic [CtxW-1:0] rel_rd_ctx_o,
  input logic [RelW-1:0] rel_rdata_i,
  output logic rel_wr_o,
  output logic [CtxW-1:0] rel_wr_ctx_o,
  output logic [RelW-1:0] rel_wr_data_o
);
  `include "chb_assert.svh"

  typedef enum logic [1:0] {
    DopNone   = 2'd0,
    DopDone   = 2'd1,
    DopSettle = 2'd2,
    DopResync = 2'd3
  } dop_e;

  // Copy of the release inputs kept by the message lane
  typedef struct packed {
    logic [SeqW-1:0] next;
    logic [31:0] cum;
    logic [IssuedW-1:0] issued;
  } rpt_copy_t;

  // Release position
  typedef struct packed {
    logic [31:0] released;
    logic [SeqW-1:0] done_next;
  } rel_state_t;

  function automatic logic ahead32(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[31];
  endfunction

  function automatic logic within_granted(input logic [31:0] cum, input logic [IssuedW-1:0] issued);
    return $signed({issued, GrantShift'(0)} - cum) >= 0;
  endfunction

  // STAGE 0
  dop_e d0_op;
  logic [CtxW-1:0] d0_ctx;
  logic settle_any;
  logic [CtxW-1:0] settle_pick;
  logic settle_cand_valid_q;
  logic [CtxW-1:0] settle_cand_q;

  chb_ctrl_pick #(
    .Width(NumVoqs)
  ) u_settle_pick (
    .req_i  (settle_i),
    .start_i('0),
    .valid_o(settle_any),
    .index_o(settle_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_cand_valid_q <= 1'b0;
      settle_cand_q <= '0;
    end else begin
      settle_cand_valid_q <= settle_any;
      settle_cand_q <= settle_pick;
    end
  end

  always_comb begin
    d0_op  = DopNone;
    d0_ctx = '0;
    if (done_valid_i) begin
      d0_op  = DopDone;
      d0_ctx = done_i.ctx;
    end else if (rsy_valid_i) begin
      d0_op  = DopResync;
      d0_ctx = rsy_i.ctx;
    end else if (settle_cand_valid_q && settle_i[settle_cand_q]) begin
      d0_op  = DopSettle;
      d0_ctx = settle_cand_q;
    end
  end

  // RAMS
  rel_state_t rel_rdata;
  rpt_copy_t copy_rdata;
  rpt_copy_t copy_wr_data;
  logic d2_valid;
  dop_e d2_op;
  logic [CtxW-1:0] d2_ctx;
  rel_state_t d2_rel;

  assign rel_rd_o = d0_op != DopNone;
  assign rel_rd_ctx_o = d0_ctx;
  assign rel_rdata = rel_state_t'(rel_rdata_i);
  assign rel_wr_o = d2_valid;
  assign rel_wr_ctx_o = d2_ctx;
  assign rel_wr_data_o = d2_rel;

  // The copy may trail the message lane by a few cycles, which only delays a release.
  chb_ram_1r1w #(
    .Words(NumVoqs),
    .Width($bits(rpt_copy_t))
  ) u_copy_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (d0_op != DopNone),
    .rd_addr_i(d0_ctx),
    .rd_data_o(copy_rdata),
    .wr_en_i  (copy_wr_i),
    .wr_addr_i(copy_ctx_i),
    .wr_data_i(copy_wr_data)
  );

  // STAGE 1
  logic d1_valid;
  dop_e d1_op;
  logic [CtxW-1:0] d1_ctx;
  logic d1_skipped;
  logic [SeqW-1:0] d1_run;  // sequence numbers the notice completes
  logic d1_set;
  logic [31:0] d1_cum;
  logic d1_rel_valid;
  logic d1_copy_valid;
  logic d3_valid;
  logic [CtxW-1:0] d3_ctx;
  rel_state_t d3_rel;

  rel_state_t rel_fwd;
  rpt_copy_t copy_in;
  rel_state_t rel_new;
  logic [SeqW-1:0] next_after;
  logic [SeqW-1:0] quiet_diff;
  logic quiet;
  logic cell_ahead;
  logic cell_ok;
  logic report_ahead;
  logic report_in_range;
  logic report_over_cell;
  logic use_cell;
  logic use_report;
  logic d1_bad;

  always_comb begin
    if (d2_valid && d2_ctx == d1_ctx) rel_fwd = d2_rel;
    else if (d3_valid && d3_ctx == d1_ctx) rel_fwd = d3_rel;
    else rel_fwd = d1_rel_valid ? rel_rdata : '0;
    copy_in = d1_copy_valid ? copy_rdata : '0;
  end

  // Candidates are compared in parallel: the cell's count, the last report's count once every
  // sequence number below its next_seq is done, and the current release position.
  always_comb begin
    rel_new = rel_fwd;
    next_after = (d1_op == DopDone) ? rel_fwd.done_next + d1_run : rel_fwd.done_next;
    quiet_diff = next_after - copy_in.next;
    quiet = !quiet_diff[SeqW-1];
    cell_ahead = (d1_op == DopDone) && !d1_skipped && ahead32(d1_cum, rel_fwd.released);
    cell_ok = within_granted(d1_cum, copy_in.issued);
    report_ahead = quiet && ahead32(copy_in.cum, rel_fwd.released);
    report_in_range = within_granted(copy_in.cum, copy_in.issued);
    report_over_cell = ahead32(copy_in.cum, d1_cum);
    use_cell = cell_ahead && cell_ok;
    use_report = report_ahead && report_in_range && (!use_cell || report_over_cell);
    d1_bad = cell_ahead && !cell_ok;
    rel_new.done_next = next_after;
    if (use_report) rel_new.released = copy_in.cum;
    else if (use_cell) rel_new.released = d1_cum;
    // A resync probe releases nothing. An adoption moves the release position without a
    // release, since the grants it covers were never counted here.
    if (d1_op == DopResync) begin
      rel_new = rel_fwd;
      if (d1_set) rel_new.released = d1_cum;
    end
  end

  // STAGE 2 REGISTERS
  logic [IssuedW-1:0] d2_old_released;
  logic [IssuedW-1:0] d2_issued;
  logic d2_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid <= 1'b0;
      d1_op <= DopNone;
      d1_ctx <= '0;
      d1_skipped <= 1'b0;
      d1_run <= '0;
      d1_set <= 1'b0;
      d1_cum <= '0;
      d1_rel_valid <= 1'b0;
      d1_copy_valid <= 1'b0;
      d2_valid <= 1'b0;
      d2_op <= DopNone;
      d2_ctx <= '0;
      d2_rel <= '0;
      d2_old_released <= '0;
      d2_issued <= '0;
      d2_bad <= 1'b0;
      d3_valid <= 1'b0;
      d3_ctx <= '0;
      d3_rel <= '0;
    end else begin
      d1_valid <= (d0_op != DopNone);
      d1_op <= d0_op;
      d1_ctx <= d0_ctx;
      d1_skipped <= done_i.skipped;
      // A gap notice covers a run of skipped numbers, given less one in credit_cum.
      d1_run <= done_i.skipped ? SeqW'(done_i.credit_cum) + 1'b1 : SeqW'(1);
      d1_set <= (d0_op == DopResync) && rsy_i.set;
      d1_cum <= (d0_op == DopResync) ? rsy_i.released : done_i.credit_cum;
      d1_rel_valid <= rel_valid_i[d0_ctx];
      d1_copy_valid <= rpt_valid_i[d0_ctx];
      d2_valid <= d1_valid;
      d2_op <= d1_op;
      d2_ctx <= d1_ctx;
      d2_rel <= rel_new;
      d2_old_released <= rel_new.released[31:GrantShift];
      if (d1_op != DopResync) d2_old_released <= rel_fwd.released[31:GrantShift];
      d2_issued <= copy_in.issued;
      d2_bad <= d1_bad;
      d3_valid <= d2_valid;
      d3_ctx <= d2_ctx;
      d3_rel <= d2_rel;
    end
  end

  assign copy_wr_data = '{next: copy_next_i, cum: copy_cum_i, issued: copy_issued_i};
  assign settle_clear_o = d0_op == DopSettle;
  assign settle_clear_ctx_o = settle_cand_q;
  assign valid_o = d2_valid && d2_op != DopResync;
  assign rsy_ready_o = d0_op == DopResync;
  assign rsy_res_valid_o = d2_valid && d2_op == DopResync;
  assign rsy_done_next_o = d2_rel.done_next;
  assign settle_o = d2_op == DopSettle;
  assign ctx_o = d2_ctx;
  assign release_grants_o = valid_o ? d2_rel.released[31:GrantShift] - d2_old_released : '0;
  assign outstanding_after_o = d2_issued - d2_rel.released[31:GrantShift];
  assign bad_o = d2_bad;

  `CHB_ASSERT(a_done_ctx_range, done_valid_i |-> 32'(done_i.ctx) < NumVoqs)
  `CHB_ASSERT_KNOWN(a_done_valid_known, done_valid_i)

endmodule
