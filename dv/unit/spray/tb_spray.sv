// Unit testbench of the spray scheduler with behavioural VOQ, credit and link models.
module tb_spray;
  import chb_pkg::*;

  localparam int MaxCycles = 400000;
  localparam int CellCycles = 16;
  localparam int LinkFifo = 2;
  localparam real ClockGhz = 0.575;

  // DUT PORTS
  logic clk;
  logic rst_ni;
  spray_cfg_t cfg;
  logic [AdapterIdW-1:0] self_id;
  logic voq_upd_valid;
  voq_upd_t voq_upd;
  logic elig_valid;
  elig_upd_t elig;
  logic flush_valid;
  logic [VoqW-1:0] flush_voq;
  logic [NumPlanes-1:0] spray_mask;
  logic [NumAdapters-1:0][NumPlanes-1:0] reach;
  logic [NumPlanes-1:0][NumClasses-1:0] xoff;
  logic deq_valid;
  logic [VoqW-1:0] deq_voq;
  logic deq_rsp_valid;
  icell_t deq_rsp;
  logic dep_valid;
  departure_t dep;
  logic stamp_valid;
  stamp_t stamp;
  logic [NumPlanes-1:0] tx_valid;
  txcell_t tx_cell;
  logic [NumPlanes-1:0] tx_ready;

  // CREDIT UNIT OF THE LOOP TEST
  // With loop_mode set the scheduler takes its eligibility and stamps from the real
  // request and credit unit, and the testbench models only send grants and read reports.
  // Other tests hold the unit in reset.
  bit loop_mode;
  logic unit_rst_n;
  glb_cfg_t glb_cfg;
  ctrl_cfg_t ctrl_cfg;
  logic grant_valid;
  ctrl_msg_t grant_msg;
  logic rpt_rd_valid;
  logic [AdapterW-1:0] rpt_rd_dest;
  logic unit_stamp_valid;
  stamp_t unit_stamp;
  logic unit_elig_valid;
  elig_upd_t unit_elig;
  logic [NumVoqs-1:0] unit_credit_idle;
  logic rpt_pend_valid;
  logic [AdapterW-1:0] rpt_pend_dest;
  logic rpt_pend_urgent;
  logic rpt_msg_valid;
  logic rpt_msg_last;
  ctrl_msg_t rpt_msg;
  logic grant_stale;
  logic grant_over_cap;
  logic spray_elig_valid;
  elig_upd_t spray_elig;
  logic spray_stamp_valid;
  stamp_t spray_stamp;

  assign unit_rst_n = rst_ni && loop_mode;
  assign spray_elig_valid = loop_mode ? unit_elig_valid : elig_valid;
  assign spray_elig = loop_mode ? unit_elig : elig;
  assign spray_stamp_valid = loop_mode ? unit_stamp_valid : stamp_valid;
  assign spray_stamp = loop_mode ? unit_stamp : stamp;

  chb_req_credit #(
      .DepLag(2)
  ) credit_unit (
      .clk_i            (clk),
      .rst_ni           (unit_rst_n),
      .glb_i            (glb_cfg),
      .cfg_i            (ctrl_cfg),
      .self_id_i        (self_id),
      .voq_upd_valid_i  (voq_upd_valid),
      .voq_upd_i        (voq_upd),
      .flush_valid_i    (flush_valid),
      .flush_voq_i      (flush_voq),
      .dep_valid_i      (dep_valid),
      .dep_i            (dep),
      .stamp_valid_o    (unit_stamp_valid),
      .stamp_o          (unit_stamp),
      .elig_valid_o     (unit_elig_valid),
      .elig_o           (unit_elig),
      .credit_idle_o    (unit_credit_idle),
      .grant_valid_i    (grant_valid),
      .grant_msg_i      (grant_msg),
      .rpt_pend_valid_o (rpt_pend_valid),
      .rpt_pend_dest_o  (rpt_pend_dest),
      .rpt_pend_urgent_o(rpt_pend_urgent),
      .rpt_rd_valid_i   (rpt_rd_valid),
      .rpt_rd_dest_i    (rpt_rd_dest),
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

  chb_spray dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .self_id_i      (self_id),
      .voq_upd_valid_i(voq_upd_valid),
      .voq_upd_i      (voq_upd),
      .elig_valid_i   (spray_elig_valid),
      .elig_i         (spray_elig),
      .flush_valid_i  (flush_valid),
      .flush_voq_i    (flush_voq),
      .spray_mask_i   (spray_mask),
      .reach_i        (reach),
      .xoff_i         (xoff),
      .deq_valid_o    (deq_valid),
      .deq_voq_o      (deq_voq),
      .deq_rsp_valid_i(deq_rsp_valid),
      .deq_rsp_i      (deq_rsp),
      .dep_valid_o    (dep_valid),
      .dep_o          (dep),
      .stamp_valid_i  (spray_stamp_valid),
      .stamp_i        (spray_stamp),
      .tx_valid_o     (tx_valid),
      .tx_cell_o      (tx_cell),
      .tx_ready_i     (tx_ready),
      .tx_open_i      ('1),
      .ret_valid_i    ('0),
      .ret_ready_o    (),
      .ret_cell_i     ('0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  longint cyc;
  longint now;  // cycles since reset release
  string  test_name;

  task automatic fail(input string msg);
    $fatal(1, "cycle %0d: %s", now, msg);
  endtask

  function automatic int dest_of(input int v);
    return v / NumClasses;
  endfunction

  function automatic int cls_of(input int v);
    return v % NumClasses;
  endfunction

  // VOQ MODEL
  icell_t vq[NumVoqs][$];
  // Charges as the updates have reported them. Every update carries exactly one operation,
  // as the VOQ manager's do, so a dequeue leaves this list at its update.
  int listed[NumVoqs][$];
  // Updates sent and dequeues taken, per flow, to check that a dequeue relies only on
  // cells announced before its decision.
  typedef struct {
    longint t;
    int cells;
  } ann_t;
  ann_t ann_hist[NumVoqs][$];
  longint deq_hist[NumVoqs][$];
  longint last_flush[NumVoqs];
  bit endless[NumVoqs];  // refilled to keep cells queued
  int fill_depth;
  int depth_of[NumVoqs];  // fill depth of one flow, 0 for the common one
  int fixed_charge;  // 0 for random charges
  typedef enum {
    UpdEnq,
    UpdDeq,
    UpdFlush
  } upd_op_e;
  typedef struct {
    int voq;
    upd_op_e op;
    int charge;
  } upd_t;
  upd_t upd_at[longint];  // scheduled updates by cycle
  longint fence_from[NumVoqs];  // dequeues from this cycle up to the flush get no answer
  longint fence_to[NumVoqs];
  longint flush_at[NumVoqs];
  int next_id;
  int deq_parity;  // parity of the cycles that carry dequeues

  typedef struct {
    longint due;
    bit valid;
    icell_t data;
  } rsp_t;
  rsp_t rsp_q[$];

  // CREDIT MODEL
  longint credit[NumVoqs];
  bit credit_endless[NumVoqs];
  // A token covers the next listed cell and its exact charge. Tokens count against the
  // listed cells until the dequeue update and against credit until the departure.
  int cells_seen[NumVoqs];  // cells in the last update sent
  int tok_listed[NumVoqs];
  int tok_out[NumVoqs];
  longint pend_charge[NumVoqs];  // charges dequeued and not yet departed
  bit touched[NumVoqs];
  int tok_rr;
  int seq[NumVoqs];
  bit gap_owed[NumVoqs];  // a flush since the flow's last departure
  longint cum[NumVoqs];

  typedef struct {
    longint due;
    int voq;
    icell_t data;
    int seq;
    longint cum;
  } push_t;
  push_t push_q[$];

  // LOOP TEST MODELS
  bit loop_reports;  // an engine model reads reports
  int loop_flow;
  int refill_pct;  // chance of a refill in a cycle, 100 for every cycle
  typedef struct {
    longint t;
    int voq;
  } grant_mark_t;
  grant_mark_t grant_wait[$];  // grants offered and not yet applied
  int grants_of[NumVoqs];
  bit grant_asked;  // the loop flow gets a grant in the next loop step
  int charges_of[NumVoqs][$];  // charges of a flow's cells in arrival order
  longint grant_last;
  longint returned;  // credit the unit gave back in reports
  longint n_returns;
  longint n_reports;
  typedef struct {
    longint t;
    longint cum;
  } dep_mark_t;
  dep_mark_t dep_marks[$];  // departures of the loop flow with cumulative charge
  bit read_busy;
  int read_dest;
  int pend_q[$];

  // LINK MODEL
  txcell_t link_fifo[NumPlanes][$];
  longint link_busy_until[NumPlanes];
  int link_since_ctrl[NumPlanes];  // cell slots since the last control cell
  bit ctrl_slots;  // links take up to one control cell in 16 slots
  longint xoff_rise[NumPlanes][NumClasses];  // -1 while low
  longint xoff_worst;
  int last_seq_on_link[NumVoqs][NumPlanes];

  // BALANCE CHECK
  int plane_count[NumVoqs][NumPlanes];
  longint count_from[NumAdapters];  // decisions before this cycle are not counted
  logic [NumPlanes-1:0] live_now[NumAdapters];

  // STATISTICS
  longint n_push;
  longint n_push_flow[NumVoqs];
  longint last_push[NumVoqs];
  longint last_arrival[NumVoqs];
  longint n_push_cls[NumClasses];
  longint n_deq;
  longint n_deq_window;
  longint n_fenced;
  longint n_flush_merged;  // flushes that found a gap still owed
  longint n_seq_gaps;  // numbers skipped between two cells of a flow
  int last_seq_of[NumVoqs];
  longint n_balance_checks;
  int dep_flow;  // flow whose departed cells are counted across flushes
  int dep_count[NumPlanes];

  function automatic void model_reset();
    for (int v = 0; v < NumVoqs; v++) begin
      vq[v].delete();
      listed[v].delete();
      ann_hist[v].delete();
      deq_hist[v].delete();
      last_flush[v] = -1;
      endless[v] = 1'b0;
      depth_of[v] = 0;
      fence_from[v] = -1;
      fence_to[v] = -1;
      flush_at[v] = -1;
      credit[v] = 0;
      credit_endless[v] = 1'b0;
      cells_seen[v] = 0;
      tok_listed[v] = 0;
      tok_out[v] = 0;
      pend_charge[v] = 0;
      touched[v] = 1'b0;
      seq[v] = 0;
      gap_owed[v] = 1'b0;
      cum[v] = 0;
      n_push_flow[v] = 0;
      last_push[v] = -1;
      last_arrival[v] = -1;
      last_seq_of[v] = -1;
      for (int l = 0; l < NumPlanes; l++) begin
        last_seq_on_link[v][l] = -1;
        plane_count[v][l] = 0;
      end
    end
    upd_at.delete();
    rsp_q.delete();
    push_q.delete();
    grant_wait.delete();
    grant_asked = 1'b0;
    for (int v = 0; v < NumVoqs; v++) begin
      grants_of[v] = 0;
      charges_of[v].delete();
    end
    grant_last = 0;
    returned   = 0;
    dep_marks.delete();
    read_busy = 1'b0;
    pend_q.delete();
    for (int l = 0; l < NumPlanes; l++) begin
      link_fifo[l].delete();
      link_busy_until[l] = 0;
      link_since_ctrl[l] = 0;
      for (int c = 0; c < NumClasses; c++) xoff_rise[l][c] = -1;
    end
    for (int d = 0; d < NumAdapters; d++) count_from[d] = 0;
  endfunction

  function automatic icell_t new_cell(input int v);
    icell_t c;
    for (int w = 0; w < PayloadBits / 32; w++) c.payload[32*w+:32] = $urandom;
    c.payload[31:0] = next_id;
    next_id++;
    c.voq = VoqW'(v);
    c.pcrc = $urandom;
    c.meta.fill = 8'(PayloadBytes);
    c.meta.first_offset = 8'($urandom);
    c.meta.cont_bad = 1'($urandom);
    c.meta.charge = fixed_charge != 0 ? 8'(fixed_charge) : 8'($urandom_range(1, PayloadBytes));
    return c;
  endfunction

  // An arrival needs a free update slot one cycle ahead.
  function automatic bit arrive(input int v);
    icell_t c;
    if (upd_at.exists(now + 1)) return 1'b0;
    c = new_cell(v);
    vq[v].push_back(c);
    last_arrival[v] = now;
    charges_of[v].push_back(int'(c.meta.charge));
    upd_at[now+1] = '{voq: v, op: UpdEnq, charge: int'(c.meta.charge)};
    return 1'b1;
  endfunction

  // Cells of the last update sent 3 or more cycles ago and not before the VOQ's last
  // flush, less the dequeues it does not show yet.
  function automatic int known_cells(input int v);
    int k;
    int n;
    k = -1;
    foreach (ann_hist[v][i]) begin
      if (ann_hist[v][i].t <= now - 3 && ann_hist[v][i].t >= last_flush[v]) k = i;
    end
    if (k < 0) return 0;
    n = ann_hist[v][k].cells;
    foreach (deq_hist[v][i]) if (deq_hist[v][i] + 3 > ann_hist[v][k].t) n--;
    while (deq_hist[v].size() > 32) void'(deq_hist[v].pop_front());
    return n;
  endfunction

  // Charges of the loop flow departed before cycle t
  function automatic longint charged_before(input longint t);
    for (int i = dep_marks.size() - 1; i >= 0; i--) begin
      if (dep_marks[i].t < t) return dep_marks[i].cum;
    end
    return 0;
  endfunction

  // Grants are applied in cycles without a departure, reports give credit back.
  task automatic observe_loop();
    if (!dep_valid && grant_wait.size() > 0 && grant_wait[0].t < now) begin
      grant_mark_t g;
      g = grant_wait.pop_front();
      credit[g.voq] += GrantBytes;
    end
    if (grant_valid) begin
      grant_wait.push_back('{t: now,
                           voq: int'(grant_msg.sender) * NumClasses + int'(grant_msg.cls)});
    end
    if (rpt_pend_valid) pend_q.push_back(int'(rpt_pend_dest));
    if (rpt_msg_valid) begin
      if (rpt_msg_last) read_busy = 1'b0;
      if (rpt_msg.mtype == MsgReport && rpt_msg.sender == self_id &&
          read_dest * NumClasses + int'(rpt_msg.cls) == loop_flow) begin
        report_body_t rb;
        longint expect_cum;
        longint back;
        rb = report_body_t'(rpt_msg.body);
        // the report was built three cycles before it leaves
        expect_cum = charged_before(now - 3) + returned;
        back = (longint'(rb.credit_cum) - expect_cum) & 64'hFFFF_FFFF;
        if (back >= 64'h8000_0000)
          fail($sformatf("report credit_cum %0d behind %0d", rb.credit_cum, expect_cum));
        returned += back;
        credit[loop_flow] -= back;
        n_reports++;
        if (back != 0) n_returns++;
        if (credit[loop_flow] < 0)
          fail($sformatf("report returned %0d, credit now %0d", back, credit[loop_flow]));
      end
    end
    while (dep_marks.size() > 16) void'(dep_marks.pop_front());
  endtask

  // OBSERVE ONE CYCLE
  task automatic observe();
    if (loop_mode) observe_loop();

    // link starts
    for (int l = 0; l < NumPlanes; l++) begin
      if (ctrl_slots && now >= link_busy_until[l] && link_fifo[l].size() > 0 &&
          link_since_ctrl[l] >= 15 && $urandom_range(
              1
          ) == 0) begin
        link_busy_until[l] = now + CellCycles;
        link_since_ctrl[l] = 0;
      end
      if (now >= link_busy_until[l] && link_fifo[l].size() > 0) begin
        txcell_t tc;
        tc = link_fifo[l].pop_front();
        link_busy_until[l] = now + CellCycles;
        link_since_ctrl[l]++;
        if (xoff_rise[l][tc.hdr.cls] >= 0) begin
          longint late;
          late = now - xoff_rise[l][tc.hdr.cls];
          if (late > xoff_worst) xoff_worst = late;
          if (late > XoffBound)
            fail($sformatf("link %0d class %0d starts %0d cycles after xoff", l, tc.hdr.cls, late));
        end
      end
    end

    // dequeue
    if (deq_valid) begin
      int   v;
      rsp_t r;
      v = deq_voq;
      deq_parity = now % 2;
      n_deq++;
      n_deq_window++;
      r.due   = now + DeqLatency;
      r.valid = 1'b0;
      if (fence_from[v] >= 0 && now >= fence_from[v] && now <= fence_to[v]) begin
        n_fenced++;
      end else begin
        if (vq[v].size() == 0) fail($sformatf("dequeue of empty voq %0d", v));
        if (known_cells(v) <= 0) begin
          fail($sformatf("dequeue of voq %0d without a cell announced 3 cycles before", v));
        end
        deq_hist[v].push_back(now);
        r.valid = 1'b1;
        r.data  = vq[v].pop_front();
        if (upd_at.exists(now + 3)) fail("model: update slot of a dequeue taken");
        upd_at[now+3] = '{voq: v, op: UpdDeq, charge: 0};
      end
      rsp_q.push_back(r);
    end

    // departure
    if (dep_valid !== deq_rsp_valid) fail("departure does not follow the dequeue answer");
    if (dep_valid) begin
      int v;
      push_t p;
      v = dep.voq;
      if (dep.voq !== deq_rsp.voq || dep.charge !== deq_rsp.meta.charge) fail("departure fields");
      tok_out[v]--;
      pend_charge[v] -= dep.charge;
      if (!credit_endless[v]) begin
        credit[v] -= dep.charge;
        if (credit[v] < 0) fail($sformatf("voq %0d credit overdrawn to %0d", v, credit[v]));
      end
      cum[v] += dep.charge;
      if (loop_mode && v == loop_flow) dep_marks.push_back('{t: now, cum: cum[v]});
      p.due  = now + StampLatency;
      p.voq  = v;
      p.data = deq_rsp;
      p.seq  = seq[v] % (1 << SeqW);
      p.cum  = cum[v] % (64'd1 << 32);
      seq[v]++;
      gap_owed[v] = 1'b0;
      push_q.push_back(p);
      touched[v] = 1'b1;
    end

    // push into a link
    if (tx_valid != '0) begin
      int l;
      push_t p;
      int v;
      l = -1;
      for (int k = 0; k < NumPlanes; k++) if (tx_valid[k]) l = k;
      if ($countones(tx_valid) != 1) fail("push on more than one link");
      if (push_q.size() == 0 || push_q[0].due != now) fail("push without a stamped departure");
      p = push_q.pop_front();
      v = p.voq;
      if (link_fifo[l].size() >= LinkFifo) fail($sformatf("push into full link %0d", l));
      if (tx_cell.hdr.ctype !== CellData || int'(tx_cell.hdr.dest) != dest_of(
              v
          ) || int'(tx_cell.hdr.cls) != cls_of(
              v
          ) || tx_cell.hdr.src !== self_id || int'(tx_cell.hdr.seq) != p.seq || int
              '(tx_cell.hdr.plane) != l || tx_cell.hdr.first_offset !== p.data.meta.first_offset ||
              tx_cell.hdr.fill !== p.data.meta.fill || tx_cell.hdr.cont_bad !==
              p.data.meta.cont_bad || tx_cell.hdr.msg_count !== '0 || tx_cell.hdr.credit_cum !==
              32'(p.cum + (loop_mode ? returned : 0)) || tx_cell.hdr.reserved !== '0) begin
        fail($sformatf("header of voq %0d seq %0d on link %0d: %p", v, p.seq, l, tx_cell.hdr));
      end
      if (tx_cell.payload !== p.data.payload || tx_cell.pcrc !== p.data.pcrc) begin
        fail($sformatf(
             "payload of voq %0d seq %0d is cell %0d, expected %0d",
             v,
             p.seq,
             tx_cell.payload[31:0],
             p.data.payload[31:0]
             ));
      end
      if (last_seq_on_link[v][l] >= 0 &&
          ((p.seq - last_seq_on_link[v][l]) & ((1 << SeqW) - 1)) >= (1 << (SeqW - 1))) begin
        fail($sformatf(
             "voq %0d seq %0d enters link %0d after seq %0d", v, p.seq, l, last_seq_on_link[v][l]));
      end
      last_seq_on_link[v][l] = p.seq;
      if (last_seq_of[v] >= 0 && p.seq != (last_seq_of[v] + 1) % (1 << SeqW)) n_seq_gaps++;
      last_seq_of[v] = p.seq;
      link_fifo[l].push_back(tx_cell);
      n_push++;
      n_push_flow[v]++;
      last_push[v] = now;
      n_push_cls[cls_of(v)]++;
      balance_push(v, l);
      if (v == dep_flow) count_departure(l);
    end

  endtask

  // Counts per plane of the cells dequeued since the flow's live set changed. A push comes
  // 7 cycles after its dequeue.
  task automatic balance_push(input int v, input int l);
    int d;
    int lo;
    int hi;
    d = dest_of(v);
    if (now - 7 < count_from[d]) return;
    if (!live_now[d][l]) fail($sformatf("voq %0d sent on link %0d outside its live set", v, l));
    plane_count[v][l]++;
    lo = 1 << 30;
    hi = 0;
    for (int k = 0; k < NumPlanes; k++) begin
      if (live_now[d][k]) begin
        if (plane_count[v][k] < lo) lo = plane_count[v][k];
        if (plane_count[v][k] > hi) hi = plane_count[v][k];
      end
    end
    n_balance_checks++;
    if (hi - lo > 1) fail($sformatf("voq %0d plane counts differ by %0d", v, hi - lo));
  endtask

  // Tokens the credit model may give a flow now, at most 2 in one message
  function automatic int tokens_due(input int v);
    int n;
    longint held;
    held = pend_charge[v];
    for (int i = 0; i < tok_listed[v] && i < listed[v].size(); i++) held += listed[v][i];
    n = 0;
    while (n < 2 && tok_out[v] + n < DeqTokenMax && tok_listed[v] + n < listed[v].size() &&
           (credit_endless[v] || credit[v] - held >= listed[v][tok_listed[v]+n])) begin
      held += listed[v][tok_listed[v]+n];
      n++;
    end
    return n;
  endfunction

  // DRIVE ONE CYCLE
  task automatic drive_models();
    // dequeue answers
    deq_rsp_valid <= 1'b0;
    if (rsp_q.size() > 0 && rsp_q[0].due == now) begin
      rsp_t r;
      r = rsp_q.pop_front();
      deq_rsp_valid <= r.valid;
      deq_rsp <= r.data;
    end

    // stamps
    stamp_valid <= 1'b0;
    if (push_q.size() > 0) begin
      foreach (push_q[i]) begin
        if (push_q[i].due == now) begin
          stamp_valid <= 1'b1;
          stamp <= '{seq: SeqW'(push_q[i].seq), credit_cum: 32'(push_q[i].cum)};
        end
      end
    end

    // flushes
    flush_valid <= 1'b0;
    for (int v = 0; v < NumVoqs; v++) begin
      if (flush_at[v] == now) begin
        flush_valid <= 1'b1;
        flush_voq   <= VoqW'(v);
        vq[v].delete();
        flush_at[v]   = -1;
        last_flush[v] = now;
        // Back-to-back flushes of a flow, with no cell between, leave a single gap.
        if (!gap_owed[v]) seq[v]++;
        else n_flush_merged++;
        gap_owed[v] = 1'b1;
        // the scheduler drops the flags at a flush
        cells_seen[v] = 0;
        tok_listed[v] = 0;
        tok_out[v] = 0;
        pend_charge[v] = 0;
      end
    end

    // VOQ updates
    voq_upd_valid <= 1'b0;
    if (upd_at.exists(now)) begin
      upd_t u;
      int   v;
      int   bytes;
      u = upd_at[now];
      v = u.voq;
      upd_at.delete(now);
      case (u.op)
        UpdEnq:  listed[v].push_back(u.charge);
        UpdDeq: begin
          pend_charge[v] += listed[v].pop_front();
          tok_listed[v]--;
        end
        default: listed[v].delete();
      endcase
      cells_seen[v] = listed[v].size();
      touched[v] = 1'b1;
      bytes = 0;
      foreach (listed[v][i]) bytes += listed[v][i];
      voq_upd_valid <= 1'b1;
      ann_hist[v].push_back('{t: now, cells: listed[v].size()});
      if (ann_hist[v].size() > 16) void'(ann_hist[v].pop_front());
      voq_upd <= '{
          voq: VoqW'(v),
          cells: (IcellW + 1)'(listed[v].size()),
          backlog: 24'(bytes),
          head_charge: listed[v].size() > 0 ? 8'(listed[v][0]) : 8'd0
      };
    end

    // dequeue tokens, one message a cycle
    elig_valid <= 1'b0;
    begin
      int pick;
      int count;
      pick  = -1;
      count = 0;
      for (int k = 0; k < NumVoqs && pick < 0; k++) begin
        int v;
        v = (tok_rr + k) % NumVoqs;
        if (touched[v]) begin
          count = tokens_due(v);
          if (count == 0) touched[v] = 1'b0;
          else pick = v;
        end
      end
      if (pick >= 0) begin
        elig_valid <= 1'b1;
        elig <= '{voq: VoqW'(pick), tokens: 2'(count)};
        tok_listed[pick] += count;
        tok_out[pick] += count;
        tok_rr = (pick + 1) % NumVoqs;
      end
    end

    // link room
    for (int l = 0; l < NumPlanes; l++) tx_ready[l] <= link_fifo[l].size() < LinkFifo;
  endtask

  // Endless flows keep fill_depth cells queued, one arrival per cycle at most.
  // The flow is drawn evenly from those below their depth. A scan from a random VOQ
  // would favour the flow after the widest gap between endless flows.
  task automatic refill();
    int wanting[$];
    if (refill_pct < 100 && $urandom_range(99) >= refill_pct) return;
    for (int v = 0; v < NumVoqs; v++) begin
      if (endless[v] && flush_at[v] < 0 &&
          vq[v].size() < (depth_of[v] != 0 ? depth_of[v] : fill_depth)) begin
        wanting.push_back(v);
      end
    end
    if (wanting.size() > 0) void'(arrive(wanting[$urandom_range(wanting.size() - 1)]));
  endtask

  task automatic step();
    @(posedge clk);
    cyc++;
    if (cyc > MaxCycles) fail("watchdog: test did not finish");
    observe();
    now++;
    refill();
    drive_models();
  endtask

  // LIVE SET AND XOFF
  // The unit sees the new set from the next cycle and samples it at the end of the first
  // cycle that is not a dequeue cycle, and decisions under it are dequeued from the first
  // dequeue cycle at least 3 cycles after that.
  task automatic set_live(input logic [NumPlanes-1:0] mask,
                          input logic [NumAdapters-1:0][NumPlanes-1:0] r);
    for (int d = 0; d < NumAdapters; d++) begin
      logic [NumPlanes-1:0] nl;
      nl = mask & r[d];
      if (nl != live_now[d]) begin
        count_from[d] = now + 3 + ((now + 3) % 2 != deq_parity);
        for (int c = 0; c < NumClasses; c++) begin
          for (int l = 0; l < NumPlanes; l++) plane_count[d*NumClasses+c][l] = 0;
        end
      end
      live_now[d] = nl;
    end
    spray_mask <= mask;
    reach <= r;
  endtask

  task automatic set_xoff(input int l, input int c, input bit on);
    if (on && xoff_rise[l][c] < 0) xoff_rise[l][c] = now;
    if (!on) xoff_rise[l][c] = -1;
    xoff[l][c] <= on;
  endtask

  task automatic do_reset();
    logic [NumAdapters-1:0][NumPlanes-1:0] all;
    rst_ni <= 1'b0;
    voq_upd_valid <= 1'b0;
    elig_valid <= 1'b0;
    flush_valid <= 1'b0;
    deq_rsp_valid <= 1'b0;
    stamp_valid <= 1'b0;
    grant_valid <= 1'b0;
    rpt_rd_valid <= 1'b0;
    repeat (3) @(posedge clk);
    model_reset();
    now = 0;
    for (int d = 0; d < NumAdapters; d++) begin
      all[d] = '1;
      live_now[d] = '1;
    end
    spray_mask <= '1;
    reach <= all;
    xoff <= '0;
    voq_upd_valid <= 1'b0;
    flush_valid <= 1'b0;
    deq_rsp_valid <= 1'b0;
    stamp_valid <= 1'b0;
    tx_ready <= '1;
    rst_ni <= 1'b1;
    // A token in the first cycle out of reset is taken. A flush alone then drops it again,
    // as nothing was queued. The credit unit of the loop tests sees no such flush.
    if (!loop_mode) begin
      elig_valid <= 1'b1;
      elig <= '{voq: '0, tokens: 2'd1};
    end
    @(posedge clk);
    cyc++;
    if (deq_valid) fail("dequeue in the first cycle out of reset");
    now++;
    elig_valid <= 1'b0;
    if (!loop_mode) begin
      flush_valid <= 1'b1;
      flush_voq   <= '0;
      @(posedge clk);
      cyc++;
      now++;
      if (dut.token_q[0][0] != 1) fail("token in the first cycle out of reset not taken");
      flush_valid <= 1'b0;
      @(posedge clk);
      cyc++;
      now++;
      if (dut.token_q[0][0] != 0) fail("flush did not drop the token");
      seq[0]++;
    end
    // updates wait for the VOQ manager's init, which is as long as this unit's
    repeat (NumVoqs + 2) step();
  endtask

  function automatic void flows_endless(input int lo, input int hi, input int stride);
    for (int v = lo; v <= hi; v += stride) begin
      endless[v] = 1'b1;
      credit_endless[v] = 1'b1;
    end
  endfunction

  // Schedules a flush 8 cycles ahead, so dequeues in its fence can be dropped.
  // The flush update takes a cycle of the parity that dequeue updates never use.
  task automatic schedule_flush(input int v);
    longint f;
    f = now + 8;
    if (f % 2 != deq_parity) f++;
    if (upd_at.exists(f)) fail("model: flush update slot taken");
    flush_at[v] = f;
    fence_from[v] = f - 7;
    fence_to[v] = f;
    upd_at[f] = '{voq: v, op: UpdFlush, charge: 0};
  endtask

  task automatic window_reset();
    n_deq_window = 0;
    n_push = 0;
    for (int v = 0; v < NumVoqs; v++) n_push_flow[v] = 0;
    for (int c = 0; c < NumClasses; c++) n_push_cls[c] = 0;
  endtask

  // TESTS
  task automatic test_single_flow();
    real rate;
    real gbps;
    int  v;
    v = 5 * NumClasses + 2;
    fixed_charge = 228;
    flows_endless(v, v, 1);
    repeat (200) step();
    window_reset();
    repeat (20000) step();
    rate = real'(n_push) / 20000.0;
    gbps = rate * 236.0 * 8.0 * ClockGhz;
    $display(
        "RESULT single flow, 8 planes: %0.4f cells/cycle, one cell every %0.2f cycles, %0.1f Gb/s payload, %0.1f Gb/s packet bytes",
        rate, 1.0 / rate, gbps, rate * 228.0 * 8.0 * ClockGhz);
    if (gbps < 400.0) fail("single flow below 400 Gb/s");
    set_live(8'b1111_0111, reach);
    repeat (200) step();
    window_reset();
    repeat (20000) step();
    rate = real'(n_push) / 20000.0;
    gbps = rate * 236.0 * 8.0 * ClockGhz;
    $display("RESULT single flow, 7 planes: %0.4f cells/cycle, %0.1f Gb/s payload", rate, gbps);
    if (gbps < 400.0) fail("single flow on 7 planes below 400 Gb/s");
  endtask

  task automatic test_full_load();
    // queues fill before credit arrives
    for (int v = 0; v < NumVoqs; v += 37) endless[v] = 1'b1;
    repeat (1500) step();
    flows_endless(0, NumVoqs - 1, 37);
    for (int v = 0; v < NumVoqs; v += 37) touched[v] = 1'b1;
    repeat (400) step();
    window_reset();
    repeat (10000) step();
    $display("RESULT full load: %0d decisions in 10000 cycles", n_deq_window);
    if (n_deq_window != 5000)
      fail($sformatf("%0d decisions in 10000 cycles, expected 5000", n_deq_window));
  endtask

  task automatic test_balance();
    logic [NumAdapters-1:0][NumPlanes-1:0] r;
    for (int d = 0; d < 6; d++) begin
      for (int c = 0; c < 3; c++) begin
        endless[d*NumClasses+c] = 1'b1;
        credit_endless[d*NumClasses+c] = 1'b1;
      end
    end
    for (int round = 0; round < 60; round++) begin
      logic [NumPlanes-1:0] mask;
      mask = NumPlanes'($urandom) | NumPlanes'(1 << $urandom_range(NumPlanes - 1));
      for (int d = 0; d < NumAdapters; d++) r[d] = '1;
      for (int d = 0; d < 6; d++) begin
        if ($urandom_range(2) == 0)
          r[d] = NumPlanes'($urandom) | NumPlanes'(1 << $urandom_range(NumPlanes - 1));
      end
      set_live(mask, r);
      repeat ($urandom_range(60, 400)) step();
    end
    if (n_balance_checks < 1000) fail("too few cells counted for balance");
    $display("RESULT balance: %0d cells checked over 60 live-set changes", n_balance_checks);
  endtask

  task automatic test_priority();
    // class 0 on destinations 0..7 with deep queues, class 1 on 8..15
    for (int d = 0; d < 8; d++) begin
      endless[d*NumClasses]  = 1'b1;
      depth_of[d*NumClasses] = 100;
    end
    for (int d = 8; d < 16; d++) endless[d*NumClasses+1] = 1'b1;
    repeat (2000) step();
    for (int d = 0; d < 8; d++) flows_endless(d * NumClasses + 0, d * NumClasses + 0, 1);
    for (int d = 8; d < 16; d++) flows_endless(d * NumClasses + 1, d * NumClasses + 1, 1);
    for (int v = 0; v < 16 * NumClasses; v++) touched[v] = 1'b1;
    repeat (300) step();
    window_reset();
    repeat (6000) step();
    $display("RESULT priority, both classes: class0 %0d class1 %0d", n_push_cls[0], n_push_cls[1]);
    if (n_push_cls[1] != 0 || n_push_cls[0] < 2900) fail("class 1 served while class 0 waited");
    // class 0 held off link 3: its flows wait there and class 1 moves in
    set_xoff(3, 0, 1'b1);
    repeat (300) step();
    window_reset();
    repeat (6000) step();
    $display("RESULT priority, class 0 xoff on link 3: class0 %0d class1 %0d", n_push_cls[0],
             n_push_cls[1]);
    if (n_push_cls[1] == 0) fail("class 1 never used the link class 0 left");
    set_xoff(3, 0, 1'b0);
    // class 0 runs dry: class 1 gets everything
    for (int d = 0; d < 8; d++) endless[d*NumClasses] = 1'b0;
    repeat (2500) step();
    window_reset();
    repeat (4000) step();
    $display("RESULT priority, class 0 idle: class0 %0d class1 %0d", n_push_cls[0], n_push_cls[1]);
    if (n_push_cls[1] < 1900) fail("class 1 not served once class 0 is idle");
  endtask

  task automatic test_threshold();
    int big;
    longint others;
    // destination 0 builds most of the class backlog before it gets credit
    cfg.threshold_shift = 4'd1;
    big = 0;
    fill_depth = 3;
    depth_of[big] = 200;
    endless[big] = 1'b1;
    repeat (1200) step();
    credit_endless[big] = 1'b1;
    touched[big] = 1'b1;
    for (int d = 1; d < 4; d++) flows_endless(d * NumClasses, d * NumClasses, 1);
    repeat (300) step();
    window_reset();
    repeat (8000) step();
    others = n_push - n_push_flow[big];
    $display("RESULT threshold: preferred destination %0d cells, others %0d", n_push_flow[big],
             others);
    if (n_push_flow[big] < 9 * others) fail("the destination over the threshold was not preferred");
    // equal backlogs, all over the threshold: round robin shares the class evenly
    depth_of[big] = 0;
    fill_depth = 12;
    fixed_charge = 200;
    cfg.threshold_shift = 4'd3;
    repeat (2000) step();
    window_reset();
    repeat (20000) step();
    begin
      longint lo;
      longint hi;
      lo = n_push;
      hi = 0;
      for (int d = 0; d < 4; d++) begin
        if (n_push_flow[d*NumClasses] < lo) lo = n_push_flow[d*NumClasses];
        if (n_push_flow[d*NumClasses] > hi) hi = n_push_flow[d*NumClasses];
      end
      $display("RESULT round robin over 4 destinations: min %0d max %0d of %0d cells", lo, hi,
               n_push);
      if (real'(hi) > 1.1 * real'(lo)) fail("round robin shares differ by more than 10%");
    end
  endtask

  task automatic test_xoff();
    ctrl_slots = 1'b1;
    for (int d = 0; d < 16; d++) begin
      flows_endless(d * NumClasses + (d % 3), d * NumClasses + (d % 3), 1);
    end
    for (int round = 0; round < 3000; round++) begin
      int l;
      int c;
      l = $urandom_range(NumPlanes - 1);
      c = $urandom_range(2);
      set_xoff(l, c, xoff_rise[l][c] < 0);
      repeat ($urandom_range(2, 40)) step();
    end
    $display("RESULT xoff: latest data cell start %0d cycles after xoff, bound %0d", xoff_worst,
             XoffBound);
    if (xoff_worst <= 0) fail("xoff was never tested against a waiting cell");
  endtask

  task automatic test_flush();
    longint flushed_at[NumVoqs];
    int not_served;
    for (int v = 0; v < NumVoqs; v++) flushed_at[v] = -1;
    for (int d = 0; d < 64; d++) flows_endless(d * NumClasses, d * NumClasses, 1);
    repeat (300) step();
    for (int round = 0; round < 60; round++) begin
      int v;
      v = $urandom_range(63) * NumClasses;
      if (flush_at[v] < 0) begin
        schedule_flush(v);
        flushed_at[v] = flush_at[v];
      end
      repeat ($urandom_range(12, 80)) step();
    end
    repeat (3000) step();
    // one flow alone wins every slot, so its flush meets decisions in flight
    for (int d = 0; d < 64; d++) endless[d*NumClasses] = 1'b0;
    repeat (3000) step();
    for (int round = 0; round < 20; round++) begin
      int v;
      v = 9 * NumClasses;
      flows_endless(v, v, 1);
      repeat ($urandom_range(100, 200)) step();
      schedule_flush(v);
      flushed_at[v] = flush_at[v];
      repeat ($urandom_range(30, 60)) step();
    end
    repeat (500) step();
    not_served = 0;
    for (int w = 0; w < NumVoqs; w++) begin
      if (flushed_at[w] >= 0 && last_arrival[w] <= flushed_at[w])
        fail($sformatf("model: voq %0d got no cell after its flush", w));
      if (flushed_at[w] >= 0 && last_push[w] <= flushed_at[w]) not_served++;
    end
    $display("RESULT flush: %0d dequeues dropped by a fence, %0d cells sent", n_fenced, n_push);
    if (not_served != 0) fail($sformatf("%0d flows not served after their flush", not_served));
    if (n_fenced == 0) fail("no dequeue met a fence");
  endtask

  task automatic test_credit();
    // credit arrives in 2 KB grants, only while a flow holds less than 4 KB
    fixed_charge = 0;
    fill_depth   = 10;
    for (int d = 0; d < 24; d++) endless[d*NumClasses+(d%2)] = 1'b1;
    for (int t = 0; t < 30000; t++) begin
      step();
      if ($urandom_range(29) == 0) begin
        int v;
        v = $urandom_range(23) * NumClasses;
        v += (v / NumClasses) % 2;
        if (credit[v] < 4096) begin
          credit[v] += GrantBytes;
          touched[v] = 1'b1;
        end
      end
    end
    // every other plane down, so a flow's next live plane comes two decisions later
    set_live(8'b0101_0101, reach);
    // sparse single cells with plenty of credit: a flow may not win twice on one cell
    for (int d = 0; d < 24; d++) begin
      endless[d*NumClasses+(d%2)] = 1'b0;
      credit_endless[d*NumClasses+(d%2)] = 1'b1;
      touched[d*NumClasses+(d%2)] = 1'b1;
    end
    repeat (200) step();
    for (int t = 0; t < 20000; t++) begin
      step();
      if ($urandom_range(5) == 0) begin
        int v;
        v = $urandom_range(23) * NumClasses;
        v += (v / NumClasses) % 2;
        if (vq[v].size() < 2) void'(arrive(v));
      end
    end
    // leaving endless credit, a flow keeps enough for the tokens it holds
    for (int d = 0; d < 24; d++) begin
      endless[d*NumClasses+(d%2)] = 1'b1;
      credit_endless[d*NumClasses+(d%2)] = 1'b0;
      credit[d*NumClasses+(d%2)] = 2 * DeqTokenMax * PayloadBytes;
      touched[d*NumClasses+(d%2)] = 1'b1;
    end
    for (int t = 0; t < 30000; t++) begin
      step();
      if ($urandom_range(29) == 0) begin
        int v;
        v = $urandom_range(23) * NumClasses;
        v += (v / NumClasses) % 2;
        if (credit[v] < 4096) begin
          credit[v] += GrantBytes;
          touched[v] = 1'b1;
        end
      end
    end
    $display("RESULT credit: %0d cells sent against 2 KB grants, no credit overdrawn", n_push);
    if (n_push < 2000) fail("too little traffic under limited credit");
  endtask

  task automatic test_reset_mid();
    for (int round = 0; round < 3; round++) begin
      flows_endless(0, 255, 5);
      repeat ($urandom_range(500, 2000)) step();
      do_reset();
    end
    flows_endless(0, 255, 5);
    window_reset();
    repeat (3000) step();
    if (n_push < 1000) fail("no traffic after reset");
  endtask

  function automatic int waiting_of(input int v);
    int n;
    n = 0;
    foreach (grant_wait[i]) if (grant_wait[i].voq == v) n++;
    return n;
  endfunction

  task automatic send_grant(input int v);
    grant_body_t gb;
    grants_of[v]++;
    gb = '0;
    gb.grant_cum = 16'(grants_of[v]);
    grant_valid <= 1'b1;
    grant_msg <= '{
        mtype: MsgGrant,
        sender: AdapterIdW'(dest_of(v)),
        cls: ClassIdW'(cls_of(v)),
        body: 113'(gb)
    };
    grant_last = now;
  endtask

  // One cycle of the loop test. With pace set a grant goes out every pace cycles, otherwise
  // whenever credit and grants on the way are below ahead grants.
  task automatic loop_step(input int ahead, input int pace);
    step();
    // One drive of the grant strobe a cycle, so no two assignments of it meet in one step
    if (grant_asked || (pace > 0 ? now - grant_last >= pace
                 : now - grant_last >= 4 &&
                   credit[loop_flow] + waiting_of(
            loop_flow
        ) * GrantBytes < ahead * GrantBytes)) begin
      send_grant(loop_flow);
    end else begin
      grant_valid <= 1'b0;
    end
    grant_asked = 1'b0;
    rpt_rd_valid <= 1'b0;
    if (loop_reports && !read_busy && pend_q.size() > 0 && $urandom_range(3) == 0) begin
      read_dest = pend_q.pop_front();
      read_busy = 1'b1;
      rpt_rd_valid <= 1'b1;
      rpt_rd_dest  <= AdapterW'(read_dest);
    end
  endtask

  // One flow through the real credit unit: full rate, then short of credit, short of cells
  // and flushed now and then. Credit comes in 2 KB grants.
  task automatic test_loop();
    real rate;
    longint fenced_before;
    loop_flow = 5 * NumClasses + 2;
    endless[loop_flow] = 1'b1;

    // a cell of 64-byte packets with three in-cell headers
    fixed_charge = PayloadBytes - 24;
    repeat (300) loop_step(4, 0);
    window_reset();
    repeat (20000) loop_step(4, 0);
    rate = real'(n_push) / 20000.0;
    $display(
        "RESULT loop, one flow on 8 planes with 2 KB grants: %0.4f cells/cycle, %0.1f Gb/s of packet bytes",
        rate, rate * real'(fixed_charge) * 8.0 * ClockGhz);
    if (rate < 0.42) fail($sformatf("one flow reaches %0.4f cells/cycle, below 0.42", rate));

    // credit short: a grant every 40 cycles against up to 59 bytes a cycle of demand
    fixed_charge = 0;
    window_reset();
    repeat (20000) loop_step(0, 40);
    $display("RESULT loop, short of credit: %0d cells", n_push);
    if (n_push < 2000) fail("too few cells while short of credit");

    // cells short: fewer arrivals than slots, so the queue keeps crossing the deep depth
    refill_pct = 45;
    fill_depth = 9;
    window_reset();
    repeat (20000) loop_step(4, 0);
    $display("RESULT loop, short of cells: %0d cells", n_push);
    if (n_push < 2000) fail("too few cells while short of cells");
    refill_pct = 100;

    // flushes while short of credit: the scheduler drops the flags, and the unit holds
    // back flags evaluated before the flush, which may cover the old head but not the new
    fill_depth = 16;
    fenced_before = n_fenced;
    window_reset();
    for (int round = 0; round < 60; round++) begin
      repeat ($urandom_range(100, 200)) loop_step(0, 40);
      schedule_flush(loop_flow);
      repeat ($urandom_range(30, 60)) loop_step(0, 40);
    end
    repeat (300) loop_step(0, 40);
    $display("RESULT loop, 60 flushes: %0d dequeues dropped by a fence, %0d cells",
             n_fenced - fenced_before, n_push);
    if (n_fenced == fenced_before) fail("no dequeue met a fence");
    if (n_push < 1000) fail("too few cells between flushes");
    if (loop_reports) begin
      $display("RESULT loop, reports: %0d read for the flow, %0d returned credit", n_reports,
               n_returns);
      if (n_returns == 0) fail("no report returned credit");
    end
  endtask

  // Departures of one flow since the start of the window
  function automatic int covered_cells(input int v, input longint bytes);
    longint sum;
    int k;
    sum = 0;
    k   = 0;
    while (k < charges_of[v].size() && sum + charges_of[v][k] <= bytes) begin
      sum += charges_of[v][k];
      k++;
    end
    return k;
  endfunction

  // A flow with credit for exactly N cells gets exactly N departures, through the real
  // credit unit. Cells wait before any grant, so the unit has to stop at the right cell.
  task automatic test_exact_credit();
    loop_flow = 3 * NumClasses + 1;
    for (int round = 0; round < 6; round++) begin
      int expect_cells;
      int queued;
      queued = $urandom_range(20, 40);
      for (int k = 0; k < queued; k++) begin
        while (!arrive(loop_flow)) loop_step(0, 0);
        loop_step(0, 0);
      end
      repeat (400) loop_step(0, 0);
      if (n_push_flow[loop_flow] != covered_cells(
              loop_flow, longint'(grants_of[loop_flow]) * GrantBytes
          )) begin
        fail($sformatf(
             "%0d cells departed against credit for exactly %0d before the grants",
             n_push_flow[loop_flow],
             covered_cells(
                 loop_flow, longint'(grants_of[loop_flow]) * GrantBytes
             )
             ));
      end
      for (int g = $urandom_range(1, 3); g > 0; g--) begin
        grant_asked = 1'b1;
        loop_step(0, 0);
        repeat (400) loop_step(0, 0);
        expect_cells = covered_cells(loop_flow, longint'(grants_of[loop_flow]) * GrantBytes);
        $display("RESULT exact credit, round %0d: %0d grants cover %0d of %0d cells, %0d departed",
                 round, grants_of[loop_flow], expect_cells, charges_of[loop_flow].size(),
                 n_push_flow[loop_flow]);
        if (n_push_flow[loop_flow] != expect_cells) begin
          fail($sformatf(
               "%0d cells departed against credit for exactly %0d",
               n_push_flow[loop_flow],
               expect_cells
               ));
        end
      end
    end
  endtask

  // Credit arrives one cell at a time, for the next cell in line, and every credited cell
  // leaves while no other does.
  task automatic test_credit_drip();
    int v;
    int credited;
    v = 7 * NumClasses + 3;
    endless[v] = 1'b1;
    fill_depth = 12;
    credited = 0;
    repeat (100) step();
    for (int round = 0; round < 300; round++) begin
      int count;
      count = ($urandom_range(4) == 0) ? 2 : 1;
      for (int k = 0; k < count; k++) begin
        credit[v] += charges_of[v][credited];
        credited++;
      end
      touched[v] = 1'b1;
      repeat ($urandom_range(
          1, 40
      )) begin
        step();
        if (n_push_flow[v] > credited) fail("a cell left without credit");
      end
    end
    repeat (100) step();
    $display("RESULT credit one cell at a time: %0d cells credited, %0d sent", credited,
             n_push_flow[v]);
    if (n_push_flow[v] != credited)
      fail($sformatf("%0d of %0d credited cells sent", n_push_flow[v], credited));
  endtask

  // Flushes of one flow at full rate through the real credit unit, so that every flush
  // meets decisions, dequeues and tokens in flight.
  task automatic test_loop_flush();
    longint fenced_before;
    loop_flow = 6 * NumClasses + 4;
    endless[loop_flow] = 1'b1;
    fill_depth = 10;
    repeat (300) loop_step(4, 0);
    fenced_before = n_fenced;
    window_reset();
    for (int round = 0; round < 80; round++) begin
      repeat ($urandom_range(20, 120)) loop_step(4, 0);
      schedule_flush(loop_flow);
      repeat ($urandom_range(0, 30)) loop_step(4, 0);
    end
    repeat (300) loop_step(4, 0);
    $display("RESULT loop, 80 flushes at full rate: %0d dequeues dropped by a fence, %0d cells",
             n_fenced - fenced_before, n_push);
    if (n_fenced == fenced_before) fail("no dequeue met a fence");
    if (n_push < 2000) fail("too few cells between flushes");
  endtask

  // Bursts of 2 to 8 flushes of one flow through the real credit unit, with no cell between
  // them and far enough apart that the credit lane uses up the first one's number before the
  // next arrives. Each burst must leave exactly one gap in the flow's sequence.
  task automatic test_flush_burst();
    int bursts;
    int merged_due;
    longint gaps_before;
    longint pushed_before;
    loop_flow = 3 * NumClasses + 5;
    endless[loop_flow] = 1'b1;
    fill_depth = 10;
    repeat (300) loop_step(4, 0);
    window_reset();
    gaps_before = n_seq_gaps;
    bursts = 0;
    merged_due = 0;
    for (int round = 0; round < 40; round++) begin
      int k;
      repeat ($urandom_range(100, 200)) loop_step(4, 0);
      k = $urandom_range(2, 8);
      endless[loop_flow] = 1'b0;
      schedule_flush(loop_flow);
      while (flush_at[loop_flow] >= 0) loop_step(4, 0);
      repeat (4) loop_step(4, 0);
      pushed_before = n_push_flow[loop_flow];
      for (int i = 1; i < k; i++) begin
        repeat ($urandom_range(1, 50)) loop_step(4, 0);
        schedule_flush(loop_flow);
        while (flush_at[loop_flow] >= 0) loop_step(4, 0);
      end
      if (n_push_flow[loop_flow] != pushed_before) fail("a cell left between flushes of a burst");
      endless[loop_flow] = 1'b1;
      bursts++;
      merged_due += k - 1;
    end
    repeat (300) loop_step(4, 0);
    $display("RESULT %0d flush bursts: %0d gaps in the sequence, %0d flushes used no number",
             bursts, n_seq_gaps - gaps_before, n_flush_merged);
    if (n_seq_gaps - gaps_before != bursts)
      fail($sformatf("%0d gaps for %0d bursts", n_seq_gaps - gaps_before, bursts));
    if (n_flush_merged != merged_due)
      fail($sformatf("%0d flushes merged, %0d due", n_flush_merged, merged_due));
  endtask

  // Many flows through the real credit unit at full load, each kept up to 2 grants ahead.
  // With flushes on, one of the flows is flushed every 30 to 90 cycles and a grant goes out
  // every second cycle, every other one to the flow last flushed for 40 cycles after its
  // notice. Departures and grants then leave the credit lane few free cycles, so a flush
  // can still owe its sequence number when the flow departs again. A flow is flushed again
  // only 400 cycles after its last notice, or with twice set, every second flush repeats the
  // last flow, so a flush can meet one still owed, which then uses up no number of its own.
  task automatic test_many_flows(input bit flushes = 1'b0, input bit twice = 1'b0);
    int  flows[$];
    int  rr;
    real rate;
    longint next_flush;
    int n_flush;
    int n_taken;
    int flushed;
    bit to_flushed;
    bit repeat_next;
    for (int k = 0; k < 24; k++) begin
      int v;
      v = ((k * 11) % NumAdapters) * NumClasses + (k % 3);
      flows.push_back(v);
      endless[v] = 1'b1;
    end
    fill_depth = 8;
    rr = 0;
    next_flush = now + 2000;
    n_flush = 0;
    n_taken = 0;
    flushed = -1;
    to_flushed = 1'b0;
    repeat_next = 1'b0;
    for (int t = 0; t < 22000; t++) begin
      if (t == 2000) window_reset();
      step();
      if (credit_unit.o1_take) n_taken++;
      if (flushes && now >= next_flush && t < 21000) begin
        int v;
        v = flows[$urandom_range(flows.size() - 1)];
        if (twice && repeat_next && flushed >= 0) v = flushed;
        if (flush_at[v] < 0 && (twice || last_flush[v] < 0 || now - last_flush[v] > 400)) begin
          schedule_flush(v);
          flushed = v;
          repeat_next = !repeat_next;
          n_flush++;
        end
        next_flush = now + $urandom_range(30, 90);
      end
      begin
        int pick;
        pick = -1;
        if (flushes && now - grant_last >= 2) begin
          to_flushed = !to_flushed;
          if (to_flushed && flushed >= 0 && last_flush[flushed] >= 0 &&
              now - last_flush[flushed] <= 40) begin
            pick = flushed;
          end else begin
            pick = flows[rr];
            rr = (rr + 1) % flows.size();
          end
        end else if (now - grant_last >= 2) begin
          for (int k = 0; k < flows.size() && pick < 0; k++) begin
            int v;
            v = flows[(rr+k)%flows.size()];
            if (credit[v] + waiting_of(v) * GrantBytes < 2 * GrantBytes) begin
              pick = v;
              rr   = (rr + k + 1) % flows.size();
            end
          end
        end
        if (pick >= 0) send_grant(pick);
        else grant_valid <= 1'b0;
      end
    end
    rate = real'(n_deq_window) / 20000.0;
    $display("RESULT many flows through the credit unit: %0.4f decisions/cycle", rate);
    if (flushes) begin
      grant_valid <= 1'b0;
      repeat (300) step();
      $display("RESULT %0d flushes, %0d departures took a flush's sequence number", n_flush,
               n_taken);
      if (n_flush < 150) fail($sformatf("only %0d flushes", n_flush));
    end else if (rate < 0.42) begin
      fail($sformatf("%0.4f decisions per cycle at full load, below 0.42", rate));
    end
  endtask

  // Flow (0, 0) lives on plane 3 alone. Destination 1 lives on plane 2 alone and takes link 2
  // in the slot before every turn of link 3. Destinations 2 and 3 take the other links.
  // Once the flow has won link 3, each of the 2 others can win that link once before it.
  task automatic test_pinned_wait();
    logic [NumAdapters-1:0][NumPlanes-1:0] r;
    int f;
    int others;
    int bound;
    longint last_deq;
    longint worst;
    longint wins;
    longint link2_dest1;
    longint turns;
    f = 0;
    others = 2;
    bound = (others + 1) * 2 * NumPlanes;
    cfg.threshold_shift = 4'd15;
    fixed_charge = 200;
    for (int d = 0; d < NumAdapters; d++) r[d] = '1;
    r[0] = NumPlanes'(1 << 3);
    r[1] = NumPlanes'(1 << 2);
    r[2] = ~NumPlanes'(1 << 2);
    r[3] = ~NumPlanes'(1 << 2);
    set_live('1, r);
    for (int d = 0; d < 4; d++) flows_endless(d * NumClasses, d * NumClasses, 1);
    repeat (400) step();
    // the wait counts from the window start until the first dequeue is seen
    last_deq = now;
    worst = 0;
    wins = 0;
    link2_dest1 = 0;
    turns = 0;
    for (int i = 0; i < 20000; i++) begin
      step();
      if (vq[f].size() == 0) fail("pinned flow ran out of cells");
      if (tx_valid[2] && int'(tx_cell.hdr.dest) == 1) link2_dest1++;
      if (now % (2 * NumPlanes) == 0) turns++;
      if (deq_valid && int'(deq_voq) == f) begin
        if (wins > 0 && now - last_deq > worst) worst = now - last_deq;
        last_deq = now;
        wins++;
      end
      if (now - last_deq > bound)
        fail($sformatf("pinned flow waits %0d cycles, bound %0d", now - last_deq, bound));
    end
    $display(
        "RESULT pinned wait: %0d wins, longest gap %0d cycles (bound %0d), link 2 to destination 1 in %0d of %0d turns",
        wins, worst, bound, link2_dest1, turns);
    if (link2_dest1 < turns * 9 / 10) fail("destination 1 did not hold link 2");
    if (wins < 20000 / bound) fail("pinned flow won too rarely");
  endtask

  task automatic count_departure(input int l);
    int lo;
    int hi;
    dep_count[l]++;
    lo = 1 << 30;
    hi = 0;
    for (int l = 0; l < NumPlanes; l++) begin
      if (dep_count[l] < lo) lo = dep_count[l];
      if (dep_count[l] > hi) hi = dep_count[l];
    end
    if (hi - lo > 1) begin
      fail($sformatf("voq %0d departed cells per plane %p differ by %0d", dep_flow, dep_count, hi - lo));
    end
  endtask

  // Bursts of 40 packets of 1,500 bytes (7 cells each, the last of 92 bytes) to one flow,
  // each cut by a flush 150 to 400 cycles after its first cell. Every flush must meet
  // dequeues in its fence, and the flow's departed cells per plane stay within one.
  task automatic test_flush_balance();
    int v;
    v = 5 * NumClasses + 1;
    dep_flow = v;
    credit_endless[v] = 1'b1;
    for (int l = 0; l < NumPlanes; l++) dep_count[l] = 0;
    for (int burst = 0; burst < 6; burst++) begin
      int cells;
      int cut;
      longint fenced_before;
      fenced_before = n_fenced;
      cells = 40 * 7;
      cut = $urandom_range(150, 400);
      for (int t = 0; t < cut + 200; t++) begin
        if (t == cut - 8) schedule_flush(v);
        if (cells > 0 && flush_at[v] < 0) begin
          fixed_charge = (cells % 7 == 1) ? 92 : PayloadBytes;
          if (arrive(v)) begin
            cells--;
            touched[v] = 1'b1;
          end
        end
        step();
      end
      begin
        string counts;
        counts = "";
        for (int l = 0; l < NumPlanes; l++) counts = {counts, $sformatf(" %0d", dep_count[l])};
        $display("RESULT flush balance, burst %0d: flush %0d cycles in, %0d dequeues fenced, departed per plane%s",
                 burst, cut, n_fenced - fenced_before, counts);
      end
      if (n_fenced == fenced_before) fail("the flush met no dequeue in its fence");
    end
  endtask

  // A few flows of destination 0 (classes 0 up), with plane 3 out of the live set. Credit
  // comes in 2 KB grants, one every pace cycles to the next flow that holds less than cap
  // grants, which offers more cells than the 0.4375 per cycle that 7 links take, while a
  // flow often runs out of credit. A live link's decision slot must then carry a cell in
  // at least 99 % of the slots, since some flow with a token has nearly always not yet
  // used that link in its round.
  task automatic test_slots_down();
    logic [NumPlanes-1:0] mask;
    real used;
    int slots;
    int rr;
    int pace;
    int flows;
    int cap;
    pace = 16;
    flows = 3;
    cap = 1;
    void'($value$plusargs("pace=%d", pace));
    void'($value$plusargs("flows=%d", flows));
    void'($value$plusargs("cap=%d", cap));
    fixed_charge = PayloadBytes;
    fill_depth = 24;
    for (int v = 0; v < flows; v++) endless[v] = 1'b1;
    mask = ~NumPlanes'(1 << 3);
    set_live(mask, reach);
    rr = 0;
    for (int t = 0; t < 22000; t++) begin
      if (t == 2000) window_reset();
      step();
      if (t % pace == 0) begin
        for (int k = 0; k < flows; k++) begin
          int v;
          v = (rr + k) % flows;
          if (credit[v] < cap * GrantBytes) begin
            credit[v] += GrantBytes;
            touched[v] = 1'b1;
            rr = (v + 1) % flows;
            break;
          end
        end
      end
    end
    slots = 20000 / 2 * $countones(mask) / NumPlanes;
    used = real'(n_deq_window) / real'(slots);
    $display("RESULT slots used on 7 planes, %0d flows short of credit, a grant every %0d cycles: %0d decisions in %0d live-link slots, %0.2f %%",
             flows, pace, n_deq_window, slots, 100.0 * used);
    if (used < 0.99) fail($sformatf("%0.2f %% of the live links' slots carry a cell, below 99 %%", 100.0 * used));
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "full_load";
    void'($urandom(seed));
    loop_mode = test_name inside {"loop", "loop_flush", "exact_credit", "many_flows", "many_flush",
                                 "flush_twice", "flush_burst"};
    loop_reports = $test$plusargs("reports");
    loop_flow = 0;
    dep_flow = -1;
    refill_pct = 100;
    n_returns = 0;
    n_reports = 0;
    read_dest = 0;
    glb_cfg = '{enable: 1'b1, adapter_count: 9'd0};
    ctrl_cfg = '0;
    ctrl_cfg.grant_cap = 8'd8;
    grant_valid = 1'b0;
    grant_msg = '0;
    rpt_rd_valid = 1'b0;
    rpt_rd_dest = '0;
    cyc = 0;
    next_id = 0;
    n_deq = 0;
    n_fenced = 0;
    n_flush_merged = 0;
    n_seq_gaps = 0;
    n_balance_checks = 0;
    xoff_worst = 0;
    ctrl_slots = 1'b0;
    fill_depth = 16;
    fixed_charge = 0;
    deq_parity = 0;
    tok_rr = 0;
    cfg = '0;
    cfg.threshold_shift = 4'd3;
    self_id = AdapterIdW'($urandom);
    rst_ni = 1'b0;
    elig_valid = 1'b0;
    elig = '0;
    voq_upd_valid = 1'b0;
    voq_upd = '0;
    flush_valid = 1'b0;
    flush_voq = '0;
    deq_rsp_valid = 1'b0;
    deq_rsp = '0;
    stamp_valid = 1'b0;
    stamp = '0;
    spray_mask = '1;
    reach = '1;
    xoff = '0;
    tx_ready = '1;
    do_reset();

    case (test_name)
      "single_flow": test_single_flow();
      "full_load": test_full_load();
      "balance": test_balance();
      "priority": test_priority();
      "threshold": test_threshold();
      "xoff": test_xoff();
      "flush": test_flush();
      "credit": test_credit();
      "reset_mid": test_reset_mid();
      "loop": test_loop();
      "loop_flush": test_loop_flush();
      "exact_credit": test_exact_credit();
      "credit_drip": test_credit_drip();
      "many_flows": test_many_flows();
      "many_flush": test_many_flows(1'b1);
      "flush_twice": test_many_flows(1'b1, 1'b1);
      "flush_burst": test_flush_burst();
      "pinned_wait": test_pinned_wait();
      "flush_balance": test_flush_balance();
      "slots_down": test_slots_down();
      default: fail({"unknown test ", test_name});
    endcase

    $display("dequeues %0d, fenced %0d, balance checks %0d", n_deq, n_fenced, n_balance_checks);
    if (n_deq == 0) fail("nothing was dequeued");
    $display("TEST PASSED");
    $finish;
  end

endmodule
