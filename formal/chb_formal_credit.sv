// Proof harness of the request and credit unit: a departure never exceeds the credit held.
module chb_formal_credit
  import chb_pkg::*;
  import chb_credit_pkg::OpDep;
  import chb_credit_pkg::credit_state_t;
  import chb_credit_pkg::mirror_t;
(
  input logic clk_i,
  input logic rst_ni,
  input glb_cfg_t glb_i,
  input ctrl_cfg_t cfg_i,
  input logic deq_valid_i,  // a scheduler dequeues in this slot
  input logic [VoqW-1:0] deq_voq_i,
  input logic enq_valid_i,  // a cell joins a VOQ in this slot
  input logic [VoqW-1:0] enq_voq_i,
  input logic [7:0] enq_charge_i,
  input logic flush_valid_i,  // the VOQ manager chooses a flush in this slot
  input logic [VoqW-1:0] flush_voq_i,
  input logic grant_valid_i,
  input ctrl_msg_t grant_msg_i,
  input logic rpt_rd_valid_i,
  input logic [AdapterW-1:0] rpt_rd_dest_i,
  input logic [1:0][VoqW-1:0] flows_i,  // the VOQs that carry traffic, held after reset
  output logic deq_allowed_o,  // for a testbench: the choices legal now
  output logic enq_allowed_o,
  output logic flush_allowed_o,
  output logic grant_allowed_o,
  output logic rd_allowed_o
);

  localparam int unsigned NumFlows = NumVoqs;
  localparam int unsigned CellsW = IcellW + 1;
  localparam int unsigned MaxCells = 15;
  localparam int unsigned MaxCharge = PayloadBytes;
  localparam int unsigned FlushSteps = 8;  // flush choice to its notice

  // SLOT TIMING
  // Slots start in the cycle the scheduler dequeues, as in the VOQ manager.
  logic phase_q;
  logic slot_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) phase_q <= 1'b0;
    else phase_q <= !phase_q;
  end

  assign slot_start = !phase_q;

  // The VOQ manager takes no cell and sends no update during its init walk. The unit does
  // not need the wait, so the proof lets traffic start at once.
  logic init_done;

`ifdef FORMAL
  assign init_done = 1'b1;
`else
  logic [VoqW:0] init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) init_q <= '0;
    else if (!init_done) init_q <= init_q + 1'b1;
  end

  assign init_done = init_q > (VoqW + 1)'(NumVoqs);
