// Unit testbench of the VOQ manager with a port-level reference model.
module tb_voq_mgr;
  import chb_pkg::*;

  localparam int MaxCycles = 200000;
  localparam int FullRequest = (IngressCells < 127) ? IngressCells : 127;

  // DUT PORTS
  logic clk;
  logic rst_ni;
  voq_cfg_t cfg;
  logic [1:0] adm_req_valid;
  adm_req_t [1:0] adm_req;
  logic [1:0] adm_rsp_valid;
  logic [1:0] adm_rsp_ok;
  logic adm_ret_valid;
  adm_ret_t adm_ret;
  logic cell_valid;
  logic cell_ready;
  icell_t cell_in;
  logic deq_valid;
  logic [VoqW-1:0] deq_voq;
  logic deq_rsp_valid;
  icell_t deq_rsp;
  logic upd_valid;
  voq_upd_t upd;
  logic ph_flush_valid;
  logic [AdapterW-1:0] ph_flush_dest;
  logic sw_flush_valid;
  logic [VoqW-1:0] sw_flush_voq;
  logic flush_valid;
  logic [VoqW-1:0] flush_voq;
  logic init_done;
  voq_ev_t ev;

  chb_voq_mgr dut (
    .clk_i           (clk),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg),
    .adm_req_valid_i (adm_req_valid),
    .adm_req_i       (adm_req),
    .adm_rsp_valid_o (adm_rsp_valid),
    .adm_rsp_ok_o    (adm_rsp_ok),
    .adm_ret_valid_i (adm_ret_valid),
    .adm_ret_i       (adm_ret),
    .cell_valid_i    (cell_valid),
    .cell_ready_o    (cell_ready),
    .cell_i          (cell_in),
    .deq_valid_i     (deq_valid),
    .deq_voq_i       (deq_voq),
    .deq_rsp_valid_o (deq_rsp_valid),
    .deq_rsp_o       (deq_rsp),
    .upd_valid_o     (upd_valid),
    .upd_o           (upd),
    .ph_flush_valid_i(ph_flush_valid),
    .ph_flush_dest_i (ph_flush_dest),
    .sw_flush_valid_i(sw_flush_valid),
    .sw_flush_voq_i  (sw_flush_voq),
    .flush_valid_o   (flush_valid),
    .flush_voq_o     (flush_voq),
    .init_done_o     (init_done),
    .ev_o            (ev)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // CHECKING HELPERS
  longint cyc;  // cycles since the start of the test
  longint out_of_reset;  // cycles since reset was last released
  string test_name;

  task automatic fail(input string msg);
    $fatal(1, "cycle %0d: %s", cyc, msg);
  endtask

  function automatic int cls_of(input int voq);
    return voq % NumClasses;
  endfunction

  // REFERENCE MODEL: CELLS PER VOQ
  typedef struct {
    icell_t data;
    longint acc;  // cycle of acceptance
  } mcell_t;

  mcell_t vq[NumVoqs][$];  // accepted and neither dequeued nor flushed, in order
  int enq_n[NumVoqs];  // leading cells of vq that are enqueued
  icell_t rsp_exp[$];  // dequeued cells, in order of their updates
  longint splice_slots[$];  // first cycles of slots taken by a flush

  // REFERENCE MODEL: ADMISSION
  int pend[NumVoqs];  // reserved cells not yet enqueued
  int queued[NumVoqs];  // cells as last published on the update port
  int priv[NumClasses];
  int shr[NumClasses];
  int shr_total;
  int total;
  bit exp_rsp_valid[2][$];
  bit exp_rsp_ok[2][$];
  int exp_drop[$][NumClasses];

  // STIMULUS STATE
  typedef struct {
    bit valid;
    int voq;
    int cells;
    int tag;  // nonzero: the answer is kept in answers[tag]
    bit unsent;  // the test returns the cells instead of sending them
  } req_t;

  // Returns of admitted cells the segmenter will not fill
  typedef struct {
    int voq;
    int cells;
    longint due;
  } ret_t;

  req_t req_now[2];  // requests driven for the current cycle
  req_t req_prev[2];  // requests of the previous cycle, decided in this one
  req_t req_answer[2];  // requests of two cycles ago, answered in this one
  req_t force_req;  // next request of lane 0, ahead of random ones
  bit full_answer_seen;
  bit full_answer_ok;
  icell_t send_q[$];  // cells the segmenter still has to send
  longint send_ans[$];  // cycle of each cell's admission answer
  ret_t ret_q[$];  // returns not yet driven
  ret_t force_ret;  // next return, driven ahead of the queue
  ret_t ret_seen;  // return driven in the last cycle, applied one cycle later
  ret_t ret_apply;
  int answers[int];  // ok of tagged requests
  int p_partial;  // percent of admitted packets that return part of their cells
  longint n_returned;
  int last_upd_cells[NumVoqs];
  int deq_in_flight[NumVoqs];
  typedef struct {
    longint t;
    int voq;
  } deq_rec_t;
  deq_rec_t deq_issued[$];  // waiting for their response cycle
  deq_rec_t deq_missing[$];  // no response seen yet
  longint deq_window_end;  // last cycle a dequeue may still be unanswered by a flush
  longint last_deq;
  int flush_req_count[NumVoqs];  // requested flushes not yet announced
  int next_cell_id;
  bit drop_ids[int];  // cells sent without reservation into a full buffer
  longint drop_due[$];  // last cycle each expected drop may be counted
  int flush_log[$];  // VOQs of the flush notices, in order

  // STATISTICS
  longint n_accepted;
  longint n_dequeued;
  longint n_flushed_cells;
  longint n_flushes;
  longint n_drops[NumClasses];
  longint n_admitted;
  longint n_same_single;
  longint n_same_deep;
  longint n_missing_ok;
  longint n_enq_drops;
  longint last_flush;  // cycle of the last flush notice

  // KNOBS
  int p_req;  // percent per lane and cycle
  int max_req_cells;
  int p_deq;
  int p_flush;  // per mille per cycle
  int voq_lo;
  int voq_hi;
  bit send_enable;
  bit deq_enable;

  function automatic void model_reset();
    for (int v = 0; v < NumVoqs; v++) begin
      vq[v].delete();
      enq_n[v] = 0;
      pend[v] = 0;
      queued[v] = 0;
      last_upd_cells[v] = 0;
      deq_in_flight[v] = 0;
      flush_req_count[v] = 0;
    end
    for (int c = 0; c < NumClasses; c++) begin
      priv[c] = 0;
      shr[c] = 0;
    end
    shr_total = 0;
    total = 0;
    rsp_exp.delete();
    splice_slots.delete();
    send_q.delete();
    send_ans.delete();
    ret_q.delete();
    ret_seen = '{voq: -1, default: 0};
    ret_apply = '{voq: -1, default: 0};
    force_ret = '{voq: -1, default: 0};
    deq_issued.delete();
    deq_missing.delete();
    for (int i = 0; i < 2; i++) begin
      exp_rsp_valid[i].delete();
      exp_rsp_ok[i].delete();
      req_now[i] = '{default: 0};
      req_prev[i] = '{default: 0};
      req_answer[i] = '{default: 0};
    end
    exp_drop.delete();
    drop_ids.delete();
    drop_due.delete();
    flush_log.delete();
    deq_window_end = 0;
    last_deq = -10;
  endfunction

  // Sum of charges and head charge of the enqueued part of a VOQ.
  function automatic void enq_view(input int v, output int backlog, output int head_charge);
    backlog = 0;
    for (int i = 0; i < enq_n[v]; i++) backlog += vq[v][i].data.meta.charge;
    head_charge = (enq_n[v] > 0) ? int'(vq[v][0].data.meta.charge) : 0;
  endfunction

  // A cell accepted in cycle acc is enqueued in the first slot after acc that no flush takes.
  function automatic longint expected_slot(input longint acc);
    longint a;
    bit taken;
    a = acc + 1;
    if (a % 2 != 0) a++;
    do begin
      taken = 1'b0;
      foreach (splice_slots[i]) if (splice_slots[i] == a) taken = 1'b1;
      if (taken) a += 2;
    end while (taken);
    return a;
  endfunction

  // ADMISSION DECISION (lane 0 first, from the state at the start of the cycle)
  task automatic decide_requests(input bit active, output int d_pend[NumVoqs],
                                 output int d_priv[NumClasses], output int d_shr[NumClasses],
                                 output int d_shr_total, output int d_total);
    int drops[NumClasses];
    for (int v = 0; v < NumVoqs; v++) d_pend[v] = 0;
    for (int c = 0; c < NumClasses; c++) begin
      d_priv[c] = 0;
      d_shr[c] = 0;
      drops[c] = 0;
    end
    d_shr_total = 0;
    d_total = 0;
    for (int i = 0; i < 2; i++) begin
      bit ok;
      int v;
      int n;
      int c;
      int room;
      int p;
      int s;
      if (!req_prev[i].valid) begin
        exp_rsp_valid[i].push_back(1'b0);
        exp_rsp_ok[i].push_back(1'b0);
        continue;
      end
      v = req_prev[i].voq;
      n = req_prev[i].cells;
      c = cls_of(v);
      room = int'(cfg.class_reserve[c]) - (priv[c] + d_priv[c]);
      if (room < 0) room = 0;
      p = (n < room) ? n : room;
      s = n - p;
      ok = active && (queued[v] + pend[v] + d_pend[v] + n <= int'(cfg.voq_limit)) &&
          (shr_total + d_shr_total + s <= int'(cfg.shared_limit)) &&
          (total + d_total + n <= IngressCells);
      exp_rsp_valid[i].push_back(1'b1);
      exp_rsp_ok[i].push_back(ok);
      if (ok) begin
        d_pend[v] += n;
        d_priv[c] += p;
        d_shr[c] += s;
        d_shr_total += s;
        d_total += n;
        n_admitted++;
      end else begin
        drops[c]++;
      end
    end
    exp_drop.push_back(drops);
  endtask

  task automatic release_cells(input int c, input int k);
    int from_shr;
    from_shr = (k < shr[c]) ? k : shr[c];
    shr[c] -= from_shr;
    shr_total -= from_shr;
    priv[c] -= k - from_shr;
    total -= k;
    if (priv[c] < 0) fail("model: private count below zero");
  endtask

  // A cell enqueued without reservation is counted against its class from then on.
  task automatic enqueue_account(input int v, input int start_pend);
    int c;
    c = cls_of(v);
    if (start_pend > 0) begin
      pend[v]--;
    end else if (priv[c] < int'(cfg.class_reserve[c])) begin
      priv[c]++;
      total++;
    end else begin
      shr[c]++;
      shr_total++;
      total++;
    end
  endtask

  // OBSERVE ONE CYCLE
  task automatic observe();
    int d_pend[NumVoqs];
    int d_priv[NumClasses];
    int d_shr[NumClasses];
    int d_shr_total;
    int d_total;
    int start_pend[NumVoqs];
    int drops[NumClasses];

    for (int v = 0; v < NumVoqs; v++) start_pend[v] = pend[v];

    // admission answers
    for (int i = 0; i < 2; i++) begin
      bit ev_valid;
      bit ev_ok;
      ev_valid = 1'b0;
      ev_ok = 1'b0;
      if (exp_rsp_valid[i].size() > 0) begin
        ev_valid = exp_rsp_valid[i].pop_front();
        ev_ok = exp_rsp_ok[i].pop_front();
      end
      if (adm_rsp_valid[i] !== ev_valid) fail($sformatf("lane %0d answer valid %b, expected %b",
                                                         i, adm_rsp_valid[i], ev_valid));
      if (ev_valid && adm_rsp_ok[i] !== ev_ok) begin
        fail($sformatf("lane %0d answer ok %b, expected %b (voq %0d cells %0d)", i,
                       adm_rsp_ok[i], ev_ok, req_answer[i].voq, req_answer[i].cells));
      end
      if (ev_valid && req_answer[i].tag != 0) answers[req_answer[i].tag] = adm_rsp_ok[i];
      if (ev_valid && req_answer[i].cells == FullRequest) begin
        full_answer_seen = 1'b1;
        full_answer_ok = adm_rsp_ok[i];
      end
      if (ev_valid && ev_ok && req_answer[i].cells > 0) begin
        int used;
        used = req_answer[i].unsent ? 0 : req_answer[i].cells;
        if (!req_answer[i].unsent && $urandom_range(99) < p_partial) begin
          used = $urandom_range(req_answer[i].cells - 1);
          ret_q.push_back('{voq: req_answer[i].voq, cells: req_answer[i].cells - used,
                            due: out_of_reset + $urandom_range(30)});
        end
        for (int k = 0; k < used; k++) begin
          icell_t nc;
          for (int w = 0; w < PayloadBits / 32; w++) nc.payload[32*w+:32] = $urandom;
          nc.payload[31:0] = next_cell_id;
          nc.voq = VoqW'(req_answer[i].voq);
          nc.pcrc = $urandom;
          nc.meta.fill = 8'($urandom_range(1, PayloadBytes));
          nc.meta.first_offset = 8'($urandom);
          nc.meta.cont_bad = 1'($urandom);
          nc.meta.charge = 8'($urandom_range(1, PayloadBytes));
          next_cell_id++;
          send_q.push_back(nc);
          send_ans.push_back(out_of_reset);
        end
      end
    end
    drops = '{default: 0};
    if (exp_drop.size() > 0) begin
      drops = exp_drop[0];
      exp_drop.delete(0);
    end
    for (int c = 0; c < NumClasses; c++) begin
      if (int'(ev.tail_drop[c]) != drops[c]) begin
        fail($sformatf("class %0d tail drops %0d, expected %0d", c, ev.tail_drop[c], drops[c]));
      end
      n_drops[c] += drops[c];
    end

    // decisions for the requests of the previous cycle
    decide_requests(init_done, d_pend, d_priv, d_shr, d_shr_total, d_total);

    // accepted cell
    if (cell_valid && cell_ready) begin
      if (drop_ids.exists(int'(cell_in.payload[31:0]))) begin
        drop_due.push_back(expected_slot(out_of_reset) + 3);
      end else begin
        vq[cell_in.voq].push_back('{data: cell_in, acc: out_of_reset});
      end
      n_accepted++;
    end

    // list update and flush notice
    if (flush_valid && !upd_valid) fail("flush notice without an update");
    if (upd_valid) begin
      int v;
      int n_before;
      int backlog;
      int head_charge;
      v = upd.voq;
      n_before = enq_n[v];
      if (flush_valid) begin
        if (flush_voq !== upd.voq) fail("flush notice and update name different VOQs");
        if (upd.cells != 0) fail("flush update with cells");
        if (int'(ev.flush_cells) != n_before) begin
          fail($sformatf("flush of voq %0d counted %0d cells, model holds %0d", v,
                         ev.flush_cells, n_before));
        end
        for (int i = 0; i < n_before; i++) void'(vq[v].pop_front());
        enq_n[v] = 0;
        n_flushed_cells += n_before;
        n_flushes++;
        flush_log.push_back(v);
        last_flush = out_of_reset;
        splice_slots.push_back(out_of_reset - 2);
        if (flush_req_count[v] == 0) fail($sformatf("flush of voq %0d never requested", v));
        flush_req_count[v]--;
        release_cells(cls_of(v), n_before);
        // dequeues fenced by this flush
        for (int i = deq_missing.size() - 1; i >= 0; i--) begin
          if (deq_missing[i].voq == v && deq_missing[i].t >= out_of_reset - 7) begin
            deq_missing.delete(i);
            deq_in_flight[v]--;
            n_missing_ok++;
          end
        end
        foreach (deq_issued[i]) begin
          if (deq_issued[i].voq == v && deq_issued[i].t >= out_of_reset - 7) begin
            deq_in_flight[v]--;
            deq_issued[i].voq = -1;  // no answer expected
            n_missing_ok++;
          end
        end
        if (deq_in_flight[v] != 0) fail($sformatf("voq %0d: %0d dequeues unaccounted at flush",
                                                  v, deq_in_flight[v]));
      end else begin
        int delta;
        delta = int'(upd.cells) - n_before;
        if (delta == 1 || delta == 0) begin
          longint slot;
          if (enq_n[v] >= vq[v].size()) fail($sformatf("voq %0d enqueue of a cell never sent", v));
          slot = expected_slot(vq[v][enq_n[v]].acc);
          if (slot != out_of_reset - 2 - (delta == 0 ? 1 : 0)) begin
            fail($sformatf("voq %0d cell accepted at %0d enqueued in slot %0d, expected %0d", v,
                           vq[v][enq_n[v]].acc, out_of_reset - 2 - (delta == 0 ? 1 : 0), slot));
          end
          enq_n[v]++;
          enqueue_account(v, start_pend[v]);
        end
        if (delta == -1 || delta == 0) begin
          if (n_before == 0) fail($sformatf("voq %0d dequeue from an empty model queue", v));
          if (delta == 0 && n_before == 1) n_same_single++;
          if (delta == 0 && n_before > 1) n_same_deep++;
          rsp_exp.push_back(vq[v].pop_front().data);
          enq_n[v]--;
          release_cells(cls_of(v), 1);
          if (deq_in_flight[v] == 0) fail($sformatf("voq %0d dequeued without a request", v));
          deq_in_flight[v]--;
        end
        if (delta > 1 || delta < -1) fail($sformatf("voq %0d update jumps by %0d", v, delta));
      end
      enq_view(v, backlog, head_charge);
      if (int'(upd.cells) != enq_n[v] || int'(upd.backlog) != backlog ||
          int'(upd.head_charge) != head_charge) begin
        fail($sformatf("voq %0d update {cells %0d backlog %0d head %0d}, expected {%0d %0d %0d}",
                       v, upd.cells, upd.backlog, upd.head_charge, enq_n[v], backlog,
                       head_charge));
      end
      queued[v] = upd.cells;
      last_upd_cells[v] = upd.cells;
    end
    if (!flush_valid && ev.flush_cells != 0) begin
      if (ev.flush_cells != 1 || drop_due.size() == 0) begin
        fail($sformatf("%0d cells counted as flushed without a flush", ev.flush_cells));
      end else begin
        void'(drop_due.pop_front());
        n_enq_drops++;
      end
    end
    if (drop_due.size() > 0 && drop_due[0] < out_of_reset) fail("dropped cell not counted");

    // admission increments after the clear of a flush
    for (int v = 0; v < NumVoqs; v++) pend[v] += d_pend[v];
    for (int c = 0; c < NumClasses; c++) begin
      priv[c] += d_priv[c];
      shr[c] += d_shr[c];
    end
    shr_total += d_shr_total;
    total += d_total;

    // a return reaches the state one cycle after it is driven
    ret_apply = ret_seen;
    if (ret_apply.voq >= 0) begin
      if (pend[ret_apply.voq] < ret_apply.cells) begin
        fail($sformatf("model: voq %0d returns %0d cells with %0d reserved", ret_apply.voq,
                       ret_apply.cells, pend[ret_apply.voq]));
      end
      pend[ret_apply.voq] -= ret_apply.cells;
      release_cells(cls_of(ret_apply.voq), ret_apply.cells);
      n_returned += ret_apply.cells;
    end
    ret_seen = '{voq: -1, default: 0};
    if (adm_ret_valid) ret_seen = '{voq: int'(adm_ret.voq), cells: int'(adm_ret.cells), due: 0};

    // dequeue answers
    while (deq_issued.size() > 0 && deq_issued[0].t < out_of_reset - DeqLatency) begin
      void'(deq_issued.pop_front());
    end
    if (deq_issued.size() > 0 && deq_issued[0].t == out_of_reset - DeqLatency) begin
      deq_rec_t r;
      r = deq_issued.pop_front();
      if (deq_rsp_valid) begin
        icell_t e;
        if (r.voq < 0) fail("answer to a dequeue inside a flush fence");
        if (rsp_exp.size() == 0) fail("dequeue answer without a model update");
        e = rsp_exp.pop_front();
        if (deq_rsp !== e) begin
          fail($sformatf("voq %0d dequeued cell %0d, expected cell %0d", deq_rsp.voq,
                         deq_rsp.payload[31:0], e.payload[31:0]));
        end
        if (int'(deq_rsp.voq) != r.voq) fail("answer for another VOQ");
        n_dequeued++;
      end else if (r.voq >= 0) begin
        deq_missing.push_back(r);
      end
    end else if (deq_rsp_valid) begin
      fail("dequeue answer at a cycle without a dequeue");
    end
    foreach (deq_missing[i]) begin
      if (deq_missing[i].t < out_of_reset - 16) begin
        fail($sformatf("dequeue of voq %0d at cycle %0d never answered and not fenced",
                       deq_missing[i].voq, deq_missing[i].t));
      end
    end
  endtask

  // DRIVE ONE CYCLE
  task automatic drive_requests();
    for (int i = 0; i < 2; i++) begin
      req_answer[i] = req_prev[i];
      req_prev[i] = req_now[i];
      req_now[i] = '{default: 0};
      if (i == 0 && force_req.valid) begin
        req_now[i] = force_req;
        force_req.valid = 1'b0;
      end else if (init_done && $urandom_range(99) < p_req) begin
        req_now[i].valid = 1'b1;
        req_now[i].voq = $urandom_range(voq_hi, voq_lo);
        req_now[i].cells = $urandom_range(max_req_cells);
      end
      adm_req_valid[i] <= req_now[i].valid;
      adm_req[i] <= '{voq: VoqW'(req_now[i].voq), cells: 7'(req_now[i].cells)};
    end
  endtask

  task automatic drive_returns();
    adm_ret_valid <= 1'b0;
    if (force_ret.voq >= 0) begin
      adm_ret_valid <= 1'b1;
      adm_ret <= '{voq: VoqW'(force_ret.voq), cells: 7'(force_ret.cells)};
      force_ret.voq = -1;
      return;
    end
    foreach (ret_q[i]) begin
      if (ret_q[i].due <= out_of_reset) begin
        adm_ret_valid <= 1'b1;
        adm_ret <= '{voq: VoqW'(ret_q[i].voq), cells: 7'(ret_q[i].cells)};
        ret_q.delete(i);
        return;
      end
    end
  endtask

  task automatic drive_cells();
    if (cell_valid && !cell_ready) return;  // held until accepted
    if (cell_valid && cell_ready) begin
      void'(send_q.pop_front());
      void'(send_ans.pop_front());
    end
    if (send_enable && send_q.size() > 0 && $urandom_range(9) < 8) begin
      cell_valid <= 1'b1;
      cell_in <= send_q[0];
    end else begin
      cell_valid <= 1'b0;
    end
  endtask

  task automatic drive_dequeue();
    int v;
    deq_valid <= 1'b0;
    if (!deq_enable || !init_done || out_of_reset - last_deq < 2) return;
    if ($urandom_range(99) >= p_deq) return;
    v = $urandom_range(NumVoqs - 1);
    for (int k = 0; k < NumVoqs; k++) begin
      int w;
      w = (v + k) % NumVoqs;
      if (last_upd_cells[w] - deq_in_flight[w] > 0) begin
        deq_valid <= 1'b1;
        deq_voq <= VoqW'(w);
        deq_in_flight[w]++;
        deq_issued.push_back('{t: out_of_reset, voq: w});
        last_deq = out_of_reset;
        return;
      end
    end
  endtask

  // Flush notices are awaited for every request; a second one for a VOQ with one pending
  // is still a request of its own.
  task automatic drive_flush(input bit force_sw, input int sw_voq, input bit force_ph,
                             input int ph_dest);
    sw_flush_valid <= 1'b0;
    ph_flush_valid <= 1'b0;
    if (force_sw) begin
      sw_flush_valid <= 1'b1;
      sw_flush_voq <= VoqW'(sw_voq);
      flush_req_count[sw_voq]++;
    end else if (force_ph) begin
      ph_flush_valid <= 1'b1;
      ph_flush_dest <= AdapterW'(ph_dest);
      for (int c = 0; c < NumClasses; c++) flush_req_count[ph_dest*NumClasses+c]++;
    end else if (init_done && $urandom_range(999) < p_flush) begin
      if ($urandom_range(1)) begin
        int v;
        v = $urandom_range(voq_hi, voq_lo);
        sw_flush_valid <= 1'b1;
        sw_flush_voq <= VoqW'(v);
        flush_req_count[v]++;
      end else begin
        int d;
        d = $urandom_range(voq_hi, voq_lo) / NumClasses;
        ph_flush_valid <= 1'b1;
        ph_flush_dest <= AdapterW'(d);
        for (int c = 0; c < NumClasses; c++) flush_req_count[d*NumClasses+c]++;
      end
    end
  endtask

  // The segmenter drops the rest of packets in progress to a flushed VOQ and returns the
  // cells it will not send. Cells admitted in the last 3 cycles may still be sent, as a
  // segmenter that has not yet seen the flush would.
  task automatic segmenter_flush();
    int cut;
    bit keep_recent;
    if (!flush_valid) return;
    cut = 0;
    keep_recent = $urandom_range(1);
    for (int i = send_q.size() - 1; i >= 0; i--) begin
      if (send_q[i].voq == flush_voq && !(i == 0 && cell_valid) &&
          !(keep_recent && send_ans[i] >= out_of_reset - 3)) begin
        send_q.delete(i);
        send_ans.delete(i);
        cut++;
      end
    end
    while (cut > 0) begin
      int n;
      n = (cut > 127) ? 127 : cut;
      ret_q.push_back('{voq: int'(flush_voq), cells: n, due: out_of_reset});
      cut -= n;
    end
  endtask

  task automatic step(input bit force_sw = 1'b0, input int sw_voq = 0,
                      input bit force_ph = 1'b0, input int ph_dest = 0);
    @(posedge clk);
    cyc++;
    if (cyc > MaxCycles) fail("watchdog: test did not finish");
    if (rst_ni) begin
      observe();
      segmenter_flush();
      out_of_reset++;
      drive_requests();
      drive_returns();
      drive_cells();
      drive_dequeue();
      drive_flush(force_sw, sw_voq, force_ph, ph_dest);
    end
  endtask

  task automatic idle_inputs();
    adm_req_valid <= '0;
    adm_req <= '0;
    adm_ret_valid <= 1'b0;
    adm_ret <= '0;
    cell_valid <= 1'b0;
    cell_in <= '0;
    deq_valid <= 1'b0;
    deq_voq <= '0;
    ph_flush_valid <= 1'b0;
    ph_flush_dest <= '0;
    sw_flush_valid <= 1'b0;
    sw_flush_voq <= '0;
  endtask

  // Reset, with an admission request and a cell offered in the first cycle out of reset.
  task automatic do_reset(input int cycles, input bit init_flushes = 1'b0);
    icell_t first_cell;
    rst_ni <= 1'b0;
    idle_inputs();
    repeat (cycles) @(posedge clk);
    model_reset();
    out_of_reset = 0;
    rst_ni <= 1'b1;
    adm_req_valid <= 2'b01;
    adm_req[0] <= '{voq: '0, cells: 7'd1};
    first_cell = '0;
    first_cell.meta.charge = 8'd100;
    first_cell.payload[31:0] = 32'hFFFF_FFFF;
    send_q.push_back(first_cell);
    send_ans.push_back(0);
    cell_valid <= 1'b1;
    cell_in <= first_cell;
    req_now[0] = '{valid: 1'b1, voq: 0, cells: 1, tag: 0, unsent: 0};
    @(posedge clk);
    cyc++;
    if (cell_ready) fail("cell accepted in the first cycle out of reset");
    observe();
    out_of_reset++;
    adm_req_valid <= '0;
    req_answer = req_prev;
    req_prev = req_now;
    req_now[0] = '{default: 0};
    req_now[1] = '{default: 0};
    while (!init_done) begin
      if (init_flushes && out_of_reset == 2) step(1'b1, 1);
      else if (init_flushes && out_of_reset == 4) step(1'b1, NumVoqs - 3);
      else step();
    end
    if (out_of_reset != NumVoqs + 1) begin
      fail($sformatf("init took %0d cycles, expected %0d", out_of_reset, NumVoqs + 1));
    end
  endtask

  // Waits until nothing is in flight and every VOQ is drained.
  task automatic drain(input int limit);
    int left;
    bit busy;
    send_enable = 1'b1;
    deq_enable = 1'b1;
    p_req = 0;
    p_flush = 0;
    p_deq = 100;
    for (int t = 0; t < limit; t++) begin
      step();
      busy = (send_q.size() > 0) || cell_valid || (deq_issued.size() > 0) ||
          (ret_q.size() > 0) || adm_ret_valid || (ret_seen.voq >= 0) || (ret_apply.voq >= 0);
      for (int v = 0; v < NumVoqs; v++) if (vq[v].size() > 0 || flush_req_count[v] > 0) busy = 1;
      if (!busy) begin
        repeat (8) step();
        return;
      end
    end
    left = 0;
    for (int v = 0; v < NumVoqs; v++) left += vq[v].size();
    fail($sformatf("drain: %0d cells and %0d sends left after %0d cycles", left, send_q.size(),
                   limit));
  endtask

  task automatic set_cfg(input int reserve0, input int reserve1, input int shared_limit,
                         input int voq_limit);
    cfg = '0;
    for (int c = 0; c < NumClasses; c++) cfg.class_reserve[c] = '0;
    cfg.class_reserve[0] = (IcellW + 1)'(reserve0);
    cfg.class_reserve[1] = (IcellW + 1)'(reserve1);
    cfg.shared_limit = (IcellW + 1)'(shared_limit);
    cfg.voq_limit = (IcellW + 1)'(voq_limit);
  endtask

  // With the whole buffer free, an admission for every cell must pass.
  task automatic check_no_leak();
    set_cfg(0, 0, IngressCells, IngressCells);
    p_req = 0;
    full_answer_seen = 1'b0;
    force_req = '{valid: 1'b1, voq: voq_lo, cells: FullRequest, tag: 0, unsent: 0};
    repeat (4) step();
    if (!full_answer_seen || !full_answer_ok) fail("full-buffer admission refused: leak");
    drain(4 * IngressCells + 200);
  endtask

  // TESTS
  task automatic test_random(input int cycles);
    p_req = 30;
    max_req_cells = 3;
    p_deq = 60;
    p_flush = 4;
    send_enable = 1'b1;
    deq_enable = 1'b1;
    repeat (cycles) step();
    drain(20000);
  endtask

  task automatic test_same_slot();
    voq_lo = 3;
    voq_hi = 3;
    p_req = 45;
    max_req_cells = 3;
    p_deq = 100;
    p_flush = 0;
    send_enable = 1'b1;
    deq_enable = 1'b1;
    repeat (6000) step();
    drain(4000);
    if (n_same_single == 0 || n_same_deep == 0) begin
      fail($sformatf("same-slot cases not reached: single %0d deep %0d", n_same_single,
                     n_same_deep));
    end
  endtask

  task automatic test_exhaust();
    int stored;
    p_partial = 0;
    set_cfg(0, 0, IngressCells, IngressCells);
    for (int round = 0; round < 3; round++) begin
      p_req = 40;
      max_req_cells = 4;
      p_deq = 0;
      p_flush = 0;
      send_enable = 1'b1;
      deq_enable = 1'b0;
      repeat (800) step();
      p_req = 0;
      repeat (100) step();
      stored = 0;
      for (int v = 0; v < NumVoqs; v++) stored += last_upd_cells[v];
      if (stored != IngressCells) begin
        fail($sformatf("round %0d: %0d cells stored after filling, expected %0d", round, stored,
                       IngressCells));
      end
      if (send_q.size() != 0) fail("cells left unsent with the buffer full");
      p_req = 50;
      repeat (200) step();
      drain(4 * IngressCells + 500);
    end
    if (n_drops[0] + n_drops[1] == 0) fail("a full buffer refused nothing");
  endtask

  task automatic test_taildrop();
    set_cfg(4, 4, 16, 6);
    p_req = 35;
    max_req_cells = 3;
    p_deq = 25;
    p_flush = 0;
    send_enable = 1'b1;
    deq_enable = 1'b1;
    repeat (8000) step();
    drain(20000);
    for (int c = 0; c < NumClasses; c++) begin
      if (n_drops[c] == 0) fail($sformatf("class %0d saw no tail drop", c));
    end
  endtask

  task automatic test_reserve();
    int stored_cls[NumClasses];
    p_partial = 0;
    // class 0 keeps 16 cells of its own, class 1 has only the shared 24
    set_cfg(16, 0, 24, IngressCells);
    p_req = 40;
    max_req_cells = 3;
    p_deq = 0;
    p_flush = 0;
    send_enable = 1'b1;
    deq_enable = 1'b0;
    voq_lo = 1;
    voq_hi = 1;
    repeat (600) step();
    voq_lo = 0;
    voq_hi = NumVoqs - 1;
    repeat (1200) step();
    p_req = 0;
    repeat (100) step();
    stored_cls = '{default: 0};
    for (int v = 0; v < NumVoqs; v++) stored_cls[cls_of(v)] += last_upd_cells[v];
    if (stored_cls[1] > 24) fail($sformatf("class 1 holds %0d cells over the shared pool",
                                           stored_cls[1]));
    if (stored_cls[0] < 16) fail($sformatf("class 0 holds %0d cells, below its reserve",
                                           stored_cls[0]));
    if (stored_cls[0] + stored_cls[1] != 40) begin
      fail($sformatf("%0d cells stored, reserve and pool allow 40",
                     stored_cls[0] + stored_cls[1]));
    end
    drain(4000);
  endtask

  task automatic test_flush_progress();
    int v;
    v = 5;
    voq_lo = v;
    voq_hi = v;
    set_cfg(0, 0, IngressCells, IngressCells);
    for (int round = 0; round < 40; round++) begin
      p_req = 0;
      p_deq = 50;
      send_enable = 1'b1;
      deq_enable = 1'b1;
      force_req = '{valid: 1'b1, voq: v, cells: 6, tag: 0, unsent: 0};
      step();
      repeat ($urandom_range(2, 12)) step();
      step(1'b1, v);
      repeat (30) step();
      if (flush_req_count[v] != 0) fail("flush of a VOQ with a packet in progress not announced");
      drain(2000);
    end
    if (n_flushed_cells == 0) fail("no flush removed a cell");
    voq_lo = 0;
    voq_hi = NumVoqs - 1;
    check_no_leak();
  endtask

  task automatic test_ph_flush();
    p_req = 30;
    max_req_cells = 3;
    p_deq = 40;
    p_flush = 0;
    send_enable = 1'b1;
    deq_enable = 1'b1;
    for (int round = 0; round < 20; round++) begin
      repeat ($urandom_range(50, 200)) step();
      step(1'b0, 0, 1'b1, $urandom_range(NumAdapters - 1));
      if ($urandom_range(1)) step(1'b1, $urandom_range(NumVoqs - 1));
    end
    drain(20000);
    check_no_leak();
  endtask

  task automatic test_reset_mid();
    for (int round = 0; round < 4; round++) begin
      p_req = 35;
      max_req_cells = 3;
      p_deq = 60;
      p_flush = 5;
      send_enable = 1'b1;
      deq_enable = 1'b1;
      repeat ($urandom_range(300, 1500)) step();
      do_reset($urandom_range(1, 5));
    end
    test_random(2000);
    check_no_leak();
  endtask

  // A cell sent with no reservation into a full buffer is dropped and counted once, and
  // the buffer keeps its cells and accounting.
  task automatic test_unreserved_drop();
    int stored;
    icell_t nc;
    p_partial = 0;
    set_cfg(0, 0, IngressCells, IngressCells);
    p_req = 40;
    max_req_cells = 4;
    p_deq = 0;
    p_flush = 0;
    send_enable = 1'b1;
    deq_enable = 1'b0;
    repeat (800) step();
    p_req = 0;
    repeat (100) step();
    stored = 0;
    for (int v = 0; v < NumVoqs; v++) stored += last_upd_cells[v];
    if (stored != IngressCells) fail($sformatf("%0d cells stored, expected %0d", stored,
                                               IngressCells));
    for (int k = 0; k < 3; k++) begin
      nc = '0;
      nc.payload[31:0] = next_cell_id;
      nc.voq = VoqW'(2 * k + 1);
      nc.meta.fill = 8'(PayloadBytes);
      nc.meta.charge = 8'(PayloadBytes);
      drop_ids[next_cell_id] = 1'b1;
      next_cell_id++;
      send_q.push_back(nc);
      send_ans.push_back(out_of_reset);
    end
    repeat (40) step();
    if (n_enq_drops != 3) fail($sformatf("%0d unreserved cells dropped, expected 3", n_enq_drops));
    stored = 0;
    for (int v = 0; v < NumVoqs; v++) stored += last_upd_cells[v];
    if (stored != IngressCells) fail($sformatf("%0d cells stored after the drops", stored));
    drain(4 * IngressCells + 500);
    check_no_leak();
  endtask

  // Two software flushes written during the init walk wait and are announced in order,
  // one slot apart, once the walk ends.
  task automatic test_init_flush();
    longint start;
    do_reset(3, 1'b1);
    start = out_of_reset;
    repeat (14) step();
    if (flush_log.size() != 2 || flush_log[0] != 1 || flush_log[1] != NumVoqs - 3) begin
      fail($sformatf("%0d flush notices within 14 cycles of init", flush_log.size()));
    end
    if (last_flush - start > 12) fail($sformatf("second flush %0d cycles after init",
                                                last_flush - start));
    test_random(2000);
    check_no_leak();
  endtask

  task automatic request(input int voq, input int cells, input int tag, input bit unsent = 1'b0);
    force_req = '{valid: 1'b1, voq: voq, cells: cells, tag: tag, unsent: unsent};
  endtask

  task automatic expect_answer(input int tag, input bit ok, input string what);
    if (!answers.exists(tag)) fail($sformatf("%s: no answer", what));
    if (answers[tag] != ok) fail($sformatf("%s: answer %0d, expected %0d", what, answers[tag], ok));
  endtask

  // Requests made a few cycles either side of a flush of their VOQ keep their reservation;
  // the segmenter returns the cells it cuts, and nothing leaks.
  task automatic test_flush_race();
    int v;
    int tag;
    longint req_cycle[int];
    bit offset_seen[4];
    v = 6;
    voq_lo = v;
    voq_hi = v;
    set_cfg(0, 0, IngressCells, 10);
    p_partial = 0;
    p_req = 0;
    p_flush = 0;
    tag = 1;
    offset_seen = '{default: 0};
    for (int round = 0; round < 24; round++) begin
      longint flush_at;
      p_deq = 40;
      send_enable = 1'b1;
      deq_enable = 1'b1;
      request(v, 2, 0);
      step();
      repeat ($urandom_range(2, 6)) step();
      step(1'b1, v);
      last_flush = -1;
      for (int k = 0; k < 12; k++) begin
        request(v, 1, tag);
        step();
        req_cycle[tag] = out_of_reset;
        tag++;
      end
      repeat (6) step();
      flush_at = last_flush;
      if (flush_at < 0) fail("flush not announced");
      foreach (req_cycle[t]) begin
        longint d;
        d = flush_at - req_cycle[t];
        if (d >= 0 && d <= 3 && answers.exists(t) && answers[t] == 1) offset_seen[d] = 1'b1;
      end
      req_cycle.delete();
      drain(2000);
    end
    foreach (offset_seen[d]) begin
      if (!offset_seen[d]) fail($sformatf("no admitted request %0d cycles before a flush", d));
    end
    if (n_returned == 0) fail("no cell returned");
    voq_lo = 0;
    voq_hi = NumVoqs - 1;
    check_no_leak();
  endtask

  // Returns into a class at its limit, checked against fixed answers. Class 0 keeps 4
  // cells of its own and shares a pool of 8 with class 1.
  task automatic test_return_limit();
    int v;
    int w;
    int x;
    v = 2;  // class 0
    w = 4;  // class 0
    x = 3;  // class 1
    drain(500);
    set_cfg(4, 4, 8, IngressCells);
    p_partial = 0;
    p_req = 0;
    p_flush = 0;
    p_deq = 0;
    send_enable = 1'b0;
    deq_enable = 1'b0;
    request(v, 12, 1, 1'b1);
    repeat (4) step();
    expect_answer(1, 1'b1, "class 0 takes its reserve and the pool");
    request(w, 1, 2, 1'b1);
    repeat (4) step();
    expect_answer(2, 1'b0, "class 0 over its limit");

    // a request in the cycle of a return is decided before it lands, one a cycle later after
    force_ret = '{voq: v, cells: 5, due: 0};
    request(w, 5, 3, 1'b1);
    step();
    request(w, 5, 4, 1'b1);
    step();
    request(w, 1, 5, 1'b1);
    repeat (4) step();
    expect_answer(3, 1'b0, "request in the cycle of the return");
    expect_answer(4, 1'b1, "request after the return");
    expect_answer(5, 1'b0, "class 0 back at its limit");

    // returned cells leave the shared pool first, which class 1 can then use
    force_ret = '{voq: v, cells: 7, due: 0};
    repeat (3) step();
    request(x, 12, 6, 1'b1);
    repeat (4) step();
    expect_answer(6, 1'b0, "class 1 beyond its reserve and the pool left");
    request(x, 11, 7, 1'b1);
    repeat (4) step();
    expect_answer(7, 1'b1, "class 1 with its reserve and the pool left");
    request(w, 1, 8, 1'b1);
    repeat (4) step();
    expect_answer(8, 1'b0, "pool taken by class 1");

    // a return of part of a reservation, then the rest
    force_ret = '{voq: x, cells: 10, due: 0};
    step();
    force_ret = '{voq: w, cells: 5, due: 0};
    step();
    force_ret = '{voq: x, cells: 1, due: 0};
    repeat (4) step();
    send_enable = 1'b1;
    deq_enable = 1'b1;
    drain(2000);
    check_no_leak();
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    cyc = 0;
    next_cell_id = 0;
    n_accepted = 0;
    n_dequeued = 0;
    n_flushed_cells = 0;
    n_flushes = 0;
    n_admitted = 0;
    n_same_single = 0;
    n_same_deep = 0;
    n_missing_ok = 0;
    n_enq_drops = 0;
    n_returned = 0;
    last_flush = -1;
    p_partial = 20;
    force_ret = '{voq: -1, default: 0};
    foreach (n_drops[c]) n_drops[c] = 0;
    force_req = '{default: 0};
    voq_lo = 0;
    voq_hi = NumVoqs - 1;
    p_req = 0;
    max_req_cells = 3;
    p_deq = 0;
    p_flush = 0;
    send_enable = 1'b0;
    deq_enable = 1'b0;
    set_cfg(8, 8, 40, 20);
    rst_ni = 1'b0;
    idle_inputs();
    do_reset(4);

    case (test_name)
      "random": test_random(20000);
      "same_slot": test_same_slot();
      "exhaust": test_exhaust();
      "taildrop": test_taildrop();
      "reserve": test_reserve();
      "flush_progress": test_flush_progress();
      "ph_flush": test_ph_flush();
      "reset_mid": test_reset_mid();
      "flush_race": test_flush_race();
      "return_limit": test_return_limit();
      "unreserved_drop": test_unreserved_drop();
      "init_flush": test_init_flush();
      default: fail({"unknown test ", test_name});
    endcase

    $display("accepted %0d dequeued %0d admitted %0d flushes %0d flushed cells %0d",
             n_accepted, n_dequeued, n_admitted, n_flushes, n_flushed_cells);
    $display("returned cells %0d", n_returned);
    $display("same-slot single %0d deep %0d, fenced dequeues %0d, tail drops %0d/%0d",
             n_same_single, n_same_deep, n_missing_ok, n_drops[0], n_drops[1]);
    $display("unreserved cells dropped %0d", n_enq_drops);
    if (n_dequeued == 0 && test_name != "exhaust") fail("nothing was dequeued");
    $display("TEST PASSED");
    $finish;
  end

endmodule
