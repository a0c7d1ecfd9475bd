// Credit and update lanes of the request and credit unit, with dequeue token issue.
module chb_credit_lane
  import chb_pkg::*;
  import chb_credit_pkg::*;
#(
    parameter int unsigned DepLag = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input ctrl_cfg_t cfg_i,
    input logic [TimeW-1:0] now_i,

    // CREDIT LANE OPERATION
    input credit_op_e op_i,
    input logic op_early_i,  // evaluation of an update not yet taken
    input logic [VoqW-1:0] op_voq_i,
    input logic [7:0] op_charge_i,
    input logic [15:0] op_count_i,
    input logic op_sync_i,
    input logic op_last_i,
    input rsy_credit_op_t op_rsy_i,
    input logic [NumVoqs-1:0] flush_owed_i,

    // VOQ UPDATES AND FLUSHES
    input logic upd_valid_i,
    input voq_upd_t upd_i,
    input logic ahead_valid_i,  // update taken in the next cycle
    input voq_upd_t ahead_i,
    input logic void_valid_i,
    input logic [VoqW-1:0] void_voq_i,
    input logic flush_valid_i,
    input logic [VoqW-1:0] flush_voq_i,

    // PIPELINE STATE
    output logic o1_valid_o,
    output credit_op_e o1_op_o,
    output logic [VoqW-1:0] o1_voq_o,
    output logic o1_take_o,
    output logic o2_valid_o,
    output credit_op_e o2_op_o,
    output logic [VoqW-1:0] o2_voq_o,
    output seq_state_t o2_seq_o,
    output credit_state_t o2_cred_o,
    output logic [SeqW-1:0] o2_stamp_seq_o,
    output logic o2_stale_o,
    output logic o2_overcap_o,
    output logic o2_force_o,
    output logic o2_last_o,
    output credit_eval_t o2_eval_o,
    output logic o2_busy_o,
    output logic u2_valid_o,
    output logic [VoqW-1:0] u2_voq_o,
    output credit_state_t u2_cred_o,
    output credit_eval_t u2_eval_o,

    // TOKENS
    output logic tok_valid_o,
    output logic [1:0] tok_count_o,
    output logic o2_more_o,
    output logic u2_more_o
);
  `include "chb_assert.svh"

  // ENTRY FLAGS
  // The RAMs are not reset, so an entry reads as zero until the lane writes it. A flush
  // voids the entry's tokens, because the scheduler drops its own at the same flush.
  logic [NumVoqs-1:0] credit_valid_q;
  logic [NumVoqs-1:0] mirror_valid_q;
  logic [NumVoqs-1:0] void_q;

  // RAMS
  seq_state_t seq_rdata;
  credit_state_t cred_a_rdata;
  credit_state_t cred_b_rdata;
  mirror_t mirror_rdata;
  mirror_t upd_mirror;
  mirror_t ahead_mirror;

  logic o2_valid;
  credit_op_e o2_op;
  logic [VoqW-1:0] o2_voq;
  seq_state_t o2_seq;
  credit_state_t o2_cred;
  credit_state_t o2_cred_w;
  mirror_t o2_mir;

  assign upd_mirror.cells = upd_i.cells;
  assign upd_mirror.backlog = upd_i.backlog;
  assign upd_mirror.head = upd_i.head_charge;
  assign ahead_mirror.cells = ahead_i.cells;
  assign ahead_mirror.backlog = ahead_i.backlog;
  assign ahead_mirror.head = ahead_i.head_charge;

  chb_ram_1r1w #(
      .Words(NumVoqs),
      .Width($bits(seq_state_t))
  ) u_seq_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (op_i != OpNone),
      .rd_addr_i(op_voq_i),
      .rd_data_o(seq_rdata),
      .wr_en_i  (o2_valid),
      .wr_addr_i(o2_voq),
      .wr_data_i(o2_seq)
  );

  // The credit state is kept twice so the update lane has a read port of its own.
  chb_ram_1r1w #(
      .Words(NumVoqs),
      .Width($bits(credit_state_t))
  ) u_credit_a_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (op_i != OpNone),
      .rd_addr_i(op_voq_i),
      .rd_data_o(cred_a_rdata),
      .wr_en_i  (o2_valid),
      .wr_addr_i(o2_voq),
      .wr_data_i(o2_cred_w)
  );

  chb_ram_1r1w #(
      .Words(NumVoqs),
      .Width($bits(credit_state_t))
  ) u_credit_b_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (upd_valid_i),
      .rd_addr_i(upd_i.voq),
      .rd_data_o(cred_b_rdata),
      .wr_en_i  (o2_valid),
      .wr_addr_i(o2_voq),
      .wr_data_i(o2_cred_w)
  );

  chb_ram_1r1w #(
      .Words(NumVoqs),
      .Width($bits(mirror_t))
  ) u_mirror_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (op_i != OpNone),
      .rd_addr_i(op_voq_i),
      .rd_data_o(mirror_rdata),
      .wr_en_i  (upd_valid_i),
      .wr_addr_i(upd_i.voq),
      .wr_data_i(upd_mirror)
  );

  // STAGE 1 REGISTERS
  logic o1_valid;
  credit_op_e o1_op;
  logic o1_early;
  logic [VoqW-1:0] o1_voq;
  logic [7:0] o1_charge;
  logic [15:0] o1_count;
  logic o1_sync;
  logic o1_last;
  rsy_credit_op_t o1_rsy;
  logic o1_credit_valid;
  logic o1_mirror_valid;

  logic o3_valid;
  logic [VoqW-1:0] o3_voq;
  seq_state_t o3_seq;
  credit_state_t o3_cred;

  logic u1_valid;
  logic [VoqW-1:0] u1_voq;
  mirror_t u1_mir;
  logic u1_credit_valid;

  logic o2_void;
  logic o2_ahead;  // an early evaluation that used the update ahead of the lane

  // CREDIT LANE, STAGE 1: FORWARD AND APPLY
  // An entry that the stage ahead has just taken out of its void must not be voided again.
  logic o1_void;
  logic o1_take;
  seq_state_t seq_fwd;
  credit_state_t cred_fwd;
  mirror_t mir_fwd;
  seq_state_t seq_new;
  credit_state_t cred_new;
  logic [DeqTokenW-1:0] tok_base;
  logic [SeqW-1:0] stamp_seq_new;
  logic stale_new;
  logic overcap_new;
  logic [15:0] grant_delta;
  logic grant_ahead;
  logic [CreditW+4:0] grant_sum;
  logic excess;
  logic residual;
  logic [NeedW-1:0] need1_new;
  logic [NeedW-1:0] need2_new;
  logic busy_new;

  assign o1_void = void_q[o1_voq] && !(o2_valid && o2_voq == o1_voq && o2_void);
  assign o1_take = (o1_op == OpDep) && flush_owed_i[o1_voq];

  // An early evaluation sees the update behind it a cycle ahead of the lane, but only
  // while the VOQ has no token out. No departure of the VOQ is then on its way, so the
  // update cannot show a cell gone whose token and charge are still held. The op of the
  // VOQ behind it sees the same update at the lane's input, so every op after the
  // evaluation counts the tokens it issued against that update.
  logic ahead_now;
  logic ahead_used;
  logic upd_now;

  assign ahead_now = o1_early && o1_op == OpEval && ahead_valid_i && ahead_i.voq == o1_voq;
  assign ahead_used = ahead_now && cred_fwd.tokens == '0;
  assign upd_now = o2_valid && o2_ahead && o2_voq == o1_voq
      && upd_valid_i && upd_i.voq == o1_voq;

  always_comb begin
    if (o2_valid && o2_voq == o1_voq) begin
      seq_fwd  = o2_seq;
      cred_fwd = o2_cred_w;
    end else if (o3_valid && o3_voq == o1_voq) begin
      seq_fwd  = o3_seq;
      cred_fwd = o3_cred;
    end else begin
      seq_fwd  = o1_credit_valid ? seq_rdata : '0;
      cred_fwd = o1_credit_valid ? cred_a_rdata : '0;
    end
    if (o1_void) cred_fwd.tokens = '0;
  end

  always_comb begin
    if (ahead_used) mir_fwd = ahead_mirror;
    else if (upd_now) mir_fwd = upd_mirror;
    else if (u1_valid && u1_voq == o1_voq) mir_fwd = u1_mir;
    else mir_fwd = o1_mirror_valid ? mirror_rdata : '0;
  end

  assign tok_base  = cred_fwd.tokens - DeqTokenW'(o1_op == OpDep);
  assign need1_new = NeedW'(mir_fwd.head) + tail_bound({1'b0, tok_base});
  assign need2_new = NeedW'(mir_fwd.head) + tail_bound({1'b0, tok_base} + 1'b1);

  always_comb begin
    seq_new = seq_fwd;
    cred_new = cred_fwd;
    cred_new.tokens = tok_base;
    stamp_seq_new = seq_fwd.seq;
    stale_new = 1'b0;
    overcap_new = 1'b0;
    busy_new = 1'b0;
    grant_delta = o1_count - seq_fwd.applied;
    grant_ahead = (grant_delta != '0) && !grant_delta[15];
    grant_sum = (CreditW + 5)'(cred_fwd.credit) + ((CreditW + 5)'(grant_delta) << GrantShift);
    excess = cred_fwd.credit > mir_fwd.backlog;
    residual = (cred_fwd.credit < CreditW'(mir_fwd.head)) && (cred_fwd.tokens == '0);
    unique case (o1_op)
      OpDep: begin
        stamp_seq_new = seq_fwd.seq + SeqW'(o1_take);
        seq_new.seq = seq_fwd.seq + SeqW'(o1_take) + SeqW'(1);
        seq_new.cum = seq_fwd.cum + 32'(o1_charge);
        cred_new.credit = cred_fwd.credit - CreditW'(o1_charge);
      end
      OpGrant: begin
        overcap_new = grant_ahead && ((grant_delta > 16'(cfg_i.grant_cap))
                                      || (grant_sum >> CreditW) != '0);
        stale_new = !grant_ahead && !o1_sync;
        if (grant_ahead && !overcap_new) begin
          seq_new.applied = o1_count;
          cred_new.credit = grant_sum[CreditW-1:0];
          cred_new.grant_new = 1'b1;
        end
      end
      OpFlush: begin
        seq_new.seq = seq_fwd.seq + SeqW'(1);
      end
      OpReport: begin
        // Credit beyond the backlog goes back to the destination in this report. So does
        // credit too small for the head cell, since the destination keeps a whole grant
        // reserved for it and would otherwise wait for it while the source waits for more.
        // Tokens out are always covered by the credit kept.
        if (residual) begin
          cred_new.credit = '0;
          seq_new.cum = seq_fwd.cum + 32'(cred_fwd.credit);
        end else if (excess) begin
          cred_new.credit = mir_fwd.backlog;
          seq_new.cum = seq_fwd.cum + 32'(cred_fwd.credit) - 32'(mir_fwd.backlog);
        end
        cred_new.rep_demand = residual ? mir_fwd.backlog :
            demand_of(cred_fwd.credit, mir_fwd.backlog);
        cred_new.rep_time = now_i;
        cred_new.grant_new = 1'b0;
        seq_new.report_seq = seq_fwd.report_seq + 16'd1;
      end
      OpResync: begin
        // Credit may be cleared only with no token out, since a token's cell still departs.
        busy_new = (o1_rsy.op != RsyRead) && (cred_fwd.tokens != '0);
        if (!busy_new && (o1_rsy.op == RsyServe || o1_rsy.op == RsyServeSkip)) begin
          cred_new.credit = '0;
          seq_new.cum = seq_fwd.cum + 32'(cred_fwd.credit);
        end
        if (!busy_new && o1_rsy.op == RsyServeSkip) seq_new.seq = seq_fwd.seq + 1'b1;
        if (!busy_new && o1_rsy.op == RsyAdopt) begin
          cred_new.credit = '0;
          seq_new.applied = o1_rsy.grant_cum[15:0];
          seq_new.cum = {o1_rsy.grant_cum, GrantShift'(0)};
          seq_new.seq = o1_rsy.seq;
          seq_new.report_seq = o1_rsy.report_seq;
        end
      end
      default: ;
    endcase
  end

  // FLUSH HUSH
  // The scheduler drops a flow's tokens at its flush. Tokens issued from the state before
  // the flush would reach it after that, so none are issued from the flush until the lane
  // has voided the entry, DepLag + 1 cycles later.
  logic [DepLag:0] hush_valid_q;
  logic [DepLag:0][VoqW-1:0] hush_voq_q;
  logic o2_hush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hush_valid_q <= '0;
      hush_voq_q   <= '0;
    end else begin
      hush_valid_q[0] <= flush_valid_i;
      hush_voq_q[0]   <= flush_voq_i;
      for (int k = 1; k <= DepLag; k++) begin
        hush_valid_q[k] <= hush_valid_q[k-1];
        hush_voq_q[k]   <= hush_voq_q[k-1];
      end
    end
  end

  always_comb begin
    o2_hush = flush_valid_i && flush_voq_i == o2_voq;
    for (int k = 0; k <= DepLag; k++) begin
      if (hush_valid_q[k] && hush_voq_q[k] == o2_voq) o2_hush = 1'b1;
    end
  end

  // CREDIT LANE, STAGE 2: TOKEN ISSUE
  // Token n covers the head charge and n - 1 worst-case charges, or the whole backlog once
  // the credit covers it. So the credit kept always covers every cell a token can take.
  logic [NeedW-1:0] o2_need1;
  logic [NeedW-1:0] o2_need2;
  logic [SeqW-1:0] o2_stamp_seq;
  logic o2_stale;
  logic o2_overcap;
  logic o2_force;
  logic o2_last;
  logic o2_busy;
  logic all_covered;
  logic can1;
  logic can2;
  logic [1:0] tok_count;

  assign all_covered = o2_cred.credit >= CreditW'(o2_mir.backlog);
  assign can1 = !o2_hush && (o2_cred.tokens != DeqTokenW'(DeqTokenMax))
              && (o2_mir.cells > CellsW'(o2_cred.tokens))
              && (all_covered || o2_cred.credit >= CreditW'(o2_need1));
  assign can2 = can1 && (o2_cred.tokens < DeqTokenW'(DeqTokenMax - 1))
              && (o2_mir.cells > CellsW'(o2_cred.tokens) + 1'b1)
              && (all_covered || o2_cred.credit >= CreditW'(o2_need2));
  assign tok_count = 2'(can1) + 2'(can2);

  always_comb begin
    o2_cred_w = o2_cred;
    o2_cred_w.tokens = o2_cred.tokens + DeqTokenW'(tok_count);
  end

  // UPDATE LANE, STAGE 1
  logic u1_void;
  credit_state_t u1_cred_fwd;
  logic [NeedW-1:0] u1_need;
  logic u2_valid;
  logic [VoqW-1:0] u2_voq;
  mirror_t u2_mir;
  credit_state_t u2_cred;
  logic [NeedW-1:0] u2_need;

  assign u1_void = void_q[u1_voq] && !(o2_valid && o2_voq == u1_voq && o2_void);

  always_comb begin
    if (o2_valid && o2_voq == u1_voq) u1_cred_fwd = o2_cred_w;
    else if (o3_valid && o3_voq == u1_voq) u1_cred_fwd = o3_cred;
    else u1_cred_fwd = u1_credit_valid ? cred_b_rdata : '0;
    if (u1_void) u1_cred_fwd.tokens = '0;
  end

  assign u1_need = NeedW'(u1_mir.head) + tail_bound({1'b0, u1_cred_fwd.tokens});

  // PIPELINE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o1_valid <= 1'b0;
      o1_op <= OpNone;
      o1_early <= 1'b0;
      o1_voq <= '0;
      o1_charge <= '0;
      o1_count <= '0;
      o1_sync <= 1'b0;
      o1_last <= 1'b0;
      o1_rsy <= '0;
      o1_credit_valid <= 1'b0;
      o1_mirror_valid <= 1'b0;
      o2_valid <= 1'b0;
      o2_op <= OpNone;
      o2_voq <= '0;
      o2_seq <= '0;
      o2_cred <= '0;
      o2_mir <= '0;
      o2_need1 <= '0;
      o2_need2 <= '0;
      o2_void <= 1'b0;
      o2_ahead <= 1'b0;
      o2_stamp_seq <= '0;
      o2_stale <= 1'b0;
      o2_overcap <= 1'b0;
      o2_force <= 1'b0;
      o2_last <= 1'b0;
      o2_busy <= 1'b0;
      o3_valid <= 1'b0;
      o3_voq <= '0;
      o3_seq <= '0;
      o3_cred <= '0;
      u1_valid <= 1'b0;
      u1_voq <= '0;
      u1_mir <= '0;
      u1_credit_valid <= 1'b0;
      u2_valid <= 1'b0;
      u2_voq <= '0;
      u2_mir <= '0;
      u2_cred <= '0;
      u2_need <= '0;
    end else begin
      o1_valid <= (op_i != OpNone);
      o1_op <= op_i;
      o1_early <= op_early_i;
      o1_voq <= op_voq_i;
      o1_charge <= op_charge_i;
      o1_count <= op_count_i;
      o1_sync <= op_sync_i;
      o1_last <= op_last_i;
      o1_rsy <= op_rsy_i;
      // Read beside the RAMs. An entry written since is forwarded at stage 1.
      o1_credit_valid <= credit_valid_q[op_voq_i];
      o1_mirror_valid <= mirror_valid_q[op_voq_i];
      o2_valid <= o1_valid;
      o2_op <= o1_op;
      o2_voq <= o1_voq;
      o2_seq <= seq_new;
      o2_cred <= cred_new;
      o2_mir <= mir_fwd;
      o2_need1 <= need1_new;
      o2_need2 <= need2_new;
      o2_void <= o1_valid && o1_void;
      o2_ahead <= o1_valid && ahead_used;
      o2_stamp_seq <= stamp_seq_new;
      o2_stale <= stale_new;
      o2_overcap <= overcap_new;
      // An adoption owes a report, since the peer has forgotten the last one. A serve
      // does not, because the requester drops reports until it has adopted.
      o2_force <= ((o1_op == OpGrant) && o1_sync) ||
          ((o1_op == OpResync) && (o1_rsy.op == RsyAdopt) && !busy_new);
      o2_last <= o1_last;
      o2_busy <= busy_new;
      o3_valid <= o2_valid;
      o3_voq <= o2_voq;
      o3_seq <= o2_seq;
      o3_cred <= o2_cred_w;
      u1_valid <= upd_valid_i;
      u1_voq <= upd_i.voq;
      u1_mir <= upd_mirror;
      u1_credit_valid <= credit_valid_q[upd_i.voq];
      u2_valid <= u1_valid;
      u2_voq <= u1_voq;
      u2_mir <= u1_mir;
      u2_cred <= u1_cred_fwd;
      u2_need <= u1_need;
    end
  end

  // ENTRY FLAG UPDATES
  // A void set in the cycle the lane clears it belongs to a later flush and stays.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_q <= '0;
      mirror_valid_q <= '0;
      void_q <= '0;
    end else begin
      if (upd_valid_i) mirror_valid_q[upd_i.voq] <= 1'b1;
      if (o2_valid) credit_valid_q[o2_voq] <= 1'b1;
      if (o2_valid && o2_void) void_q[o2_voq] <= 1'b0;
      if (void_valid_i) void_q[void_voq_i] <= 1'b1;
    end
  end

  // STAGE 2: EVALUATE BOTH LANES
  // The credit lane op beside this update in stage 1 has its result in stage 2 now, and it
  // saw the update, so it issues the tokens the update allows.
  credit_state_t u2_cred_final;
  logic u2_beside;

  assign u2_beside = o2_valid && o2_voq == u2_voq;
  assign u2_cred_final = u2_beside ? o2_cred_w : u2_cred;
  assign u2_more_o = u2_valid && !u2_beside && (u2_cred.tokens != DeqTokenW'(DeqTokenMax))
                   && (u2_mir.cells > CellsW'(u2_cred.tokens))
                   && (u2_cred.credit >= CreditW'(u2_mir.backlog)
                       || u2_cred.credit >= CreditW'(u2_need));
  assign o2_more_o = o2_valid && can2 && (o2_cred.tokens < DeqTokenW'(DeqTokenMax - 2))
                   && (o2_mir.cells > CellsW'(o2_cred.tokens) + CellsW'(2));

  // OUTPUTS
  assign o1_valid_o = o1_valid;
  assign o1_op_o = o1_op;
  assign o1_voq_o = o1_voq;
  assign o1_take_o = o1_valid && o1_take;
  assign o2_valid_o = o2_valid;
  assign o2_op_o = o2_op;
  assign o2_voq_o = o2_voq;
  assign o2_seq_o = o2_seq;
  assign o2_cred_o = o2_cred_w;
  assign o2_stamp_seq_o = o2_stamp_seq;
  assign o2_stale_o = o2_stale;
  assign o2_overcap_o = o2_overcap;
  assign o2_force_o = o2_force;
  assign o2_last_o = o2_last;
  assign o2_busy_o = o2_busy;
  assign o2_eval_o = evaluate(
      o2_cred.credit,
      o2_cred.rep_demand,
      o2_cred.rep_time,
      o2_cred.grant_new,
      o2_mir,
      now_i,
      cfg_i.report_gap
  );
  assign u2_valid_o = u2_valid;
  assign u2_voq_o = u2_voq;
  assign u2_cred_o = u2_cred_final;
  assign u2_eval_o = evaluate(
      u2_cred_final.credit,
      u2_cred_final.rep_demand,
      u2_cred_final.rep_time,
      u2_cred_final.grant_new,
      u2_mir,
      now_i,
      cfg_i.report_gap
  );
  assign tok_valid_o = o2_valid && tok_count != '0;
  assign tok_count_o = tok_count;

  logic unused_cfg;
  assign unused_cfg = ^{
    cfg_i.hold, cfg_i.spacing, cfg_i.refresh, cfg_i.resync_quiet, cfg_i.silent_time, o1_rsy.voq
  };

  // ASSERTIONS
  // Credit never goes negative: every departure finds its charge in credit.
  `CHB_ASSERT(a_credit_never_negative,
              o1_valid && o1_op == OpDep |-> cred_fwd.credit >= CreditW'(o1_charge))
  `CHB_ASSERT(a_dep_has_token, o1_valid && o1_op == OpDep |-> cred_fwd.tokens != '0)
  `CHB_ASSERT(a_tokens_within_cells,
              o2_valid && !o2_hush |-> CellsW'(o2_cred_w.tokens) <= o2_mir.cells)
  `CHB_ASSERT(a_dep_not_hushed, o2_valid && o2_op == OpDep |-> !o2_hush)
  `CHB_ASSERT(a_report_within_backlog,
              o2_valid && o2_op == OpReport |-> o2_cred.credit <= o2_mir.backlog)
  `CHB_ASSERT(
      a_report_keeps_tokens,
      o2_valid && o2_op == OpReport && o2_cred.tokens != '0 |-> o2_cred.credit >= CreditW'(o2_mir.head))
  `CHB_COVER(c_two_tokens, tok_valid_o && tok_count == 2'd2)
  `CHB_COVER(c_tokens_hushed, o2_valid && o2_hush && o2_mir.cells != '0)
  `CHB_COVER(c_tokens_voided, o1_valid && o1_void && void_q[o1_voq])
  `CHB_COVER(c_credit_returned, o1_valid && o1_op == OpReport && excess)
  `CHB_COVER(c_residual_returned,
             o1_valid && o1_op == OpReport && residual && cred_fwd.credit != '0)
  `CHB_COVER(c_dep_takes_flush, o1_valid && o1_op == OpDep && o1_take)
  // The update an early evaluation used reaches the lane in the next cycle, with no
  // departure or flush beside it.
  `CHB_ASSERT(a_ahead_taken, o2_valid && o2_ahead |->
              upd_valid_i && upd_i.voq == o2_voq && op_i != OpDep && !void_valid_i)
  `CHB_COVER(c_early_issue, o1_valid && ahead_used && ahead_i.cells != '0)
  `CHB_COVER(c_early_next, o1_valid && upd_now)
  `CHB_COVER(c_early_held, o1_valid && ahead_now && cred_fwd.tokens != '0)

endmodule
