module tb_resync;
  import chb_pkg::*;

  localparam int unsigned Nodes = 2;
  localparam int unsigned Quiet = 400;
  localparam int unsigned GrantShift = 11;
  localparam int unsigned OpLatency = 2;

  logic clk_i = 1'b0;
  logic [Nodes-1:0] rst_n = '0;
  always #5 clk_i = ~clk_i;

  glb_cfg_t glb;
  int unsigned adapter_count = Nodes;
  assign glb = '{enable: 1'b1, adapter_count: 9'(adapter_count)};

  // DUT PORTS
  logic rx_valid[Nodes];
  ctrl_msg_t rx_msg[Nodes];
  logic pend_valid[Nodes];
  logic [AdapterW-1:0] pend_dest[Nodes];
  logic rd_valid[Nodes];
  logic [AdapterW-1:0] rd_dest[Nodes];
  logic msg_valid[Nodes];
  logic msg_last[Nodes];
  ctrl_msg_t msg[Nodes];
  logic [NumAdapters-1:0] synced[Nodes];
  logic rc_valid[Nodes];
  logic rc_ready[Nodes];
  rsy_credit_op_t rc_op[Nodes];
  logic rc_res_valid[Nodes];
  rsy_credit_res_t rc_res[Nodes];
  logic ec_valid[Nodes];
  logic ec_ready[Nodes];
  rsy_egress_op_t ec_op[Nodes];
  logic ec_res_valid[Nodes];
  rsy_egress_res_t ec_res[Nodes];
  logic rl_valid[Nodes];
  logic rl_ready[Nodes];
  rsy_release_op_t rl_op[Nodes];
  logic rl_res_valid[Nodes];
  logic [SeqW-1:0] rl_done_next[Nodes];
  logic fl_valid[Nodes];
  logic fl_ready[Nodes];
  rsq_flush_t fl[Nodes];
  logic served[Nodes];
  logic adopted[Nodes];
  logic ignored[Nodes];
  logic silent[Nodes];
  logic far[Nodes];
  logic far_valid[Nodes] = '{default: 1'b0};
  logic [AdapterW-1:0] far_src[Nodes] = '{default: '0};
  logic [ClassW-1:0] far_cls[Nodes] = '{default: '0};
  logic class_busy[Nodes];
  logic [AdapterW-1:0] class_src[Nodes];
  logic [ClassW-1:0] class_cls[Nodes];
  int unsigned far_count = 0;

  always @(posedge clk_i) if (rst_n[0] && far[0] === 1'b1) far_count++;
  logic [NumAdapters-1:0] src_busy[Nodes];
  int unsigned silent_time = 0;

  for (genvar n = 0; n < Nodes; n++) begin : g_node
    chb_ctrl_resync u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n[n]),
      .glb_i         (glb),
      .quiet_i       (16'(Quiet)),
      .silent_time_i (20'(silent_time)),
      .self_id_i     (AdapterIdW'(n)),
      .heard_valid_i (rx_valid[n]),
      .heard_src_i   (AdapterW'(rx_msg[n].sender)),
      .src_busy_i    (src_busy[n]),
      .far_valid_i   (far_valid[n]),
      .far_src_i     (far_src[n]),
      .far_cls_i     (far_cls[n]),
      .class_busy_o  (class_busy[n]),
      .class_src_o   (class_src[n]),
      .class_cls_o   (class_cls[n]),
      .rx_valid_i    (rx_valid[n]),
      .rx_msg_i      (rx_msg[n]),
      .pend_valid_o  (pend_valid[n]),
      .pend_dest_o   (pend_dest[n]),
      .rd_valid_i    (rd_valid[n]),
      .rd_dest_i     (rd_dest[n]),
      .msg_valid_o   (msg_valid[n]),
      .msg_last_o    (msg_last[n]),
      .msg_o         (msg[n]),
      .pair_synced_o (synced[n]),
      .rc_valid_o    (rc_valid[n]),
      .rc_ready_i    (rc_ready[n]),
      .rc_op_o       (rc_op[n]),
      .rc_res_valid_i(rc_res_valid[n]),
      .rc_res_i      (rc_res[n]),
      .ec_valid_o    (ec_valid[n]),
      .ec_ready_i    (ec_ready[n]),
      .ec_op_o       (ec_op[n]),
      .ec_res_valid_i(ec_res_valid[n]),
      .ec_res_i      (ec_res[n]),
      .rl_valid_o    (rl_valid[n]),
      .rl_ready_i    (rl_ready[n]),
      .rl_op_o       (rl_op[n]),
      .rl_res_valid_i(rl_res_valid[n]),
      .rl_done_next_i(rl_done_next[n]),
      .fl_valid_o    (fl_valid[n]),
      .fl_ready_i    (fl_ready[n]),
      .fl_o          (fl[n]),
      .served_o      (served[n]),
      .adopted_o     (adopted[n]),
      .ignored_o     (ignored[n]),
      .silent_o      (silent[n]),
      .far_o         (far[n])
    );
  end

  // MODEL OF THE CREDIT UNITS AND THE RESEQUENCER CONTEXTS
  // Counts of node n toward its peer, per class. The ingress side holds credit and the
  // counts of the VOQ to the peer, the egress side the counts of the context from it.
  typedef struct {
    longint unsigned seq;  // next send sequence, 14 bits
    longint unsigned applied;  // grants applied, 21 bits
    longint unsigned cum;  // credit_cum, 32 bits
    longint unsigned credit;
    longint unsigned report_seq;
    int unsigned tokens;
    longint unsigned issued;  // grants issued to the peer, 21 bits
    longint unsigned kept_seq;  // report_seq of the last report kept
    longint unsigned kept_next;  // next_seq of the last report kept
    longint unsigned kept_cum;  // credit_cum of the last report kept
    longint unsigned released;
    longint unsigned done_next;  // resequencer next expected
    longint unsigned skip_to;
    bit skipping;
    bit settle;  // kept report not yet released
  } side_t;

  side_t side[Nodes][NumClasses];
  int unsigned adopt_open[Nodes];  // adoptions taken by the model and not yet reported
  int unsigned adopt_events[Nodes];
  int unsigned errors = 0;
  longint unsigned now = 0;

  function automatic bit ahead(longint unsigned a, longint unsigned b);
    longint unsigned d;
    d = (a - b) & 16'h3FFF;
    return d != 0 && d <= SeqWindow;
  endfunction

  function automatic side_t fresh_side();
    side_t s;
    s = '{default: 0};
    return s;
  endfunction

  task automatic model_reset(input int unsigned n);
    for (int c = 0; c < NumClasses; c++) side[n][c] = fresh_side();
    adopt_open[n] = 0;
    for (int c = 0; c < NumClasses; c++) last_busy[n][c] = 0;
  endtask

  // Operation results come back OpLatency cycles after the op is taken.
  typedef struct {
    longint unsigned due;
    int unsigned kind;  // 0 credit, 1 egress, 2 release
    rsy_credit_res_t rc;
    rsy_egress_res_t ec;
    logic [SeqW-1:0] done_next;
  } result_t;

  result_t results[Nodes][$];
  bit hold_tokens = 1'b0;  // dequeue tokens stay out
  int unsigned busy_serves = 0;  // serves the model answered busy
  longint unsigned last_busy[Nodes][NumClasses];
  int unsigned op_ready_permille = 700;
  int unsigned flush_ready_permille = 500;

  function automatic int unsigned cls_of(input logic [VoqW-1:0] v);
    return int'(v[ClassW-1:0]);
  endfunction

  // CONTROL CHANNEL
  // Each message travels alone, with its own delay, and may be lost or duplicated.
  typedef struct {
    longint unsigned due;
    int unsigned dest;
    ctrl_msg_t m;
  } flight_t;

  flight_t flight[$];
  int unsigned loss_permille = 0;
  int unsigned dup_permille = 0;
  int unsigned delay_min = 5;
  int unsigned delay_max = 60;
  int unsigned drop_next_answer = 0;  // directed loss of answers
  int unsigned hold_commits = 0;  // commits held back for a late delivery
  flight_t held[$];
  int unsigned sent_msgs = 0;
  bit verbose = 0;

  function automatic void launch(input int unsigned dest, input ctrl_msg_t m);
    flight_t f;
    int unsigned copies;
    resync_body_t b;
    b = resync_body_t'(m.body);
    copies = ($urandom_range(0, 999) < dup_permille) ? 2 : 1;
    if (m.mtype == MsgResyncAck && drop_next_answer != 0) begin
      drop_next_answer--;
      return;
    end
    for (int k = 0; k < int'(copies); k++) begin
      if ($urandom_range(0, 999) < loss_permille) continue;
      f.due = now + longint'($urandom_range(delay_min, delay_max));
      f.dest = dest;
      f.m = m;
      if (m.mtype == MsgResyncReq && b.step == StepCommit && hold_commits != 0 && k == 0 &&
          copies == 1) begin
        hold_commits--;
        held.push_back(f);
        flight.push_back(f);
        continue;
      end
      flight.push_back(f);
    end
  endfunction

  // TRANSMIT SIDE OF EACH NODE
  bit pend_set[Nodes][NumAdapters];
  bit streaming[Nodes];
  logic [AdapterW-1:0] stream_dest[Nodes];

  // SCRIPTED PEERS
  // In the many test node 0 runs alone, and the testbench plays every other adapter below
  // adapter_count as a responder: an offer for each hello, and for a commit of its offer one
  // answer per class, with answer cells of different peers at least answer_gap cycles
  // apart. The credit units and contexts of node 0 toward each peer are modelled in mside.
  bit many = 1'b0;
  int unsigned answer_gap = 16;
  longint unsigned answer_next = 0;
  resync_answer_t peer_answer[NumAdapters][NumClasses];
  side_t mside[NumAdapters][NumClasses];
  int unsigned hellos_to[NumAdapters];
  int unsigned commits_to[NumAdapters];

  function automatic logic [EpochW-1:0] peer_epoch(input int unsigned p);
    return EpochW'(1 + p % 15);
  endfunction

  function automatic ctrl_msg_t peer_msg(input int unsigned p, input msg_type_e t,
                                         input int unsigned c, input logic [112:0] body);
    ctrl_msg_t m;
    m = '0;
    m.mtype = t;
    m.sender = AdapterIdW'(p);
    m.cls = ClassIdW'(c);
    m.body = body;
    return m;
  endfunction

  function automatic void peer_rx(input int unsigned p, input ctrl_msg_t m);
    resync_body_t b;
    resync_body_t offer;
    flight_t f;
    longint unsigned start;
    b = resync_body_t'(m.body);
    if (m.mtype != MsgResyncReq || p == 0 || p >= adapter_count) begin
      errors++;
      $error("node 0 sent message type %0d to adapter %0d", m.mtype, p);
      return;
    end
    f.dest = 0;
    if (b.step == StepHello) begin
      hellos_to[p]++;
      offer = '0;
      offer.step = StepOffer;
      offer.epoch = peer_epoch(p);
      f.due = now + 20;
      f.m = peer_msg(p, MsgResyncReq, 0, offer);
      flight.push_back(f);
    end else if (b.step == StepCommit && !b.single) begin
      commits_to[p]++;
      if (b.epoch != peer_epoch(p)) begin
        errors++;
        $error("node 0 committed to epoch %0d of adapter %0d, offered %0d", b.epoch, p,
               peer_epoch(p));
        return;
      end
      start = (now + 40 > answer_next) ? now + 40 : answer_next;
      answer_next = start + answer_gap;
      for (int c = 0; c < NumClasses; c++) begin
        f.due = start + longint'(c);
        f.m = peer_msg(p, MsgResyncAck, c, peer_answer[p][c]);
        flight.push_back(f);
      end
    end
  endfunction

  // Node 0's operations toward the scripted peers. An adoption sets the counts of the
  // answer, and a flush moves the context at once, as it does with nothing stored.
  task automatic peer_ops(input int unsigned n);
    if (rc_valid[n] && rc_ready[n]) begin
      result_t r;
      int unsigned p, c;
      p = int'(rc_op[n].voq >> ClassW);
      c = cls_of(rc_op[n].voq);
      r = '{default: 0};
      r.due = now + OpLatency;
      r.kind = 0;
      if (rc_op[n].op == RsyAdopt) begin
        mside[p][c].credit = 0;
        mside[p][c].applied = rc_op[n].grant_cum;
        mside[p][c].cum = (longint'(rc_op[n].grant_cum) << GrantShift) & 32'hFFFF_FFFF;
        mside[p][c].seq = rc_op[n].seq;
        mside[p][c].report_seq = rc_op[n].report_seq;
      end else begin
        errors++;
        $error("node 0 ran credit op %0d toward adapter %0d, which never asked", rc_op[n].op, p);
      end
      r.rc.seq = SeqW'(mside[p][c].seq);
      r.rc.credit_cum = 32'(mside[p][c].cum);
      r.rc.report_seq = 16'(mside[p][c].report_seq);
      results[n].push_back(r);
    end
    if (ec_valid[n] && ec_ready[n]) begin
      result_t r;
      int unsigned p, c;
      p = int'(ec_op[n].ctx >> ClassW);
      c = cls_of(ec_op[n].ctx);
      r = '{default: 0};
      r.due = now + OpLatency;
      r.kind = 1;
      if (ec_op[n].op == RsyAdopt) begin
        adopt_open[n]++;
        mside[p][c].issued = ec_op[n].issued;
        mside[p][c].kept_seq = ec_op[n].report_seq;
        mside[p][c].kept_next = ec_op[n].next;
      end else begin
        errors++;
        $error("node 0 ran egress op %0d toward adapter %0d, which never asked", ec_op[n].op, p);
      end
      r.ec.issued = GrantCumW'(mside[p][c].issued);
      r.ec.report_seq = 16'(mside[p][c].kept_seq);
      r.ec.next = SeqW'(mside[p][c].kept_next);
      results[n].push_back(r);
    end
    if (rl_valid[n] && rl_ready[n]) begin
      result_t r;
      int unsigned p, c;
      p = int'(rl_op[n].ctx >> ClassW);
      c = cls_of(rl_op[n].ctx);
      r = '{default: 0};
      r.due = now + OpLatency;
      r.kind = 2;
      if (rl_op[n].set) mside[p][c].released = rl_op[n].released;
      r.done_next = SeqW'(mside[p][c].done_next);
      results[n].push_back(r);
    end
    if (fl_valid[n] && fl_ready[n]) begin
      int unsigned p, c;
      p = int'(fl[n].ctx >> ClassW);
      c = cls_of(fl[n].ctx);
      if (ahead(fl[n].seq, mside[p][c].done_next)) mside[p][c].done_next = fl[n].seq;
    end
  endtask

  // CYCLE WORK
  task automatic edge_work();
    now++;
    for (int n = 0; n < Nodes; n++) begin
      // A node in reset is left alone, and its outputs are not read.
      if (!rst_n[n]) begin
        rd_valid[n] <= 1'b0;
        rc_res_valid[n] <= 1'b0;
        ec_res_valid[n] <= 1'b0;
        rl_res_valid[n] <= 1'b0;
        continue;
      end

      // pends and reads
      if (pend_valid[n]) pend_set[n][pend_dest[n]] = 1'b1;
      if (msg_valid[n] && msg[n].mtype != MsgNone) begin
        sent_msgs++;
        if (int'(msg[n].sender) != n) begin
          errors++;
          $error("node %0d sent a message with sender %0d", n, msg[n].sender);
        end
        if (many) peer_rx(int'(stream_dest[n]), msg[n]);
        else launch(1 - n, msg[n]);
      end
      if (msg_valid[n] && msg_last[n]) streaming[n] = 1'b0;
      rd_valid[n] <= 1'b0;
      if (!streaming[n] && !rd_valid[n]) begin
        for (int d = 0; d < NumAdapters; d++) begin
          if (pend_set[n][d]) begin
            pend_set[n][d] = 1'b0;
            rd_valid[n] <= 1'b1;
            rd_dest[n] <= AdapterW'(d);
            stream_dest[n] = AdapterW'(d);
            streaming[n] = 1'b1;
            break;
          end
        end
      end

      if (many) begin
        peer_ops(n);
      end else begin
        // operations taken this cycle
        if (rc_valid[n] && rc_ready[n]) begin
          result_t r;
          side_t s;
          int unsigned c;
          c = cls_of(rc_op[n].voq);
          s = side[n][c];
          r = '{default: 0};
          r.due = now + OpLatency;
          r.kind = 0;
          r.rc.busy = (rc_op[n].op != RsyRead) && s.tokens != 0;
          // A serve or adoption that found tokens out is tried again 16 cycles later.
          if (rc_op[n].op != RsyRead && last_busy[n][c] != 0 && now - last_busy[n][c] < 16) begin
            errors++;
            $error("node %0d class %0d credit op %0d cycles after a busy one", n, c,
                   now - last_busy[n][c]);
          end
          last_busy[n][c] = r.rc.busy ? now : 0;
          if (r.rc.busy && rc_op[n].op inside {RsyServe, RsyServeSkip}) busy_serves++;
          if (!r.rc.busy && rc_op[n].op inside {RsyServe, RsyServeSkip}) begin
            s.cum = (s.cum + s.credit) & 32'hFFFF_FFFF;
            s.credit = 0;
          end
          if (!r.rc.busy && rc_op[n].op == RsyServeSkip) s.seq = (s.seq + 1) & 16'h3FFF;
          if (n == 1 && granting && !r.rc.busy && rc_op[n].op inside {RsyServe, RsyServeSkip})
            src_served[c] = 1'b1;
          if (!r.rc.busy && rc_op[n].op == RsyAdopt) begin
            s.credit = 0;
            s.applied = rc_op[n].grant_cum;
            s.cum = (longint'(rc_op[n].grant_cum) << GrantShift) & 32'hFFFF_FFFF;
            s.seq = rc_op[n].seq;
            s.report_seq = rc_op[n].report_seq;
          end
          side[n][c] = s;
          r.rc.seq = SeqW'(s.seq);
          r.rc.credit_cum = 32'(s.cum);
          r.rc.report_seq = 16'(s.report_seq);
          results[n].push_back(r);
        end
        if (ec_valid[n] && ec_ready[n]) begin
          result_t r;
          side_t s;
          int unsigned c;
          c = cls_of(ec_op[n].ctx);
          s = side[n][c];
          r = '{default: 0};
          r.due = now + OpLatency;
          r.kind = 1;
          if (ec_op[n].op != RsyRead) s.settle = 1'b1;
          if (n == 0 && ec_op[n].op != RsyRead) grant_stop[c] = 1'b1;
          if (ec_op[n].op == RsyServe) s.kept_cum = (s.issued << GrantShift) & 32'hFFFF_FFFF;
          if (ec_op[n].op == RsyAdopt) begin
            adopt_open[n]++;
            s.issued = ec_op[n].issued;
            s.kept_seq = ec_op[n].report_seq;
            s.kept_next = ec_op[n].next;
            s.kept_cum = (longint'(ec_op[n].issued) << GrantShift) & 32'hFFFF_FFFF;
          end
          side[n][c] = s;
          if (verbose) $display("%0d node %0d egress op %0d ctx %0d issued %0h", now, n, ec_op[n].op, ec_op[n].ctx, s.issued);
          r.ec.issued = GrantCumW'(s.issued);
          r.ec.report_seq = 16'(s.kept_seq);
          r.ec.next = SeqW'(s.kept_next);
          results[n].push_back(r);
        end
        if (rl_valid[n] && rl_ready[n]) begin
          result_t r;
          int unsigned c;
          c = cls_of(rl_op[n].ctx);
          r = '{default: 0};
          r.due = now + OpLatency;
          r.kind = 2;
          if (rl_op[n].set) side[n][c].released = rl_op[n].released;
          if (verbose) $display("%0d node %0d release op set %0d ctx %0d released %0h", now, n, rl_op[n].set, rl_op[n].ctx, rl_op[n].released);
          r.done_next = SeqW'(side[n][c].done_next);
          results[n].push_back(r);
        end
        if (fl_valid[n] && fl_ready[n]) begin
          int unsigned c;
          c = cls_of(fl[n].ctx);
          if (AdapterW'(fl[n].ctx >> ClassW) != AdapterW'(1 - n)) begin
            errors++;
            $error("node %0d flushed a context of adapter %0d", n, fl[n].ctx >> ClassW);
          end
          if (ahead(fl[n].seq, side[n][c].done_next)) begin
            if (!side[n][c].skipping || ahead(fl[n].seq, side[n][c].skip_to)) begin
              side[n][c].skip_to = fl[n].seq;
            end
            side[n][c].skipping = 1'b1;
          end
        end

      end

      // results due
      rc_res_valid[n] <= 1'b0;
      ec_res_valid[n] <= 1'b0;
      rl_res_valid[n] <= 1'b0;
      if (results[n].size() != 0 && results[n][0].due <= now) begin
        result_t r;
        r = results[n].pop_front();
        unique case (r.kind)
          0: begin
            rc_res_valid[n] <= 1'b1;
            rc_res[n] <= r.rc;
          end
          1: begin
            ec_res_valid[n] <= 1'b1;
            ec_res[n] <= r.ec;
          end
          default: begin
            rl_res_valid[n] <= 1'b1;
            rl_done_next[n] <= r.done_next;
          end
        endcase
      end
      rc_ready[n] <= $urandom_range(0, 999) < op_ready_permille;
      ec_ready[n] <= $urandom_range(0, 999) < op_ready_permille;
      rl_ready[n] <= $urandom_range(0, 999) < op_ready_permille;
      fl_ready[n] <= $urandom_range(0, 999) < flush_ready_permille;

      // the skip cascade moves one sequence number a cycle; a served reservation is
      // released once the context reaches the kept report
      for (int c = 0; c < NumClasses; c++) begin
        if (side[n][c].skipping) begin
          side[n][c].done_next = (side[n][c].done_next + 1) & 16'h3FFF;
          if (side[n][c].done_next == side[n][c].skip_to) side[n][c].skipping = 1'b0;
        end
        if (side[n][c].settle && !ahead(side[n][c].kept_next, side[n][c].done_next) &&
            ((side[n][c].kept_cum - side[n][c].released) & 32'hFFFF_FFFF) != 0 &&
            ((side[n][c].kept_cum - side[n][c].released) & 32'hFFFF_FFFF) < 32'h8000_0000)
        begin
          side[n][c].released = side[n][c].kept_cum;
          if (verbose) $display("%0d node %0d class %0d released %0h", now, n, c, side[n][c].kept_cum);
        end
        if (side[n][c].settle && !ahead(side[n][c].kept_next, side[n][c].done_next))
          side[n][c].settle = 1'b0;
        // dequeue tokens depart now and then
        if (side[n][c].tokens != 0 && !hold_tokens && $urandom_range(0, 99) == 0)
          side[n][c].tokens--;
      end
    end

    // deliveries, one message per node and cycle
    for (int n = 0; n < Nodes; n++) begin
      int idx;
      rx_valid[n] <= 1'b0;
      idx = -1;
      foreach (flight[i]) begin
        if (flight[i].dest == n && flight[i].due <= now) begin
          idx = i;
          break;
        end
      end
      if (idx >= 0) begin
        rx_valid[n] <= rst_n[n];
        rx_msg[n] <= flight[idx].m;
        flight.delete(idx);
      end
    end
  endtask

  // Every adoption event ends exactly one adoption that the model took, and comes only
  // after the model has taken its egress op.
  always @(posedge clk_i) begin
    for (int n = 0; n < Nodes; n++) begin
      if (rst_n[n] && adopted[n]) begin
        adopt_events[n]++;
        if (adopt_open[n] == 0) begin
          errors++;
          $error("node %0d reported an adoption that the model did not take", n);
        end else begin
          adopt_open[n]--;
        end
      end
    end
  end

  // A serve of a pair whose requester has finished its resync would reset a finished pair.
  // A class commit is served while both ends stay synchronized.
  bit class_commit_seen[Nodes] = '{default: 1'b0};

  always @(posedge clk_i) begin
    for (int n = 0; n < Nodes; n++) begin
      resync_body_t body;
      body = resync_body_t'(rx_msg[n].body);
      if (rx_valid[n] && rx_msg[n].mtype == MsgResyncReq) class_commit_seen[n] = body.single;
      if (rst_n[n] && rst_n[1-n] && served[n] && synced[1-n][n] && now > 2 &&
          !class_commit_seen[n]) begin
        errors++;
        $error("node %0d served a commit of node %0d, which had finished its resync", n, 1 - n);
      end
    end
  end

  // GRANTS OF NODE 0 TO NODE 1
  // Node 0 grants every class of node 1 at a steady pace while the pair is synchronized,
  // until its egress side of the class is served. Each grant takes grant_delay cycles, far
  // longer than the resync messages, as on a slow plane. Node 1 applies a grant that is
  // ahead of its applied count by at most the grant cap while its pair is synchronized.
  typedef struct {
    longint unsigned due;
    int unsigned cls;
    longint unsigned count;
  } grant_t;

  localparam int unsigned GrantCap = 160;

  grant_t grants[$];
  bit granting = 1'b0;
  bit grant_stop[NumClasses];
  bit src_served[NumClasses];  // node 1 served the class since the grants began
  int unsigned grant_period = 24;
  int unsigned grant_delay = 3 * Quiet / 4;
  longint unsigned last_grant = 0;
  longint unsigned first_hello_gap = 0;
  bit hello_seen = 1'b0;
  int unsigned grants_sent = 0;
  int unsigned grants_late = 0;  // applied by node 1 after its serve

  task automatic grant_work();
    resync_body_t b;
    if (!granting) return;
    if (rst_n[0] && synced[0][1] && now % grant_period == 0) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (grant_stop[c]) continue;
        side[0][c].issued = (side[0][c].issued + 1) & 21'h1F_FFFF;
        grants.push_back('{due: now + grant_delay, cls: c, count: side[0][c].issued});
        grants_sent++;
        last_grant = now;
      end
    end
    while (grants.size() != 0 && grants[0].due <= now) begin
      grant_t g;
      longint unsigned step;
      g = grants.pop_front();
      step = (g.count - side[1][g.cls].applied) & 21'h1F_FFFF;
      if (rst_n[1] && synced[1][0] && step != 0 && step <= GrantCap) begin
        side[1][g.cls].credit = side[1][g.cls].credit + (step << GrantShift);
        side[1][g.cls].applied = g.count;
        if (src_served[g.cls]) begin
          grants_late++;
          errors++;
          $error("grant %0d of class %0d applied by node 1 after its serve", g.count, g.cls);
        end
      end
    end
    // Every grant sent before the hello must have landed when the hello leaves.
    b = resync_body_t'(msg[0].body);
    if (rst_n[0] && msg_valid[0] && msg[0].mtype == MsgResyncReq && b.step == StepHello &&
        !hello_seen && grant_stop.and() != 0) begin
      hello_seen = 1'b1;
      first_hello_gap = now - last_grant;
      if (now - last_grant < Quiet) begin
        errors++;
        $error("hello left %0d cycles after the last grant, within the quiet time %0d",
               now - last_grant, Quiet);
      end
    end
  endtask

  always @(posedge clk_i) begin
    edge_work();
    grant_work();
  end

  // WATCHDOG
  int unsigned max_cycles = 1500000;
  always @(posedge clk_i) if (now > max_cycles) $fatal(1, "watchdog: test did not finish");

  function automatic bit both_synced();
    return synced[0][1] && synced[1][0];
  endfunction

  task automatic wait_synced(input int unsigned limit, input string what);
    longint unsigned start;
    start = now;
    while (!both_synced() && now - start < limit) @(posedge clk_i);
    if (!both_synced()) begin
      errors++;
      $error("%s: pair not synchronized after %0d cycles", what, limit);
    end else begin
      $display("RESULT %s synchronized after %0d cycles", what, now - start);
    end
    // wait for every job to finish and the channel to settle
    repeat (3 * Quiet) @(posedge clk_i);
  endtask

  // Reference relations of a synchronized pair, per direction and class.

  task automatic check_pair(input string what);
    for (int n = 0; n < Nodes; n++) begin
      if (adopt_open[n] != 0) begin
        errors++;
        $error("%s: node %0d has %0d adoptions taken by the model and not reported", what, n,
               adopt_open[n]);
      end
    end
    for (int src = 0; src < Nodes; src++) begin
      int dst;
      dst = 1 - src;
      for (int c = 0; c < NumClasses; c++) begin
        side_t s, d;
        s = side[src][c];
        d = side[dst][c];
        if (s.seq != d.done_next) begin
          errors++;
          $error("%s: %0d->%0d class %0d next send %0d, destination expects %0d", what, src, dst, c,
                 s.seq, d.done_next);
        end
        if (s.applied != d.issued) begin
          errors++;
          $error("%s: %0d->%0d class %0d applied %0d, issued %0d", what, src, dst, c, s.applied,
                 d.issued);
        end
        if (((s.credit + s.cum) & 32'hFFFF_FFFF) != ((s.applied << GrantShift) & 32'hFFFF_FFFF)) begin
          errors++;
          $error("%s: %0d class %0d credit %0d plus credit_cum %0h is not the applied grants %0d",
                 what, src, c, s.credit, s.cum, s.applied);
        end
        if (((d.issued << GrantShift) - d.released - s.credit) & 32'hFFFF_FFFF) begin
          errors++;
          $error("%s: %0d class %0d reservation %0d does not cover the source credit %0d", what,
                 dst, c, ((d.issued << GrantShift) - d.released) & 32'hFFFF_FFFF, s.credit);
        end
        if (s.report_seq != d.kept_seq) begin
          errors++;
          $error("%s: %0d->%0d class %0d report_seq %0d, kept %0d", what, src, dst, c,
                 s.report_seq, d.kept_seq);
        end
      end
    end
  endtask

  // History of a pair that has carried traffic: counts consistent in both directions, with
  // credit held, cells lost in flight and tokens out.
  task automatic make_history();
    for (int src = 0; src < Nodes; src++) begin
      int dst;
      dst = 1 - src;
      for (int c = 0; c < NumClasses; c++) begin
        longint unsigned grants, lost;
        grants = $urandom_range(1, 2000000);
        lost = $urandom_range(0, 3);
        side[src][c].seq = $urandom_range(0, 16383);
        side[src][c].applied = grants;
        side[src][c].credit = $urandom_range(0, 4096);
        side[src][c].cum = ((grants << GrantShift) - side[src][c].credit) & 32'hFFFF_FFFF;
        side[src][c].report_seq = $urandom_range(0, 65535);
        side[src][c].tokens = $urandom_range(0, 2);
        side[dst][c].issued = grants + $urandom_range(0, 2);
        side[dst][c].kept_seq = side[src][c].report_seq;
        side[dst][c].kept_next = side[src][c].seq;
        side[dst][c].kept_cum = (side[src][c].cum - 300) & 32'hFFFF_FFFF;
        side[dst][c].released = (side[dst][c].kept_cum - 500) & 32'hFFFF_FFFF;
        side[dst][c].done_next = (side[src][c].seq - lost) & 16'h3FFF;
      end
    end
  endtask

  task automatic reset_node(input int unsigned n);
    rst_n[n] = 1'b0;
    model_reset(n);
    results[n].delete();
    for (int d = 0; d < NumAdapters; d++) pend_set[n][d] = 1'b0;
    streaming[n] = 1'b0;
    repeat (3) @(posedge clk_i);
    rst_n[n] = 1'b1;
  endtask

  // CLASS RESYNC
  side_t snapshot[Nodes][NumClasses];

  // Source 1 applies forged grants of class c toward node 0, far ahead of the grants
  // node 0 issued, and holds their credit.
  task automatic forge(input int unsigned c, input int unsigned grants);
    longint unsigned applied;
    applied = (side[0][c].issued + grants) & 21'h1F_FFFF;
    side[1][c].credit = side[1][c].credit +
        (((applied - side[1][c].applied) & 21'h1F_FFFF) << GrantShift);
    side[1][c].applied = applied;
  endtask

  task automatic wait_class(input int unsigned limit, input string what);
    longint unsigned start;
    start = now;
    while (!class_busy[0] && now - start < 20) @(posedge clk_i);
    while (class_busy[0] && now - start < limit) begin
      @(posedge clk_i);
      if (!both_synced()) begin
        errors++;
        $error("%s: pair left synchronization during a class resync", what);
        break;
      end
    end
    if (class_busy[0]) begin
      errors++;
      $error("%s: class resync not finished after %0d cycles", what, limit);
    end
    repeat (3 * Quiet) @(posedge clk_i);
  endtask

  function automatic bit same_ingress(input side_t a, input side_t b);
    return a.seq == b.seq && a.applied == b.applied && a.cum == b.cum && a.credit == b.credit &&
        a.report_seq == b.report_seq;
  endfunction

  function automatic bit same_egress(input side_t a, input side_t b);
    return a.issued == b.issued && a.kept_seq == b.kept_seq && a.kept_next == b.kept_next &&
        a.kept_cum == b.kept_cum && a.released == b.released && a.done_next == b.done_next;
  endfunction

  // The class of 1->0 agrees at both ends, with the forged credit returned and no
  // reservation left. Everything else is as before the resync.
  task automatic check_class(input int unsigned c, input string what);
    side_t s, d;
    s = side[1][c];
    d = side[0][c];
    if (adopt_open[0] != 0 || adopt_open[1] != 0) begin
      errors++;
      $error("%s: adoptions taken by the model and not reported", what);
    end
    if (s.credit != 0 || s.cum != ((s.applied << GrantShift) & 32'hFFFF_FFFF)) begin
      errors++;
      $error("%s: source credit %0d and credit_cum %0h left for %0d grants applied", what,
             s.credit, s.cum, s.applied);
    end
    if (d.issued != s.applied) begin
      errors++;
      $error("%s: applied %0d, issued %0d", what, s.applied, d.issued);
    end
    if (d.released != ((d.issued << GrantShift) & 32'hFFFF_FFFF)) begin
      errors++;
      $error("%s: reservation %0d left", what,
             ((d.issued << GrantShift) - d.released) & 32'hFFFF_FFFF);
    end
    if (d.kept_seq != s.report_seq || d.kept_next != s.seq || d.done_next != s.seq) begin
      errors++;
      $error("%s: kept report %0d next %0d and context %0d against report %0d next send %0d",
             what, d.kept_seq, d.kept_next, d.done_next, s.report_seq, s.seq);
    end
    for (int n = 0; n < Nodes; n++) begin
      for (int k = 0; k < NumClasses; k++) begin
        bit ingress_free, egress_free;
        ingress_free = (n == 1 && k == int'(c));
        egress_free = (n == 0 && k == int'(c));
        if ((!ingress_free && !same_ingress(side[n][k], snapshot[n][k])) ||
            (!egress_free && !same_egress(side[n][k], snapshot[n][k]))) begin
          errors++;
          $error("%s: node %0d class %0d changed by the class resync of class %0d", what, n, k,
                 c);
        end
      end
    end
  endtask

  // TESTS
  string test;
  int unsigned served_count[Nodes];

  int unsigned ignored_count[Nodes] = '{default: 0};

  always @(posedge clk_i) for (int n = 0; n < Nodes; n++) if (served[n]) served_count[n]++;
  always @(posedge clk_i) begin
    for (int n = 0; n < Nodes; n++) if (rst_n[n] && ignored[n]) ignored_count[n]++;
  end

  // Node 0 after reset with adapter_count - 1 scripted peers that answer together: every
  // pair synchronized with one hello and one commit each, one adoption per peer and class
  // and nothing ignored, and every count of node 0 toward each peer is the answer's.
  task automatic run_many();
    int unsigned peers;
    longint unsigned start;
    bit all;
    peers = adapter_count - 1;
    for (int p = 1; p <= int'(peers); p++) begin
      for (int c = 0; c < NumClasses; c++) begin
        resync_answer_t a;
        a = '0;
        a.epoch = peer_epoch(p);
        a.rx_next = SeqW'($urandom_range(0, 16383));
        a.tx_next = SeqW'($urandom_range(0, 16383));
        a.grant_cum = GrantCumW'($urandom_range(0, 2097151));
        a.applied_cum = GrantCumW'($urandom_range(0, 2097151));
        a.report_seq_kept = 16'($urandom_range(0, 65535));
        a.report_seq = 16'($urandom_range(0, 65535));
        peer_answer[p][c] = a;
      end
    end
    start = now;
    all = 1'b0;
    while (!all && now - start < 2000 * peers + 20 * Quiet) begin
      @(posedge clk_i);
      all = 1'b1;
      for (int p = 1; p <= int'(peers); p++) if (!synced[0][p]) all = 1'b0;
    end
    if (!all) begin
      errors++;
      $error("many: pairs not all synchronized after %0d cycles", now - start);
    end else begin
      $display("RESULT many: %0d pairs synchronized after %0d cycles", peers, now - start);
    end
    repeat (3 * Quiet) @(posedge clk_i);
    $display("RESULT many: %0d adoptions, %0d ignored", adopt_events[0], ignored_count[0]);
    if (adopt_events[0] != NumClasses * peers || ignored_count[0] != 0 || adopt_open[0] != 0)
    begin
      errors++;
      $error("many: %0d adoptions and %0d ignored messages, expected %0d and none", adopt_events[0],
             ignored_count[0], NumClasses * peers);
    end
    for (int p = 1; p <= int'(peers); p++) begin
      if (hellos_to[p] != 1 || commits_to[p] != 1) begin
        errors++;
        $error("many: adapter %0d got %0d hellos and %0d commits, expected one each", p,
               hellos_to[p], commits_to[p]);
      end
      for (int c = 0; c < NumClasses; c++) begin
        side_t m;
        resync_answer_t a;
        m = mside[p][c];
        a = peer_answer[p][c];
        if (m.seq != a.rx_next || m.applied != a.grant_cum || m.credit != 0 ||
            m.cum != ((longint'(a.grant_cum) << GrantShift) & 32'hFFFF_FFFF) ||
            m.report_seq != a.report_seq_kept || m.issued != a.applied_cum ||
            m.released != ((longint'(a.applied_cum) << GrantShift) & 32'hFFFF_FFFF) ||
            m.kept_seq != a.report_seq || m.kept_next != a.tx_next || m.done_next != a.tx_next)
        begin
          errors++;
          $error("many: adapter %0d class %0d not adopted as answered", p, c);
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "basic";
    verbose = $test$plusargs("verbose");
    for (int n = 0; n < Nodes; n++) begin
      model_reset(n);
      rx_valid[n] = 1'b0;
      rd_valid[n] = 1'b0;
      rc_ready[n] = 1'b0;
      ec_ready[n] = 1'b0;
      rl_ready[n] = 1'b0;
      fl_ready[n] = 1'b0;
      rc_res_valid[n] = 1'b0;
      ec_res_valid[n] = 1'b0;
      rl_res_valid[n] = 1'b0;
      streaming[n] = 1'b0;
      served_count[n] = 0;
      adopt_open[n] = 0;
      adopt_events[n] = 0;
      src_busy[n] = '0;
    end
    repeat (5) @(posedge clk_i);
    if (test == "many") begin
      many = 1'b1;
      if (!$value$plusargs("adapters=%d", adapter_count)) adapter_count = 4;
      void'($value$plusargs("answer_gap=%d", answer_gap));
      rst_n = Nodes'(1);
      run_many();
      if (errors == 0) $display("TEST PASSED");
      else $fatal(1, "%0d errors", errors);
      $finish;
    end
    rst_n = '1;

    // Both adapters leave reset together and resync with each other.
    wait_synced(20 * Quiet, "start");
    check_pair("start");

    unique case (test)
      "basic": begin
        for (int k = 0; k < 4; k++) begin
          make_history();
          reset_node(k % 2);
          wait_synced(40000, $sformatf("reset of node %0d", k % 2));
          check_pair($sformatf("reset of node %0d", k % 2));
        end
      end
      "lossy": begin
        loss_permille = 200;
        dup_permille = 200;
        delay_max = 150;
        for (int k = 0; k < 10; k++) begin
          int unsigned n;
          n = $urandom_range(0, 1);
          make_history();
          reset_node(n);
          wait_synced(50000, $sformatf("lossy reset %0d of node %0d", k, n));
          check_pair($sformatf("lossy reset %0d", k));
        end
      end
      // The responder still has dequeue tokens out when it serves, so its serve finds them
      // and is tried again until the cells have departed.
      "serve_busy": begin
        make_history();
        for (int c = 0; c < NumClasses; c++) side[1][c].tokens = 2 + c;
        hold_tokens = 1'b1;
        reset_node(0);
        while (busy_serves < 2 * NumClasses && now < 200000) @(posedge clk_i);
        repeat (200) @(posedge clk_i);
        if (both_synced()) begin
          errors++;
          $error("serve_busy: pair synchronized while the responder had tokens out");
        end
        hold_tokens = 1'b0;
        wait_synced(50000, "serve_busy");
        check_pair("serve_busy");
        $display("RESULT busy serves %0d", busy_serves);
        if (busy_serves < 2 * NumClasses) begin
          errors++;
          $error("serve_busy: %0d busy serves, %0d expected at least", busy_serves,
                 2 * NumClasses);
        end
      end
      // C1: the responder resets right after it answers, with a duplicated offer and a late
      // commit in flight.
      "c1": begin
        dup_permille = 1000;
        delay_max = 2 * Quiet / 5;
        make_history();
        reset_node(0);
        while (!(msg_valid[1] && msg[1].mtype == MsgResyncAck)) @(posedge clk_i);
        repeat (NumClasses) @(posedge clk_i);
        reset_node(1);
        wait_synced(50000, "c1");
        check_pair("c1");
      end
      // C2: an answer is lost, the offer duplicated, and an old commit delivered after the
      // pair has finished. The pair must not be served again.
      "c2": begin
        dup_permille = 300;
        make_history();
        drop_next_answer = 1;
        hold_commits = 1;
        reset_node(0);
        wait_synced(50000, "c2");
        check_pair("c2");
        foreach (held[i]) begin
          flight_t f;
          f = held[i];
          f.due = now + 5;
          flight.push_back(f);
        end
        repeat (4 * Quiet) @(posedge clk_i);
        check_pair("c2 after the late commit");
      end
      // C3: both reset, one of them right after it has offered.
      "c3": begin
        make_history();
        rst_n = '0;
        model_reset(0);
        model_reset(1);
        repeat (3) @(posedge clk_i);
        rst_n = '1;
        while (!(msg_valid[1] && msg[1].mtype == MsgResyncReq &&
                 msg[1].body[112:111] == StepOffer)) @(posedge clk_i);
        reset_node(1);
        wait_synced(50000, "c3");
        check_pair("c3");
      end
      // A source whose messages stop while it holds reservations: its reservations are
      // released, its contexts skip past the last report, and the pair resyncs.
      "silent", "silent_send": begin
        int unsigned silent_seen;
        bit left;  // the pair left synchronization after the silent source
        longint unsigned start;
        longint unsigned expect_ctx[NumClasses];
        make_history();
        for (int c = 0; c < NumClasses; c++) side[0][c].done_next = side[1][c].seq;
        // Even classes have every cell reported at the destination. Odd classes lost the
        // last two cells before the report and three cells sent after it, or in every
        // fourth class only the three.
        if (test == "silent_send") begin
          for (int c = 1; c < NumClasses; c += 2) begin
            if (c % 4 == 1) side[0][c].done_next = (side[1][c].seq - 2) & 16'h3FFF;
            side[1][c].seq = (side[1][c].seq + 3) & 16'h3FFF;
          end
        end
        for (int c = 0; c < NumClasses; c++) begin
          expect_ctx[c] = ahead(side[0][c].kept_next, side[0][c].done_next) ?
              side[0][c].kept_next : (side[0][c].done_next + 1) & 16'h3FFF;
        end
        silent_time = 300;
        src_busy[0] = NumAdapters'(2);
        silent_seen = 0;
        left = 1'b0;
        start = now;
        while (!synced[0][1] || !left) begin
          @(posedge clk_i);
          if (silent_seen != 0 && !synced[0][1]) left = 1'b1;
          if (silent[0]) begin
            silent_seen++;
            src_busy[0] = '0;
            $display("RESULT silent source after %0d cycles", now - start);
            for (int c = 0; c < NumClasses; c++) begin
              if (side[0][c].done_next != expect_ctx[c]) begin
                errors++;
                $error("class %0d context at %0d when found silent, expected %0d", c,
                       side[0][c].done_next, expect_ctx[c]);
              end
            end
          end
          if (now - start > 60000) break;
        end
        if (silent_seen != 1) begin
          errors++;
          $error("silent source seen %0d times", silent_seen);
        end
        wait_synced(50000, test);
        check_pair(test);
        if (silent[0] || silent[1]) begin
          errors++;
          $error("silent source raised again");
        end
      end
      // C6: node 0 grants node 1 on a slow plane until it finds node 1 silent, and the grants
      // sent last are still in flight when the silent source resyncs. Each must land before
      // the hello, so that node 1's serve returns its credit and its answer counts it.
      "c6": begin
        longint unsigned start;
        delay_max = 30;
        make_history();
        for (int c = 0; c < NumClasses; c++) begin
          side[0][c].done_next = side[1][c].seq;
          side[1][c].tokens = 0;
          grant_stop[c] = 1'b0;
          src_served[c] = 1'b0;
        end
        silent_time = 300;
        src_busy[0] = NumAdapters'(2);
        granting = 1'b1;
        start = now;
        while (!silent[0] && now - start < 60000) @(posedge clk_i);
        src_busy[0] = '0;
        if (!silent[0]) begin
          errors++;
          $error("c6: node 1 never found silent");
        end
        $display("RESULT c6 silent source after %0d cycles, %0d grants sent", now - start,
                 grants_sent);
        repeat (2) @(posedge clk_i);
        if (synced[0][1]) begin
          errors++;
          $error("c6: pair still synchronized after the silent source");
        end
        wait_synced(50000, test);
        check_pair(test);
        $display("RESULT c6 hello %0d cycles after the last grant, %0d grants applied after the serve",
                 first_hello_gap, grants_late);
        if (!hello_seen) begin
          errors++;
          $error("c6: no hello of node 0 seen after the silent source");
        end
      end
      // A report too far ahead of the grants issued: the destination resyncs the report's
      // class once, a repeat while it runs and one naming the adapter itself start
      // nothing, the pair stays synchronized, and the class ends with both sides' counts
      // in agreement while every other class and direction is left as it was.
      "far": begin
        longint unsigned start;
        int unsigned c;
        c = NumClasses - 1;
        make_history();
        forge(c, 40);
        snapshot = side;
        start = now;
        for (int k = 0; k < 3; k++) begin
          @(negedge clk_i);
          far_valid[0] = 1'b1;
          far_src[0] = AdapterW'(k == 2 ? 0 : 1);
          far_cls[0] = ClassW'(k == 1 ? 0 : c);
          @(negedge clk_i);
          far_valid[0] = 1'b0;
          repeat (3) @(posedge clk_i);
          if (k == 0 && !(class_busy[0] && class_src[0] == AdapterW'(1) &&
                          class_cls[0] == ClassW'(c))) begin
            errors++;
            $error("no class resync of 1->0 class %0d after the report", c);
          end
        end
        wait_class(60000, "far");
        if (far_count != 1) begin
          errors++;
          $error("class resync started %0d times by reports, expected 1", far_count);
        end
        check_class(c, "far");
        $display("RESULT far class resync finished after %0d cycles", now - start);
      end
      // The same over a lossy channel with duplicates, with the responder's dequeue tokens
      // out when the class commit arrives, for each class in turn.
      "far_class": begin
        loss_permille = 200;
        dup_permille = 200;
        delay_max = 150;
        for (int c = 0; c < NumClasses; c++) begin
          longint unsigned start;
          make_history();
          forge(c, 17 + 30 * c);
          side[1][c].tokens = 2;
          snapshot = side;
          start = now;
          @(negedge clk_i);
          far_valid[0] = 1'b1;
          far_src[0] = AdapterW'(1);
          far_cls[0] = ClassW'(c);
          @(negedge clk_i);
          far_valid[0] = 1'b0;
          wait_class(60000, $sformatf("far_class %0d", c));
          check_class(c, $sformatf("far_class %0d", c));
          $display("RESULT class %0d resync finished after %0d cycles", c, now - start);
        end
        if (far_count != NumClasses) begin
          errors++;
          $error("class resync started %0d times, expected %0d", far_count, NumClasses);
        end
      end
      default: begin
        errors++;
        $error("unknown test %s", test);
      end
    endcase

    $display("RESULT messages %0d, served %0d and %0d, adopted %0d and %0d", sent_msgs,
             served_count[0], served_count[1], adopt_events[0], adopt_events[1]);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