`endif

  // VOQ MODEL
  // Cells, bytes and head charge per VOQ, and the charge of every queued cell of the two
  // traffic VOQs in queue order. The unit issues tokens against the cells it has seen, so
  // a cell keeps its charge from enqueue to departure.
  logic [NumFlows-1:0][CellsW-1:0] cells_q;
  logic [NumFlows-1:0][23:0] backlog_q;
  logic [NumFlows-1:0][7:0] head_q;
  logic [1:0][MaxCells-1:0][7:0] charges_q;

  logic deq_valid;
  logic [VoqW-1:0] deq_voq;

  // Flush in progress: dequeues of its VOQ get no answer until the notice, and the
  // splice slot takes no enqueue.
  logic flush_busy_q;
  logic [VoqW-1:0] flush_voq_q;
  logic [3:0] flush_step_q;
  logic fenced;
  logic splice_slot;
  logic splice;
  logic notice;

  assign fenced = flush_busy_q && deq_voq == flush_voq_q && flush_step_q >= 4'd2;
  assign splice_slot = flush_busy_q && flush_step_q == 4'd6;
  assign splice = flush_busy_q && flush_step_q == 4'd7;
  assign notice = flush_busy_q && flush_step_q == 4'(FlushSteps);

  // Stage 1 of a slot: the dequeue and the enqueue change the VOQ.
  logic s1_deq_q;
  logic [VoqW-1:0] s1_deq_voq_q;
  logic s1_enq_q;
  logic [VoqW-1:0] s1_enq_voq_q;
  logic [7:0] s1_enq_charge_q;
  logic deq_ok;
  logic [CellsW-1:0] left;
  logic deq_lane;
  logic enq_lane;

  assign deq_ok = !slot_start && s1_deq_q && cells_q[s1_deq_voq_q] != '0;
  assign left = cells_q[s1_deq_voq_q] - 1'b1;
  assign deq_lane = s1_deq_voq_q != flows_i[0];
  assign enq_lane = s1_enq_voq_q != flows_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_deq_q <= 1'b0;
      s1_deq_voq_q <= '0;
      s1_enq_q <= 1'b0;
      s1_enq_voq_q <= '0;
      s1_enq_charge_q <= '0;
    end else begin
      s1_deq_q <= slot_start && deq_valid && !fenced;
      s1_deq_voq_q <= deq_voq;
      s1_enq_q <= slot_start && enq_valid_i;
      s1_enq_voq_q <= enq_voq_i;
      s1_enq_charge_q <= enq_charge_i;
    end
  end

  logic [NumFlows-1:0][CellsW-1:0] cells_d;
  logic [NumFlows-1:0][23:0] backlog_d;
  logic [NumFlows-1:0][7:0] head_d;
  logic [1:0][MaxCells-1:0][7:0] charges_d;

  always_comb begin
    cells_d = cells_q;
    backlog_d = backlog_q;
    head_d = head_q;
    charges_d = charges_q;
    if (deq_ok) begin
      cells_d[s1_deq_voq_q] = left;
      backlog_d[s1_deq_voq_q] = backlog_q[s1_deq_voq_q] - 24'(head_q[s1_deq_voq_q]);
      head_d[s1_deq_voq_q] = (left == '0) ? '0 : charges_q[deq_lane][1];
      for (int k = 0; k < MaxCells - 1; k++) charges_d[deq_lane][k] = charges_q[deq_lane][k+1];
    end
    if (!slot_start && s1_enq_q) begin
      if (cells_d[s1_enq_voq_q] == '0) head_d[s1_enq_voq_q] = s1_enq_charge_q;
      charges_d[enq_lane][cells_d[s1_enq_voq_q]] = s1_enq_charge_q;
      cells_d[s1_enq_voq_q] = cells_d[s1_enq_voq_q] + 1'b1;
      backlog_d[s1_enq_voq_q] = backlog_d[s1_enq_voq_q] + 24'(s1_enq_charge_q);
    end
    if (splice) begin
      cells_d[flush_voq_q] = '0;
      backlog_d[flush_voq_q] = '0;
      head_d[flush_voq_q] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_q <= '0;
      backlog_q <= '0;
      head_q <= '0;
      charges_q <= '0;
    end else begin
      cells_q <= cells_d;
      backlog_q <= backlog_d;
      head_q <= head_d;
      charges_q <= charges_d;
    end
  end

  // Updates: an enqueue alone reports in the next slot's first cycle, a dequeue (with an
  // enqueue of its own VOQ in the same slot) one cycle later, a flush with its notice.
  logic enq_upd_q;
  logic [VoqW-1:0] enq_upd_voq_q;
  logic [1:0] deq_upd_q;
  logic [1:0][VoqW-1:0] deq_upd_voq_q;
  logic [1:0][7:0] deq_charge_q;
  logic voq_upd_valid;
  voq_upd_t voq_upd;
  logic [VoqW-1:0] upd_voq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_upd_q <= 1'b0;
      enq_upd_voq_q <= '0;
      deq_upd_q <= '0;
      deq_upd_voq_q <= '0;
      deq_charge_q <= '0;
    end else begin
      enq_upd_q <= !slot_start && s1_enq_q && !(deq_ok && s1_deq_voq_q == s1_enq_voq_q);
      enq_upd_voq_q <= s1_enq_voq_q;
      deq_upd_q <= {deq_upd_q[0], deq_ok};
      deq_upd_voq_q <= {deq_upd_voq_q[0], s1_deq_voq_q};
      deq_charge_q <= {deq_charge_q[0], head_q[s1_deq_voq_q]};
    end
  end

  always_comb begin
    voq_upd_valid = notice || enq_upd_q || deq_upd_q[1];
    upd_voq = notice ? flush_voq_q : deq_upd_q[1] ? deq_upd_voq_q[1] : enq_upd_voq_q;
    voq_upd.voq = upd_voq;
    voq_upd.cells = cells_q[upd_voq];
    voq_upd.backlog = backlog_q[upd_voq];
    voq_upd.head_charge = head_q[upd_voq];
  end

  // Answers to the scheduler, DeqLatency cycles after each dequeue that found a cell
  logic [DeqLatency:4] rsp_valid_q;
  logic [DeqLatency:4][VoqW-1:0] rsp_voq_q;
  logic [DeqLatency:4][7:0] rsp_charge_q;
  icell_t deq_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_voq_q <= '0;
      rsp_charge_q <= '0;
    end else begin
      rsp_valid_q <= {rsp_valid_q[DeqLatency-1:4], deq_upd_q[1]};
      rsp_voq_q <= {rsp_voq_q[DeqLatency-1:4], deq_upd_voq_q[1]};
      rsp_charge_q <= {rsp_charge_q[DeqLatency-1:4], deq_charge_q[1]};
    end
  end

  always_comb begin
    deq_rsp = '0;
    deq_rsp.voq = rsp_voq_q[DeqLatency];
    deq_rsp.meta.charge = rsp_charge_q[DeqLatency];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_busy_q <= 1'b0;
      flush_voq_q <= '0;
      flush_step_q <= '0;
    end else if (flush_busy_q) begin
      flush_step_q <= flush_step_q + 1'b1;
      if (notice) flush_busy_q <= 1'b0;
    end else if (slot_start && flush_valid_i) begin
      flush_busy_q <= 1'b1;
      flush_voq_q <= flush_voq_i;
      flush_step_q <= 4'd1;
    end
  end

  // Traffic, flushes and grants use two VOQs. Every VOQ has its own state and the two
  // meet in every shared pipeline, so two cover the cases of one, of one destination and
  // of two destinations.
  logic [VoqW-1:0] grant_voq;

  assign grant_voq = {grant_msg_i.sender[AdapterW-1:0], grant_msg_i.cls[ClassW-1:0]};
  assign enq_allowed_o = init_done && slot_start && !splice_slot && cells_q[enq_voq_i] < CellsW'(MaxCells) &&
      enq_charge_i <= 8'(MaxCharge) && (enq_voq_i == flows_i[0] || enq_voq_i == flows_i[1]);
  assign flush_allowed_o = init_done && slot_start && !flush_busy_q &&
      (flush_voq_i == flows_i[0] || flush_voq_i == flows_i[1]);

  // UNITS
  logic dep_valid;
  departure_t dep;
  logic stamp_valid;
  stamp_t stamp;
  logic elig_valid;
  elig_upd_t elig;
  logic [NumVoqs-1:0] credit_idle;
  logic rpt_pend_valid;
  logic [AdapterW-1:0] rpt_pend_dest;
  logic rpt_pend_urgent;
  logic rpt_msg_valid;
  logic rpt_msg_last;
  ctrl_msg_t rpt_msg;
  logic grant_stale;
  logic grant_over_cap;

  // Built as the top level builds it
  chb_req_credit #(
    .DepLag(2)
  ) u_credit (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .glb_i            (glb_i),
    .cfg_i            (cfg_i),
    .self_id_i        (8'd1),
    .voq_upd_valid_i  (voq_upd_valid),
    .voq_upd_i        (voq_upd),
    .flush_valid_i    (notice),
    .flush_voq_i      (flush_voq_q),
    .dep_valid_i      (dep_valid),
    .dep_i            (dep),
    .stamp_valid_o    (stamp_valid),
    .stamp_o          (stamp),
    .elig_valid_o     (elig_valid),
    .elig_o           (elig),
    .credit_idle_o    (credit_idle),
    .grant_valid_i    (grant_valid_i),
    .grant_msg_i      (grant_msg_i),
    .rpt_pend_valid_o (rpt_pend_valid),
    .rpt_pend_dest_o  (rpt_pend_dest),
    .rpt_pend_urgent_o(rpt_pend_urgent),
    .rpt_rd_valid_i   (rpt_rd_valid_i),
    .rpt_rd_dest_i    (rpt_rd_dest_i),
    .rpt_msg_valid_o  (rpt_msg_valid),
    .rpt_msg_last_o   (rpt_msg_last),
    .rpt_msg_o        (rpt_msg),
    .grant_stale_o    (grant_stale),
    .rsy_op_valid_i   (1'b0),
    .rsy_op_ready_o   (),
    .rsy_op_i         ('0),
    .rsy_res_valid_o  (),
    .rsy_res_o        (),
    .grant_over_cap_o (grant_over_cap)
  );

  // SCHEDULER MODEL
  // Any scheduler that keeps the unit's token rule: one dequeue a slot, each against a
  // token, and its tokens dropped at the flush notice. The departure is the answer of the
  // VOQ manager, as the spray scheduler passes it on. So the proof holds for every order
  // and timing of decisions the spray scheduler may take.
  logic [NumVoqs-1:0][DeqTokenW-1:0] tokens_q;

  assign deq_valid = deq_valid_i;
  assign deq_voq = deq_voq_i;
  assign deq_allowed_o = slot_start && tokens_q[deq_voq_i] != '0;
  assign dep_valid = rsp_valid_q[DeqLatency];
  assign dep.voq = deq_rsp.voq;
  assign dep.charge = deq_rsp.meta.charge;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tokens_q <= '0;
    else begin
      for (int v = 0; v < NumVoqs; v++) begin
        logic [DeqTokenW-1:0] count;
        count = tokens_q[v];
        if (elig_valid && elig.voq == VoqW'(v)) count = count + DeqTokenW'(elig.tokens);
        if (deq_valid_i && deq_voq_i == VoqW'(v)) count = count - 1'b1;
        if (notice && flush_voq_q == VoqW'(v)) count = '0;
        tokens_q[v] <= count;
      end
    end
  end

  // CONTROL-CELL ENGINE MODEL
  // One report read at a time, from the read until its last message, and no grants in
  // adjacent cycles.
  logic read_open_q;
  logic grant_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= 1'b0;
      grant_prev_q <= 1'b0;
    end else begin
      if (rpt_rd_valid_i) read_open_q <= 1'b1;
      else if (rpt_msg_valid && rpt_msg_last) read_open_q <= 1'b0;
      grant_prev_q <= grant_valid_i;
    end
  end

  // Grants come in order, each one to three steps past the last one sent for its VOQ. Lost,
  // repeated and stale grants change no credit, so they are left out.
  logic [1:0][15:0] grant_cum_q;
  logic grant_flow;
  grant_body_t grant_body;
  logic [15:0] grant_step;

  assign grant_flow = grant_voq == flows_i[1];
  assign grant_body = grant_body_t'(grant_msg_i.body);
  assign grant_step = grant_body.grant_cum - grant_cum_q[grant_flow];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) grant_cum_q <= '0;
    else if (grant_valid_i) grant_cum_q[grant_flow] <= grant_body.grant_cum;
  end

  assign rd_allowed_o = !read_open_q;
  assign grant_allowed_o = !grant_prev_q && (grant_voq == flows_i[0] || grant_voq == flows_i[1]) &&
      grant_msg_i.mtype == MsgGrant && grant_step != '0 && grant_step <= 16'd3 &&
      !grant_body.sync && grant_body.reserved == '0;

  // PROOF INVARIANTS
  // Per VOQ, the cells the unit may still charge form one list: the departures in flight,
  // oldest first (lane stage 1, the answer stages, the update stages), then the queued
  // cells. Every snapshot of the VOQ (the lane's mirror and the updates held by the lag) is
  // a prefix of that list without the departures that have overtaken it.
  localparam int unsigned Stages = 5;  // in-flight stages 2 to 6, by cycles since the dequeue
  localparam int unsigned ListW = 8;
  localparam int unsigned SumW = 16;

  typedef struct packed {
    logic [ListW-1:0] len;
    logic [SumW-1:0] sum;
    logic [7:0] first;
  } list_t;

  // Length, first charge and sum of the first n charges of a list
  function automatic list_t list_of(input logic [Stages-1:0] mask,
                                    input logic [Stages-1:0][7:0] fly,
                                    input logic [MaxCells-1:0][7:0] queue,
                                    input logic [CellsW-1:0] queued, input logic [ListW-1:0] n);
    list_t r;
    r = '0;
    for (int a = Stages - 1; a >= 0; a--) begin
      if (mask[a]) begin
        if (r.len == '0) r.first = fly[a];
        if (r.len < n) r.sum = r.sum + SumW'(fly[a]);
        r.len = r.len + 1'b1;
      end
    end
    for (int k = 0; k < MaxCells; k++) begin
      if (CellsW'(k) < queued) begin
        if (r.len == '0) r.first = queue[k];
        if (r.len < n) r.sum = r.sum + SumW'(queue[k]);
        r.len = r.len + 1'b1;
      end
    end
    return r;
  endfunction

  // In-flight departures: stage a - 2 of these arrays is a cycles past its dequeue
  logic [Stages-1:0] fly_valid;
  logic [Stages-1:0][VoqW-1:0] fly_voq;
  logic [Stages-1:0][7:0] fly_charge;
  logic s1_deq;

  assign fly_valid = {u_credit.u_lane.o1_valid && u_credit.u_lane.o1_op == OpDep,
                      rsp_valid_q[5], rsp_valid_q[4], deq_upd_q[1], deq_upd_q[0]};
  assign fly_voq = {u_credit.u_lane.o1_voq, rsp_voq_q[5], rsp_voq_q[4], deq_upd_voq_q[1],
                    deq_upd_voq_q[0]};
  assign fly_charge = {u_credit.u_lane.o1_charge, rsp_charge_q[5], rsp_charge_q[4],
                       deq_charge_q[1], deq_charge_q[0]};
  assign s1_deq = s1_deq_q && !slot_start;

  // Lane state of every VOQ as stage 1 would read it now, and its snapshots
  credit_state_t [NumVoqs-1:0] lane_cred;
  logic [NumVoqs-1:0][DeqTokenW-1:0] lane_tokens;
  mirror_t [NumVoqs-1:0] lane_mirror;
  logic [1:0] lag_valid;
  voq_upd_t [1:0] lag_upd;
  logic [1:0] lag_flush;
  logic issue_valid;
  logic [1:0] issue_count;

  always_comb begin
    for (int v = 0; v < NumVoqs; v++) begin
      if (u_credit.u_lane.o2_valid && u_credit.u_lane.o2_voq == VoqW'(v))
        lane_cred[v] = u_credit.u_lane.o2_cred_w;
      else if (u_credit.u_lane.credit_valid_q[v])
        lane_cred[v] = credit_state_t'(u_credit.u_lane.u_credit_a_ram.g_flops.mem_q[v]);
      else lane_cred[v] = '0;
      lane_tokens[v] = lane_cred[v].tokens;
      if (u_credit.u_lane.void_q[v] && !(u_credit.u_lane.o2_valid &&
          u_credit.u_lane.o2_voq == VoqW'(v) && u_credit.u_lane.o2_void))
        lane_tokens[v] = '0;
      lane_mirror[v] = u_credit.u_lane.mirror_valid_q[v] ?
          mirror_t'(u_credit.u_lane.u_mirror_ram.g_flops.mem_q[v]) : '0;
    end
    for (int j = 0; j < 2; j++) begin
      lag_valid[j] = u_credit.g_lag.upd_valid_q[j];
      lag_upd[j] = u_credit.g_lag.upd_q[j];
      lag_flush[j] = u_credit.g_lag.flush_valid_q[j] &&
          u_credit.g_lag.flush_voq_q[j] == u_credit.g_lag.upd_q[j].voq;
    end
  end

  assign issue_valid = u_credit.u_lane.tok_valid_o;
  assign issue_count = u_credit.u_lane.tok_count_o;

  // Tokens held by the scheduler or spent on dequeues the lane has not applied
  logic [NumVoqs-1:0][4:0] sched_tokens;
  logic [NumVoqs-1:0] void_pending;
  logic [NumVoqs-1:0] flow_voq;
  logic [NumVoqs-1:0] inv_idle;

  always_comb begin
    for (int v = 0; v < NumVoqs; v++) begin
      sched_tokens[v] = 5'(tokens_q[v]) + 5'(s1_deq && s1_deq_voq_q == VoqW'(v));
      if (elig_valid && elig.voq == VoqW'(v)) sched_tokens[v] += 5'(elig.tokens);
      if (issue_valid && u_credit.u_lane.o2_voq == VoqW'(v)) sched_tokens[v] += 5'(issue_count);
      for (int a = 0; a < Stages; a++) begin
        if (fly_valid[a] && fly_voq[a] == VoqW'(v)) sched_tokens[v] += 5'd1;
      end
      void_pending[v] = (u_credit.g_lag.flush_valid_q[0] && u_credit.g_lag.flush_voq_q[0] == VoqW'(v))
          || (u_credit.g_lag.flush_valid_q[1] && u_credit.g_lag.flush_voq_q[1] == VoqW'(v));
      flow_voq[v] = flows_i[0] == VoqW'(v) || flows_i[1] == VoqW'(v);
      // A VOQ without traffic holds nothing anywhere
      inv_idle[v] = flow_voq[v] || (sched_tokens[v] == '0 && lane_tokens[v] == '0 &&
          lane_mirror[v].cells == '0 && cells_q[v] == '0 && backlog_q[v] == '0 && head_q[v] == '0 &&
          !(lag_valid[0] && lag_upd[0].voq == VoqW'(v)) && !(lag_valid[1] && lag_upd[1].voq == VoqW'(v)) &&
          !(s1_enq_q && s1_enq_voq_q == VoqW'(v)) && !(enq_upd_q && enq_upd_voq_q == VoqW'(v)));
    end
  end

  // Per traffic VOQ
  logic [1:0] inv_queue;
  logic [1:0] inv_tokens;
  logic [1:0] inv_credit;
  logic [1:0] inv_mirror_tokens;
  logic [1:0] inv_chain;
  logic [1:0] inv_prefix;
  logic [1:0] inv_void;
  logic [1:0] inv_flush_age;

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      logic [VoqW-1:0] v;
      logic lane;
      logic [Stages-1:0] mine;
      logic [SumW-1:0] sum;
      logic notice_now;
      logic [1:0] lag_mine;
      logic [1:0] stale;
      logic stale_mirror;
      list_t all;
      list_t base_mirror;
      list_t base_lag1;
      list_t base_lag0;
      logic [ListW-1:0] w_mirror;
      logic [ListW-1:0] w_lag1;
      logic [ListW-1:0] w_lag0;
      logic [ListW-1:0] w_last;

      v = flows_i[j];
      lane = v != flows_i[0];
      for (int a = 0; a < Stages; a++) mine[a] = fly_valid[a] && fly_voq[a] == v;

      // queue shadow
      sum = '0;
      inv_queue[j] = cells_q[v] <= CellsW'(MaxCells) && head_q[v] == ((cells_q[v] != '0) ?
          charges_q[lane][0] : 8'd0);
      for (int k = 0; k < MaxCells; k++) begin
        if (CellsW'(k) < cells_q[v]) begin
          sum = sum + SumW'(charges_q[lane][k]);
          if (charges_q[lane][k] > 8'(MaxCharge)) inv_queue[j] = 1'b0;
        end
      end
      if (backlog_q[v] != 24'(sum)) inv_queue[j] = 1'b0;
      if (s1_enq_q && s1_enq_voq_q == v && (s1_enq_charge_q > 8'(MaxCharge) ||
          cells_q[v] >= CellsW'(MaxCells)))
        inv_queue[j] = 1'b0;
      for (int a = 0; a < Stages; a++) begin
        if (mine[a] && fly_charge[a] > 8'(MaxCharge)) inv_queue[j] = 1'b0;
      end

      // lists from stage 6, 5, 4 and 3 on
      all = list_of(mine, fly_charge, charges_q[lane], cells_q[v], ListW'(lane_tokens[v]));
      base_mirror = list_of(mine & 5'b01111, fly_charge, charges_q[lane], cells_q[v],
                            ListW'(lane_mirror[v].cells));
      base_lag1 = list_of(mine & 5'b00111, fly_charge, charges_q[lane], cells_q[v],
                          ListW'(lag_upd[1].cells));
      base_lag0 = list_of(mine & 5'b00011, fly_charge, charges_q[lane], cells_q[v],
                          ListW'(lag_upd[0].cells));

      inv_tokens[j] = sched_tokens[v] <= 5'(lane_tokens[v]);
      inv_credit[j] = void_pending[v] || lane_cred[v].credit >= 24'(all.sum);

      // A snapshot older than a flush of its VOQ still shows the cells the flush removed.
      notice_now = notice && flush_voq_q == v;
      for (int k = 0; k < 2; k++) lag_mine[k] = lag_valid[k] && lag_upd[k].voq == v;
      stale[0] = notice_now;
      stale[1] = notice_now || (lag_mine[0] && lag_flush[0]);
      stale_mirror = stale[1] || (lag_mine[1] && lag_flush[1]);

      // Cells a snapshot accounts for, counting the departures that overtook it
      w_mirror = ListW'(lane_mirror[v].cells) + all.len - base_mirror.len;
      w_lag1 = ListW'(lag_upd[1].cells) + all.len - base_lag1.len;
      w_lag0 = ListW'(lag_upd[0].cells) + all.len - base_lag0.len;
      // Tokens of an early evaluation in stage 2 stand on the update the lane takes now.
      inv_mirror_tokens[j] = ListW'(lane_tokens[v]) <= ((u_credit.u_lane.o2_valid &&
          u_credit.u_lane.o2_ahead && u_credit.u_lane.o2_voq == v) ? w_lag1 : w_mirror);

      inv_chain[j] = 1'b1;
      w_last = w_mirror;
      if (lag_mine[1]) begin
        if (!lag_flush[1] && w_last > w_lag1) inv_chain[j] = 1'b0;
        w_last = w_lag1;
      end
      if (lag_mine[0]) begin
        if (!lag_flush[0] && w_last > w_lag0) inv_chain[j] = 1'b0;
      end

      inv_prefix[j] = 1'b1;
      if (!stale_mirror && (ListW'(lane_mirror[v].cells) > base_mirror.len ||
          lane_mirror[v].backlog != 24'(base_mirror.sum) ||
          (lane_mirror[v].cells != '0 && lane_mirror[v].head != base_mirror.first)))
        inv_prefix[j] = 1'b0;
      if (lag_mine[1] && !stale[1] && (ListW'(lag_upd[1].cells) > base_lag1.len ||
          lag_upd[1].backlog != 24'(base_lag1.sum) ||
          (lag_upd[1].cells != '0 && lag_upd[1].head_charge != base_lag1.first)))
        inv_prefix[j] = 1'b0;
      if (lag_mine[0] && !stale[0] && (ListW'(lag_upd[0].cells) > base_lag0.len ||
          lag_upd[0].backlog != 24'(base_lag0.sum) ||
          (lag_upd[0].cells != '0 && lag_upd[0].head_charge != base_lag0.first)))
        inv_prefix[j] = 1'b0;

      inv_void[j] = !void_pending[v] || sched_tokens[v] == '0;

      // Dequeues of a VOQ being flushed stop from its second slot on.
      inv_flush_age[j] = 1'b1;
      if (flush_busy_q && flush_voq_q == v) begin
        if (s1_deq && s1_deq_voq_q == v && flush_step_q > 4'd1) inv_flush_age[j] = 1'b0;
        for (int a = 0; a < Stages; a++) begin
          if (mine[a] && flush_step_q > 4'(a + 2)) inv_flush_age[j] = 1'b0;
        end
      end
    end
  end

  logic inv_flush_step;

  assign inv_flush_step = !flush_busy_q || (flush_step_q != '0 && flush_step_q <= 4'(FlushSteps)
      && phase_q == flush_step_q[0] && flow_voq[flush_voq_q]
      && !(flush_step_q == 4'd7 && s1_enq_q && s1_enq_voq_q == flush_voq_q)
      && !(flush_step_q == 4'(FlushSteps) && (cells_q[flush_voq_q] != '0 ||
           backlog_q[flush_voq_q] != '0 || head_q[flush_voq_q] != '0)));

  // Pipeline facts the induction needs: stage 1 reads the state above, the stages keep
  // their slot phase, a departure travels beside its own update, an enqueue of a slot with
  // a dequeue of its VOQ is reported with the dequeue, the hush follows the lag, and the
  // update an early evaluation used is the next the lane takes.
  logic inv_forward;
  logic inv_phase;
  logic inv_pairs;

  // An early evaluation of a VOQ without tokens sees the update behind the lane's input,
  // and the op of that VOQ behind it sees the same update at the lane's input.
  mirror_t [1:0] lag_mirror;
  mirror_t fwd_mirror;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      lag_mirror[k].cells = lag_upd[k].cells;
      lag_mirror[k].backlog = lag_upd[k].backlog;
      lag_mirror[k].head = lag_upd[k].head_charge;
    end
    fwd_mirror = lane_mirror[u_credit.u_lane.o1_voq];
    if (u_credit.u_lane.o1_early && u_credit.u_lane.o1_op == 3'd5 && lag_valid[0] &&
        !u_credit.g_lag.flush_valid_q[0] && lag_upd[0].voq == u_credit.u_lane.o1_voq &&
        lane_tokens[u_credit.u_lane.o1_voq] == '0)
      fwd_mirror = lag_mirror[0];
    else if (u_credit.u_lane.o2_valid && u_credit.u_lane.o2_ahead &&
             u_credit.u_lane.o2_voq == u_credit.u_lane.o1_voq && lag_valid[1] &&
             lag_upd[1].voq == u_credit.u_lane.o1_voq)
      fwd_mirror = lag_mirror[1];
  end

  assign inv_forward = !u_credit.u_lane.o1_valid || (
      u_credit.u_lane.cred_fwd.credit == lane_cred[u_credit.u_lane.o1_voq].credit &&
      u_credit.u_lane.cred_fwd.tokens == lane_tokens[u_credit.u_lane.o1_voq] &&
      u_credit.u_lane.mir_fwd == fwd_mirror);

  assign inv_phase = !(s1_deq_q && slot_start) && !(s1_enq_q && slot_start) &&
      !(deq_upd_q[0] && !slot_start) && !(deq_upd_q[1] && slot_start) &&
      !(rsp_valid_q[4] && !slot_start) && !(rsp_valid_q[5] && slot_start) &&
      !(fly_valid[4] && !slot_start) && !(enq_upd_q && !slot_start);

  always_comb begin
    inv_pairs = 1'b1;
    if (rsp_valid_q[4] && !(lag_valid[0] && lag_upd[0].voq == rsp_voq_q[4] &&
        !u_credit.g_lag.flush_valid_q[0]))
      inv_pairs = 1'b0;
    if (rsp_valid_q[5] && !(lag_valid[1] && lag_upd[1].voq == rsp_voq_q[5] &&
        !u_credit.g_lag.flush_valid_q[1]))
      inv_pairs = 1'b0;
    if (enq_upd_q && deq_upd_q[0] && enq_upd_voq_q == deq_upd_voq_q[0]) inv_pairs = 1'b0;
    if (u_credit.u_lane.o2_valid && u_credit.u_lane.o2_ahead && !(lag_valid[1] &&
        lag_upd[1].voq == u_credit.u_lane.o2_voq && !u_credit.g_lag.flush_valid_q[1] &&
        !dep_valid))
      inv_pairs = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (u_credit.g_lag.flush_valid_q[k] && !(lag_valid[k] &&
          lag_upd[k].voq == u_credit.g_lag.flush_voq_q[k] && lag_upd[k].cells == '0))
        inv_pairs = 1'b0;
      if (u_credit.u_lane.hush_valid_q[k] != u_credit.g_lag.flush_valid_q[k] ||
          (u_credit.g_lag.flush_valid_q[k] &&
           u_credit.u_lane.hush_voq_q[k] != u_credit.g_lag.flush_voq_q[k]))
        inv_pairs = 1'b0;
    end
  end

  // PROPERTIES
  // The credit a departure meets in the unit covers its charge, and a dequeue against a
  // token finds a cell.
  logic credit_covers;
  logic deq_found;

  assign credit_covers = !(u_credit.u_lane.o1_valid && u_credit.u_lane.o1_op == 3'd1) ||
      u_credit.u_lane.cred_fwd.credit >= 24'(u_credit.u_lane.o1_charge);
  assign deq_found = !(!slot_start && s1_deq_q) || deq_ok;

`ifdef FORMAL
  logic first_q = 1'b1;
  glb_cfg_t glb_q;
  ctrl_cfg_t cfg_q;
  logic [1:0][VoqW-1:0] flows_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    glb_q <= glb_i;
    cfg_q <= cfg_i;
    flows_q <= flows_i;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!first_q) begin
      assume (glb_i == glb_q && cfg_i == cfg_q);
      assume (flows_i == flows_q);
    end
    if (rst_ni) begin
      if (deq_valid_i) assume (deq_allowed_o);
      if (enq_valid_i) assume (enq_allowed_o);
      if (flush_valid_i) assume (flush_allowed_o);
      if (grant_valid_i) assume (grant_allowed_o);
      if (rpt_rd_valid_i) assume (rd_allowed_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_credit_covers : assert (credit_covers);
      a_deq_found : assert (deq_found);
      a_idle : assert (&inv_idle);
      a_queue : assert (&inv_queue);
      a_tokens : assert (&inv_tokens);
      a_credit : assert (&inv_credit);
      a_mirror_tokens : assert (&inv_mirror_tokens);
      a_chain : assert (&inv_chain);
      a_prefix : assert (&inv_prefix);
      a_void : assert (&inv_void);
      a_flush_age : assert (&inv_flush_age);
      a_flush_step : assert (inv_flush_step);
      a_forward : assert (inv_forward);
      a_phase : assert (inv_phase);
      a_pairs : assert (inv_pairs);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_report : cover (u_credit.o2_valid && u_credit.o2_op == chb_credit_pkg::OpReport);
      c_flush : cover (notice && cells_q[flush_voq_q] == '0 && credit_idle[flush_voq_q]);
    end
  end
`else
  a_cfg_held : assume property (@(posedge clk_i) disable iff (!rst_ni)
      $stable(glb_i) && $stable(cfg_i) && $stable(flows_i));
  a_deq_legal : assume property (@(posedge clk_i) disable iff (!rst_ni)
      deq_valid_i |-> deq_allowed_o);
  a_enq_legal : assume property (@(posedge clk_i) disable iff (!rst_ni)
      enq_valid_i |-> enq_allowed_o);
  a_flush_legal : assume property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_i |-> flush_allowed_o);
  a_grant_legal : assume property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_i |-> grant_allowed_o);
  a_read_legal : assume property (@(posedge clk_i) disable iff (!rst_ni)
      rpt_rd_valid_i |-> rd_allowed_o);

  a_credit_covers : assert property (@(posedge clk_i) disable iff (!rst_ni)
      dep_valid |-> ##1 u_credit.u_lane.cred_fwd.credit >= 24'(u_credit.u_lane.o1_charge));
  a_deq_found : assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_start && deq_valid && !fenced |=> cells_q[$past(deq_voq)] != '0);

  a_idle : assert property (@(posedge clk_i) disable iff (!rst_ni) &inv_idle);
  a_queue : assert property (@(posedge clk_i) disable iff (!rst_ni) &inv_queue);
  a_tokens : assert property (@(posedge clk_i) disable iff (!rst_ni) &inv_tokens);
  a_credit : assert property (@(posedge clk_i) disable iff (!rst_ni) &inv_credit);
  a_mirror_tokens : assert property (@(posedge clk_i) disable iff (!rst_ni) &inv_mirror_tokens);
  a_chain : assert property (@(posedge clk_i) disable iff (!rst_ni) &inv_chain);
  a_prefix : assert property (@(posedge clk_i) disable iff (!rst_ni) &inv_prefix);
  a_void : assert property (@(posedge clk_i) disable iff (!rst_ni) &inv_void);
  a_flush_age : assert property (@(posedge clk_i) disable iff (!rst_ni) &inv_flush_age);
  a_flush_step : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_flush_step);
  a_forward : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_forward);
  a_phase : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_phase);
  a_pairs : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_pairs);
`endif

endmodule
