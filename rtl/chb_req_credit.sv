// Request and credit unit: per-VOQ byte credit, sequence stamps and backlog reports.
module chb_req_credit
  import chb_pkg::*;
#(
  // Cycles by which the VOQ update of a dequeue may lead its departure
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

  // EVENTS
  output logic grant_stale_o,
  output logic grant_over_cap_o
);
  `include "chb_assert.svh"

  localparam int unsigned CreditW = 24;
  localparam int unsigned GrantShift = $clog2(GrantBytes);
  // Deep lets the spray scheduler win this many decisions before the flags show the first.
  localparam int unsigned DeepCells = 6;
  localparam int unsigned DeepMargin = (DeepCells - 1) * PayloadBytes;
  localparam int unsigned CellsW = IcellW + 1;
  localparam int unsigned TimeW = 16;
  localparam int unsigned HoldoffDepth = 16;
  localparam int unsigned GrantDepth = 4;

  typedef enum logic [2:0] {
    OpNone = 3'd0,
    OpDep = 3'd1,
    OpGrant = 3'd2,
    OpFlush = 3'd3,
    OpReport = 3'd4,
    OpEval = 3'd5
  } op_e;

  // Sequence side of a VOQ, touched only by the credit lane
  typedef struct packed {
    logic [15:0] applied;
    logic [15:0] report_seq;
    logic [SeqW-1:0] seq;
    logic [31:0] cum;
  } seq_state_t;

  // Credit side of a VOQ, written by the credit lane and read by both lanes
  typedef struct packed {
    logic [CreditW-1:0] credit;
    logic [23:0] rep_demand;  // uncredited backlog last reported
    logic [TimeW-1:0] rep_time;
  } credit_state_t;

  typedef struct packed {
    logic [CellsW-1:0] cells;
    logic [23:0] backlog;
    logic [7:0] head;
  } mirror_t;

  typedef struct packed {
    logic eligible;
    logic deep;
    logic idle;
    logic dem_nz;
    logic need;
    logic urgent;
    logic gap_ok;
  } eval_t;

  typedef struct packed {
    logic [VoqW-1:0] voq;
    logic [15:0] count;
    logic sync;
  } grant_in_t;

  typedef struct packed {
    logic [VoqW-1:0]  voq;
    logic [TimeW-1:0] due;
  } holdoff_t;

  function automatic logic [AdapterW-1:0] dest_of(input logic [VoqW-1:0] voq);
    return AdapterW'(voq >> ClassW);
  endfunction

  function automatic logic [23:0] demand_of(input logic [CreditW-1:0] credit,
                                            input logic [23:0] backlog);
    return (backlog > credit) ? backlog - credit : '0;
  endfunction

  function automatic eval_t evaluate(input credit_state_t c, input mirror_t m,
                                     input logic [TimeW-1:0] now, input logic [7:0] gap);
    eval_t e;
    logic [23:0] demand;
    logic [TimeW-1:0] elapsed;
    demand = demand_of(c.credit, m.backlog);
    elapsed = now - c.rep_time;
    e.eligible = (m.cells != '0) && (c.credit >= CreditW'(m.head));
    e.deep = (m.cells >= CellsW'(DeepCells))
           && (c.credit >= CreditW'(m.head) + CreditW'(DeepMargin));
    e.idle = (c.credit != '0) && (m.cells == '0);
    e.dem_nz = (demand != '0);
    e.need = (demand != c.rep_demand) || (c.credit > m.backlog)
           || ((c.credit != '0) && (c.credit < CreditW'(m.head)));
    e.urgent = e.dem_nz != (c.rep_demand != '0);
    e.gap_ok = elapsed >= {4'd0, gap, 4'd0};
    return e;
  endfunction


  // VOQ MANAGER INPUTS
  // Updates and flushes are held DepLag cycles so that a departure is never taken after the
  // update that already left its cell out. A report in between would otherwise return the
  // credit that the departure still needs.
  logic upd_valid;
  voq_upd_t upd;
  logic flush_valid;
  logic [VoqW-1:0] flush_voq;

  if (DepLag == 0) begin : g_no_lag
    assign upd_valid = voq_upd_valid_i;
    assign upd = voq_upd_i;
    assign flush_valid = flush_valid_i;
    assign flush_voq = flush_voq_i;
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
    assign flush_valid = flush_valid_q[DepLag-1];
    assign flush_voq = flush_voq_q[DepLag-1];
  end

  // TIME BASE
  logic [TimeW-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) now_q <= '0;
    else now_q <= now_q + 1'b1;
  end

  // PER-VOQ FLAGS
  logic [NumVoqs-1:0] credit_valid_q, credit_valid_d;  // credit lane RAMs written
  logic [NumVoqs-1:0] mirror_valid_q, mirror_valid_d;
  logic [NumVoqs-1:0] sent_elig_q, sent_elig_d;
  logic [NumVoqs-1:0] sent_deep_q, sent_deep_d;
  logic [NumVoqs-1:0] dirty_q, dirty_d;  // eligibility change not yet sent
  logic [NumVoqs-1:0] idle_q, idle_d;
  logic [NumVoqs-1:0] rpt_voq_q, rpt_voq_d;  // report owed to the destination
  logic [NumVoqs-1:0] refresh_q, refresh_d;
  logic [NumVoqs-1:0] held_q, held_d;  // waiting in the hold-off queue
  logic [NumVoqs-1:0] flush_q, flush_d;  // sequence number owed to a flush
  logic [NumAdapters-1:0] dest_urg_q, dest_urg_d;
  logic [NumAdapters-1:0] dest_norm_q, dest_norm_d;

  // GRANT QUEUE
  logic grant_in_ready;
  logic grant_out_valid;
  logic grant_pop;
  grant_in_t grant_in;
  grant_in_t grant_out;

  assign grant_in.voq = {grant_msg_i.sender[AdapterW-1:0], grant_msg_i.cls[ClassW-1:0]};
  grant_body_t grant_body;
  logic [$clog2(GrantDepth):0] unused_grant_count;

  assign grant_body = grant_body_t'(grant_msg_i.body);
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

  // Candidates are registered for timing and checked against the live flag at issue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_cand_valid_q <= 1'b0;
      flush_cand_q <= '0;
      eval_cand_valid_q <= 1'b0;
      eval_cand_q <= '0;
    end else begin
      flush_cand_valid_q <= flush_any;
      flush_cand_q <= flush_pick;
      eval_cand_valid_q <= eval_any;
      eval_cand_q <= eval_pick;
    end
  end

  // REPORT READ STREAM
  logic rd_active_q;
  logic [AdapterW-1:0] rd_dest_q;
  logic [NumClasses-1:0] rd_mask_q;
  logic [NumClasses-1:0] rd_mask_d;
  logic rd_active_d;
  logic [VoqW-1:0] rd_base;
  logic [NumClasses-1:0] rd_mask_new;
  logic [ClassW-1:0] rd_cls;
  logic rd_last;

  assign rd_base = {rpt_rd_dest_i, ClassW'(0)};
  assign rd_mask_new = rpt_voq_q[rd_base+:NumClasses];

  always_comb begin
    rd_cls = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (rd_mask_q[c]) rd_cls = ClassW'(c);
    end
    rd_last = (rd_mask_q & ~(NumClasses'(1) << rd_cls)) == '0;
  end

  // CREDIT LANE, STAGE 0: OP SELECT
  op_e o0_op;
  logic [VoqW-1:0] o0_voq;
  logic o0_take;
  logic [15:0] o0_count;
  logic o0_sync;
  logic o0_last;

  always_comb begin
    o0_op = OpNone;
    o0_voq = '0;
    o0_take = 1'b0;
    o0_count = '0;
    o0_sync = 1'b0;
    o0_last = 1'b0;
    grant_pop = 1'b0;
    if (dep_valid_i) begin
      o0_op   = OpDep;
      o0_voq  = dep_i.voq;
      o0_take = flush_q[dep_i.voq];
    end else if (grant_out_valid) begin
      o0_op = OpGrant;
      o0_voq = grant_out.voq;
      o0_count = grant_out.count;
      o0_sync = grant_out.sync;
      grant_pop = 1'b1;
    end else if (flush_cand_valid_q && flush_q[flush_cand_q]) begin
      o0_op  = OpFlush;
      o0_voq = flush_cand_q;
    end else if (rd_active_q) begin
      o0_op   = OpReport;
      o0_voq  = {rd_dest_q, rd_cls};
      o0_last = rd_last;
    end else if (eval_cand_valid_q && dirty_q[eval_cand_q]) begin
      o0_op  = OpEval;
      o0_voq = eval_cand_q;
    end
  end

  // CREDIT LANE RAMS
  seq_state_t seq_rdata;
  credit_state_t cred_a_rdata;
  credit_state_t cred_b_rdata;
  mirror_t mirror_rdata;
  mirror_t upd_mirror;

  logic o2_valid;
  op_e o2_op;
  logic [VoqW-1:0] o2_voq;
  seq_state_t o2_seq;
  credit_state_t o2_cred;
  mirror_t o2_mir;
  logic [SeqW-1:0] o2_stamp_seq;
  logic o2_stale;
  logic o2_overcap;
  logic o2_force;
  logic o2_last;

  assign upd_mirror.cells = upd.cells;
  assign upd_mirror.backlog = upd.backlog;
  assign upd_mirror.head = upd.head_charge;

  chb_ram_1r1w #(
    .Words(NumVoqs),
    .Width($bits(seq_state_t))
  ) u_seq_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (o0_op != OpNone),
    .rd_addr_i(o0_voq),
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
    .rd_en_i  (o0_op != OpNone),
    .rd_addr_i(o0_voq),
    .rd_data_o(cred_a_rdata),
    .wr_en_i  (o2_valid),
    .wr_addr_i(o2_voq),
    .wr_data_i(o2_cred)
  );

  chb_ram_1r1w #(
    .Words(NumVoqs),
    .Width($bits(credit_state_t))
  ) u_credit_b_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (upd_valid),
    .rd_addr_i(upd.voq),
    .rd_data_o(cred_b_rdata),
    .wr_en_i  (o2_valid),
    .wr_addr_i(o2_voq),
    .wr_data_i(o2_cred)
  );

  chb_ram_1r1w #(
    .Words(NumVoqs),
    .Width($bits(mirror_t))
  ) u_mirror_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (o0_op != OpNone),
    .rd_addr_i(o0_voq),
    .rd_data_o(mirror_rdata),
    .wr_en_i  (upd_valid),
    .wr_addr_i(upd.voq),
    .wr_data_i(upd_mirror)
  );

  // CREDIT LANE, STAGE 1: FORWARD AND UPDATE
  logic o1_valid;
  op_e o1_op;
  logic [VoqW-1:0] o1_voq;
  logic [7:0] o1_charge;
  logic o1_take;
  logic [15:0] o1_count;
  logic o1_sync;
  logic o1_last;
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

  seq_state_t seq_fwd;
  credit_state_t cred_fwd;
  mirror_t mir_fwd;
  seq_state_t seq_new;
  credit_state_t cred_new;
  logic [SeqW-1:0] stamp_seq_new;
  logic stale_new;
  logic overcap_new;
  logic [15:0] grant_delta;
  logic grant_ahead;
  logic [CreditW+4:0] grant_sum;
  logic excess;
  logic residual;

  always_comb begin
    if (o2_valid && o2_voq == o1_voq) begin
      seq_fwd  = o2_seq;
      cred_fwd = o2_cred;
    end else if (o3_valid && o3_voq == o1_voq) begin
      seq_fwd  = o3_seq;
      cred_fwd = o3_cred;
    end else begin
      seq_fwd  = o1_credit_valid ? seq_rdata : '0;
      cred_fwd = o1_credit_valid ? cred_a_rdata : '0;
    end
    if (u1_valid && u1_voq == o1_voq) mir_fwd = u1_mir;
    else mir_fwd = o1_mirror_valid ? mirror_rdata : '0;
  end

  always_comb begin
    seq_new = seq_fwd;
    cred_new = cred_fwd;
    stamp_seq_new = seq_fwd.seq;
    stale_new = 1'b0;
    overcap_new = 1'b0;
    grant_delta = o1_count - seq_fwd.applied;
    grant_ahead = (grant_delta != '0) && !grant_delta[15];
    grant_sum = (CreditW + 5)'(cred_fwd.credit) + ((CreditW + 5)'(grant_delta) << GrantShift);
    excess = cred_fwd.credit > mir_fwd.backlog;
    residual = cred_fwd.credit < CreditW'(mir_fwd.head);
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
        end
      end
      OpFlush: begin
        seq_new.seq = seq_fwd.seq + SeqW'(1);
      end
      OpReport: begin
        // Credit beyond the backlog goes back to the destination in this report. So does
        // credit too small for the head cell, since the destination keeps a whole grant
        // reserved for it and would otherwise wait for it while the source waits for more.
        if (residual) begin
          cred_new.credit = '0;
          seq_new.cum = seq_fwd.cum + 32'(cred_fwd.credit);
        end else if (excess) begin
          cred_new.credit = mir_fwd.backlog;
          seq_new.cum = seq_fwd.cum + 32'(cred_fwd.credit) - 32'(mir_fwd.backlog);
        end
        cred_new.rep_demand = residual ? mir_fwd.backlog :
          demand_of(cred_fwd.credit, mir_fwd.backlog);
        cred_new.rep_time = now_q;
        seq_new.report_seq = seq_fwd.report_seq + 16'd1;
      end
      default: ;
    endcase
  end

  // UPDATE LANE, STAGE 1
  logic u2_valid;
  logic [VoqW-1:0] u2_voq;
  mirror_t u2_mir;
  credit_state_t u2_cred;
  credit_state_t u1_cred_fwd;

  always_comb begin
    if (o2_valid && o2_voq == u1_voq) u1_cred_fwd = o2_cred;
    else if (o3_valid && o3_voq == u1_voq) u1_cred_fwd = o3_cred;
    else u1_cred_fwd = u1_credit_valid ? cred_b_rdata : '0;
  end

  // PIPELINE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o1_valid <= 1'b0;
      o1_op <= OpNone;
      o1_voq <= '0;
      o1_charge <= '0;
      o1_take <= 1'b0;
      o1_count <= '0;
      o1_sync <= 1'b0;
      o1_last <= 1'b0;
      o1_credit_valid <= 1'b0;
      o1_mirror_valid <= 1'b0;
      o2_valid <= 1'b0;
      o2_op <= OpNone;
      o2_voq <= '0;
      o2_seq <= '0;
      o2_cred <= '0;
      o2_mir <= '0;
      o2_stamp_seq <= '0;
      o2_stale <= 1'b0;
      o2_overcap <= 1'b0;
      o2_force <= 1'b0;
      o2_last <= 1'b0;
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
    end else begin
      o1_valid <= (o0_op != OpNone);
      o1_op <= o0_op;
      o1_voq <= o0_voq;
      o1_charge <= dep_i.charge;
      o1_take <= o0_take;
      o1_count <= o0_count;
      o1_sync <= o0_sync;
      o1_last <= o0_last;
      o1_credit_valid <= credit_valid_q[o0_voq];
      o1_mirror_valid <= mirror_valid_q[o0_voq];
      o2_valid <= o1_valid;
      o2_op <= o1_op;
      o2_voq <= o1_voq;
      o2_seq <= seq_new;
      o2_cred <= cred_new;
      o2_mir <= mir_fwd;
      o2_stamp_seq <= stamp_seq_new;
      o2_stale <= stale_new;
      o2_overcap <= overcap_new;
      o2_force <= (o1_op == OpGrant) && o1_sync;
      o2_last <= o1_last;
      o3_valid <= o2_valid;
      o3_voq <= o2_voq;
      o3_seq <= o2_seq;
      o3_cred <= o2_cred;
      u1_valid <= upd_valid;
      u1_voq <= upd.voq;
      u1_mir <= upd_mirror;
      u1_credit_valid <= credit_valid_q[upd.voq];
      u2_valid <= u1_valid;
      u2_voq <= u1_voq;
      u2_mir <= u1_mir;
      u2_cred <= u1_cred_fwd;
    end
  end

  // FLUSH HUSH
  // The spray scheduler drops a flow's flags at its flush. Until both lanes have the flush
  // update, an evaluation of that VOQ may still predate the flush, so none is sent.
  logic [DepLag:0] hush_valid_q;
  logic [DepLag:0][VoqW-1:0] hush_voq_q;
  logic hush_u;
  logic hush_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hush_valid_q <= '0;
      hush_voq_q <= '0;
    end else begin
      hush_valid_q[0] <= flush_valid_i;
      hush_voq_q[0] <= flush_voq_i;
      for (int k = 1; k <= DepLag; k++) begin
        hush_valid_q[k] <= hush_valid_q[k-1];
        hush_voq_q[k] <= hush_voq_q[k-1];
      end
    end
  end

  // STAGE 2: EVALUATE BOTH LANES
  credit_state_t u2_cred_final;
  eval_t o_eval;
  eval_t u_eval;
  logic u_changed;
  logic o_changed;
  logic send_u;
  logic send_o;
  logic u_need;
  logic o_need;

  always_comb begin
    hush_u = flush_valid_i && flush_voq_i == u2_voq;
    hush_o = flush_valid_i && flush_voq_i == o2_voq;
    for (int k = 0; k <= DepLag; k++) begin
      if (hush_valid_q[k] && hush_voq_q[k] == u2_voq) hush_u = 1'b1;
      if (hush_valid_q[k] && hush_voq_q[k] == o2_voq) hush_o = 1'b1;
    end
  end

  // The credit lane op beside this update in stage 1 has its result in stage 2 now.
  assign u2_cred_final = (o2_valid && o2_voq == u2_voq) ? o2_cred : u2_cred;
  assign o_eval = evaluate(o2_cred, o2_mir, now_q, cfg_i.report_gap);
  assign u_eval = evaluate(u2_cred_final, u2_mir, now_q, cfg_i.report_gap);

  assign u_changed = u2_valid && !hush_u && ({u_eval.eligible, u_eval.deep}
                                             != {sent_elig_q[u2_voq], sent_deep_q[u2_voq]});
  assign o_changed = o2_valid && !hush_o && ({o_eval.eligible, o_eval.deep}
                                             != {sent_elig_q[o2_voq], sent_deep_q[o2_voq]});
  assign send_u = u_changed;
  assign send_o = o_changed && !send_u;
  assign u_need = u2_valid && u_eval.need;

  logic unused_bits;
  assign unused_bits = ^{cfg_i.hold, grant_msg_i.mtype, grant_body.reserved, u_eval.dem_nz};
  assign o_need = o2_valid && (o2_op == OpGrant || o2_op == OpFlush) && (o_eval.need || o2_force);

  // HOLD-OFF QUEUE
  logic hold_push;
  logic hold_in_ready;
  holdoff_t hold_in;
  logic hold_out_valid;
  holdoff_t hold_out;
  logic hold_pop;
  logic [TimeW-1:0] hold_wait;
  logic [$clog2(HoldoffDepth):0] unused_hold_count;

  assign hold_wait = now_q - hold_out.due;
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
  logic [VoqW-1:0] refresh_base;
  logic [NumClasses-1:0] refresh_mask;

  assign dest_count = (glb_i.adapter_count == '0 || glb_i.adapter_count > 9'(NumAdapters))
                    ? (AdapterW + 1)'(NumAdapters) : (AdapterW + 1)'(glb_i.adapter_count);
  assign refresh_step = glb_i.enable && (cfg_i.refresh != '0)
                      && (refresh_cnt_q >= cfg_i.refresh - 16'd1);
  assign refresh_base = {refresh_ptr_q, ClassW'(0)};
  assign refresh_mask = refresh_q[refresh_base+:NumClasses];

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
  logic pend_valid_d;
  logic [AdapterW-1:0] pend_dest_d;
  logic pend_urgent_d;

  always_comb begin
    credit_valid_d = credit_valid_q;
    mirror_valid_d = mirror_valid_q;
    sent_elig_d = sent_elig_q;
    sent_deep_d = sent_deep_q;
    dirty_d = dirty_q;
    idle_d = idle_q;
    rpt_voq_d = rpt_voq_q;
    refresh_d = refresh_q;
    held_d = held_q;
    flush_d = flush_q;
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
      rpt_voq_d[rd_base+:NumClasses] = '0;
      dest_urg_d[rpt_rd_dest_i] = 1'b0;
      dest_norm_d[rpt_rd_dest_i] = 1'b0;
      rd_active_d = (rd_mask_new != '0);
      rd_mask_d = rd_mask_new;
    end else if (o0_op == OpReport) begin
      rd_mask_d[rd_cls] = 1'b0;
      rd_active_d = !rd_last;
    end

    if (o0_op == OpDep) flush_d[dep_i.voq] = 1'b0;
    if (o0_op == OpFlush) flush_d[flush_cand_q] = 1'b0;
    if (o0_op == OpEval) dirty_d[eval_cand_q] = 1'b0;
    if (flush_valid) flush_d[flush_voq] = 1'b1;

    if (refresh_step) begin
      refresh_d[refresh_base+:NumClasses] = '0;
      rpt_voq_d[refresh_base+:NumClasses] = rpt_voq_d[refresh_base+:NumClasses] | refresh_mask;
      if (refresh_mask != '0) dest_norm_d[refresh_ptr_q] = 1'b1;
    end

    // Valid flags of written RAM entries
    if (upd_valid) mirror_valid_d[upd.voq] = 1'b1;
    if (o2_valid) credit_valid_d[o2_voq] = 1'b1;

    // Eligibility: update lane changes always go out, credit lane changes wait when they meet
    // one. A departure is covered by the update of its dequeue, taken with it or later.
    if (send_u) begin
      sent_elig_d[u2_voq] = u_eval.eligible;
      sent_deep_d[u2_voq] = u_eval.deep;
      dirty_d[u2_voq] = 1'b0;
    end
    if (send_o) begin
      sent_elig_d[o2_voq] = o_eval.eligible;
      sent_deep_d[o2_voq] = o_eval.deep;
      dirty_d[o2_voq] = 1'b0;
    end else if (o_changed && o2_voq != u2_voq) begin
      dirty_d[o2_voq] = 1'b1;
    end
    if (u2_valid) idle_d[u2_voq] = u_eval.idle;
    if (o2_valid) idle_d[o2_voq] = o_eval.idle;
    // A later refresh carries the new next_seq, so the destination learns of a lost last cell.
    if (o2_valid && (o2_op == OpDep || o2_op == OpFlush)) refresh_d[o2_voq] = 1'b1;
    if (o2_valid && o2_op == OpReport && o_eval.dem_nz) refresh_d[o2_voq] = 1'b1;

    // Report triggers
    if (hold_pop) held_d[hold_out.voq] = 1'b0;
    if (u_need) begin
      rpt_voq_d[u2_voq] = 1'b1;
      refresh_d[u2_voq] = 1'b1;
      if (u_eval.urgent) begin
        dest_urg_d[dest_of(u2_voq)] = 1'b1;
      end else if (u_eval.gap_ok) begin
        dest_norm_d[dest_of(u2_voq)] = 1'b1;
      end else if (!held_d[u2_voq]) begin
        if (hold_in_ready) begin
          hold_push = 1'b1;
          hold_in.voq = u2_voq;
          hold_in.due = u2_cred_final.rep_time + {4'd0, cfg_i.report_gap, 4'd0};
          held_d[u2_voq] = 1'b1;
        end else begin
          dest_norm_d[dest_of(u2_voq)] = 1'b1;
        end
      end
    end
    if (o_need) begin
      rpt_voq_d[o2_voq] = 1'b1;
      refresh_d[o2_voq] = 1'b1;
      if (o_eval.urgent) begin
        dest_urg_d[dest_of(o2_voq)] = 1'b1;
      end else if (o_eval.gap_ok) begin
        dest_norm_d[dest_of(o2_voq)] = 1'b1;
      end else if (!held_d[o2_voq]) begin
        // Only one push per cycle, so a second one is flagged at once.
        if (!hold_push && hold_in_ready) begin
          hold_push = 1'b1;
          hold_in.voq = o2_voq;
          hold_in.due = o2_cred.rep_time + {4'd0, cfg_i.report_gap, 4'd0};
          held_d[o2_voq] = 1'b1;
        end else begin
          dest_norm_d[dest_of(o2_voq)] = 1'b1;
        end
      end
    end
    if (hold_pop && rpt_voq_d[hold_out.voq]) dest_norm_d[dest_of(hold_out.voq)] = 1'b1;
  end

  // OUTPUT REGISTERS
  logic elig_valid_q;
  elig_upd_t elig_q;
  logic rpt_msg_valid_q;
  logic rpt_msg_last_q;
  ctrl_msg_t rpt_msg_q;
  logic pend_valid_q;
  logic [AdapterW-1:0] pend_dest_q;
  logic pend_urgent_q;
  report_body_t rpt_body;

  always_comb begin
    rpt_body = '0;
    rpt_body.backlog = o2_cred.rep_demand;
    rpt_body.grant_cum = o2_seq.applied;
    rpt_body.report_seq = o2_seq.report_seq;
    rpt_body.credit_cum = o2_seq.cum;
    rpt_body.next_seq = o2_seq.seq;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_q <= '0;
      mirror_valid_q <= '0;
      sent_elig_q <= '0;
      sent_deep_q <= '0;
      dirty_q <= '0;
      idle_q <= '0;
      rpt_voq_q <= '0;
      refresh_q <= '0;
      held_q <= '0;
      flush_q <= '0;
      dest_urg_q <= '0;
      dest_norm_q <= '0;
      rd_active_q <= 1'b0;
      rd_dest_q <= '0;
      rd_mask_q <= '0;
      elig_valid_q <= 1'b0;
      elig_q <= '0;
      rpt_msg_valid_q <= 1'b0;
      rpt_msg_last_q <= 1'b0;
      rpt_msg_q <= '0;
      pend_valid_q <= 1'b0;
      pend_dest_q <= '0;
      pend_urgent_q <= 1'b0;
    end else begin
      credit_valid_q <= credit_valid_d;
      mirror_valid_q <= mirror_valid_d;
      sent_elig_q <= sent_elig_d;
      sent_deep_q <= sent_deep_d;
      dirty_q <= dirty_d;
      idle_q <= idle_d;
      rpt_voq_q <= rpt_voq_d;
      refresh_q <= refresh_d;
      held_q <= held_d;
      flush_q <= flush_d;
      dest_urg_q <= dest_urg_d;
      dest_norm_q <= dest_norm_d;
      rd_active_q <= rd_active_d;
      rd_mask_q <= rd_mask_d;
      if (rpt_rd_valid_i) rd_dest_q <= rpt_rd_dest_i;
      elig_valid_q <= send_u || send_o;
      elig_q.voq <= send_u ? u2_voq : o2_voq;
      elig_q.eligible <= send_u ? u_eval.eligible : o_eval.eligible;
      elig_q.deep <= send_u ? u_eval.deep : o_eval.deep;
      // An empty read is answered by one null message that closes the stream.
      if (rpt_rd_valid_i && rd_mask_new == '0) begin
        rpt_msg_valid_q <= 1'b1;
        rpt_msg_last_q <= 1'b1;
        rpt_msg_q <= '0;
      end else begin
        rpt_msg_valid_q <= o2_valid && o2_op == OpReport;
        rpt_msg_last_q <= o2_last;
        rpt_msg_q.mtype <= MsgReport;
        rpt_msg_q.sender <= self_id_i;
        rpt_msg_q.cls <= ClassIdW'(o2_voq[ClassW-1:0]);
        rpt_msg_q.body <= rpt_body;
      end
      pend_valid_q  <= pend_valid_d;
      pend_dest_q   <= pend_dest_d;
      pend_urgent_q <= pend_urgent_d;
    end
  end

  // OUTPUTS
  assign stamp_valid_o = o2_valid && o2_op == OpDep;
  assign stamp_o.seq = o2_stamp_seq;
  assign stamp_o.credit_cum = o2_seq.cum;
  assign elig_valid_o = elig_valid_q;
  assign elig_o = elig_q;
  assign credit_idle_o = idle_q;
  assign rpt_pend_valid_o = pend_valid_q;
  assign rpt_pend_dest_o = pend_dest_q;
  assign rpt_pend_urgent_o = pend_urgent_q;
  assign rpt_msg_valid_o = rpt_msg_valid_q;
  assign rpt_msg_last_o = rpt_msg_last_q;
  assign rpt_msg_o = rpt_msg_q;
  assign grant_stale_o = o2_valid && o2_op == OpGrant && o2_stale;
  assign grant_over_cap_o = o2_valid && o2_op == OpGrant && o2_overcap;

  // ASSERTIONS
  logic o1_report;
  logic o2_report;

  assign o1_report = o1_valid && o1_op == OpReport;
  assign o2_report = o2_valid && o2_op == OpReport;

  // The spray scheduler counts on every VOQ update being on elig_o exactly 3 + DepLag
  // cycles after it arrives, and on no departure meeting a flush hush.
  `CHB_ASSERT(a_upd_reflected, u2_valid && !hush_u |=>
              {sent_elig_q[$past(u2_voq)], sent_deep_q[$past(u2_voq)]} ==
              $past({u_eval.eligible, u_eval.deep}) &&
              (!$past(u_changed) || (elig_valid_o && elig_o.voq == $past(u2_voq))))
  `CHB_ASSERT(a_dep_not_hushed, o2_valid && o2_op == OpDep |-> !hush_o)
  `CHB_ASSERT(a_credit_never_negative,
              o1_valid && o1_op == OpDep |-> cred_fwd.credit >= CreditW'(o1_charge))
  `CHB_ASSERT(a_stamp_latency, dep_valid_i |-> ##StampLatency stamp_valid_o)
  `CHB_ASSERT(a_grant_room, grant_valid_i |-> grant_in_ready)
  `CHB_ASSERT(a_hold_push_room, hold_push |-> hold_in_ready)
  `CHB_ASSERT(a_read_one_at_a_time, rpt_rd_valid_i |-> !rd_active_q && !o1_report && !o2_report)
  `CHB_ASSERT(a_dep_voq_range, dep_valid_i |-> 32'(dep_i.voq) < NumVoqs)
  `CHB_ASSERT(a_dep_charge_range, dep_valid_i |-> dep_i.charge <= 8'(PayloadBytes))
  `CHB_ASSERT(a_report_within_backlog,
              o2_valid && o2_op == OpReport |-> o2_cred.credit <= o2_mir.backlog)
  `CHB_ASSERT_KNOWN(a_dep_valid_known, dep_valid_i)
  `CHB_ASSERT_KNOWN(a_upd_valid_known, voq_upd_valid_i)
  `CHB_ASSERT_KNOWN(a_grant_valid_known, grant_valid_i)
  `CHB_ASSERT_KNOWN(a_rd_valid_known, rpt_rd_valid_i)
  `CHB_ASSERT_KNOWN(a_stamp_known, stamp_valid_o)
  `CHB_ASSERT_KNOWN(a_elig_known, elig_valid_o)
  `CHB_ASSERT_KNOWN(a_msg_known, rpt_msg_valid_o)
  `CHB_COVER(c_grant_applied, o2_valid && o2_op == OpGrant && !o2_stale && !o2_overcap)
  `CHB_COVER(c_credit_returned, o1_valid && o1_op == OpReport && excess)
  `CHB_COVER(c_residual_returned,
             o1_valid && o1_op == OpReport && residual && cred_fwd.credit != '0)
  `CHB_COVER(c_elig_deferred, o_changed && send_u && o2_voq != u2_voq)
  `CHB_COVER(c_elig_hushed, o2_valid && hush_o)
  `CHB_COVER(c_dep_takes_flush, o1_valid && o1_op == OpDep && o1_take)

endmodule
