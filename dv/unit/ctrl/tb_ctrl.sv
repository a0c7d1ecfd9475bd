// Credit loop between two adapters: request and credit unit, control-cell engine and egress
// credit scheduler of each, joined by a lossy control channel and a data cell model.
module tb_ctrl;
  import chb_pkg::*;

  localparam int unsigned Nodes = 2;
  localparam int unsigned GrantCap = 16;
  localparam int unsigned BufferGranules = (1 << (GranuleW + 1)) - 1;
  localparam int unsigned GapWait = 50;
  localparam int unsigned MaxQueued = 12;
  localparam int unsigned UpdLatency = 3;  // VOQ update to the token it allows

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  // CONFIGURATION
  glb_cfg_t glb;
  ctrl_cfg_t ctrl_cfg;
  ecs_cfg_t ecs_cfg;

  // PER-NODE SIGNALS
  logic voq_upd_valid[Nodes];
  voq_upd_t voq_upd[Nodes];
  logic flush_valid[Nodes];
  logic [VoqW-1:0] flush_voq[Nodes];
  logic dep_valid[Nodes];
  departure_t dep[Nodes];
  logic stamp_valid[Nodes];
  stamp_t stamp[Nodes];
  logic elig_valid[Nodes];
  elig_upd_t elig[Nodes];
  logic [NumVoqs-1:0] credit_idle[Nodes];
  logic grant_valid[Nodes];
  ctrl_msg_t grant_msg[Nodes];
  logic rpt_pend_valid[Nodes];
  logic [AdapterW-1:0] rpt_pend_dest[Nodes];
  logic rpt_pend_urgent[Nodes];
  logic rpt_rd_valid[Nodes];
  logic [AdapterW-1:0] rpt_rd_dest[Nodes];
  logic rpt_msg_valid[Nodes];
  logic rpt_msg_last[Nodes];
  ctrl_msg_t rpt_msg[Nodes];
  logic report_valid[Nodes];
  ctrl_msg_t report_msg[Nodes];
  logic kept_valid[Nodes];
  rsq_report_t kept[Nodes];
  logic gnt_pend_valid[Nodes];
  logic [AdapterW-1:0] gnt_pend_src[Nodes];
  logic gnt_pend_urgent[Nodes];
  logic gnt_rd_valid[Nodes];
  logic [AdapterW-1:0] gnt_rd_src[Nodes];
  logic gnt_msg_valid[Nodes];
  logic gnt_msg_last[Nodes];
  ctrl_msg_t gnt_msg[Nodes];
  logic [NumPlanes-1:0] rx_valid[Nodes];
  logic [NumPlanes-1:0] rx_ready[Nodes];
  rxcell_t [NumPlanes-1:0] rx_cell[Nodes];
  logic [NumPlanes-1:0] tx_valid[Nodes];
  logic [NumPlanes-1:0] tx_ready[Nodes];
  logic [NumPlanes-1:0] tx_owed[Nodes];
  ctrl_cell_t [NumPlanes-1:0] tx_cell[Nodes];
  logic done_valid[Nodes];
  seq_done_t done[Nodes];
  logic [GranuleW:0] free_granules[Nodes];
  ctrl_ev_t ev[Nodes];
  logic rsy_rd_valid[Nodes];
  logic rsy_msg_valid[Nodes];
  logic [NumPlanes-1:0] spray_mask;
  logic [NumAdapters-1:0][NumPlanes-1:0] reach;

  for (genvar n = 0; n < Nodes; n++) begin : g_node
    chb_req_credit u_rc (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .glb_i            (glb),
        .cfg_i            (ctrl_cfg),
        .self_id_i        (AdapterIdW'(n)),
        .voq_upd_valid_i  (voq_upd_valid[n]),
        .voq_upd_i        (voq_upd[n]),
        .flush_valid_i    (flush_valid[n]),
        .flush_voq_i      (flush_voq[n]),
        .dep_valid_i      (dep_valid[n]),
        .dep_i            (dep[n]),
        .stamp_valid_o    (stamp_valid[n]),
        .stamp_o          (stamp[n]),
        .elig_valid_o     (elig_valid[n]),
        .elig_o           (elig[n]),
        .credit_idle_o    (credit_idle[n]),
        .grant_valid_i    (grant_valid[n]),
        .grant_msg_i      (grant_msg[n]),
        .rpt_pend_valid_o (rpt_pend_valid[n]),
        .rpt_pend_dest_o  (rpt_pend_dest[n]),
        .rpt_pend_urgent_o(rpt_pend_urgent[n]),
        .rpt_rd_valid_i   (rpt_rd_valid[n]),
        .rpt_rd_dest_i    (rpt_rd_dest[n]),
        .rpt_msg_valid_o  (rpt_msg_valid[n]),
        .rpt_msg_last_o   (rpt_msg_last[n]),
        .rpt_msg_o        (rpt_msg[n]),
        .rsy_op_valid_i   (1'b0),
        .rsy_op_ready_o   (),
        .rsy_op_i         ('0),
        .rsy_res_valid_o  (),
        .rsy_res_o        (),
        .grant_stale_o    (ev[n].grant_stale),
        .grant_over_cap_o (ev[n].grant_over_cap)
    );

    chb_ctrl_engine u_ce (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .glb_i            (glb),
        .cfg_i            (ctrl_cfg),
        .self_id_i        (AdapterIdW'(n)),
        .spray_mask_i     (spray_mask),
        .reach_i          (reach),
        .rx_valid_i       (rx_valid[n]),
        .rx_ready_o       (rx_ready[n]),
        .rx_cell_i        (rx_cell[n]),
        .tx_valid_o       (tx_valid[n]),
        .tx_ready_i       (tx_ready[n]),
        .tx_cell_o        (tx_cell[n]),
        .tx_owed_i        (tx_owed[n]),
        .grant_valid_o    (grant_valid[n]),
        .grant_msg_o      (grant_msg[n]),
        .rpt_pend_valid_i (rpt_pend_valid[n]),
        .rpt_pend_dest_i  (rpt_pend_dest[n]),
        .rpt_pend_urgent_i(rpt_pend_urgent[n]),
        .rpt_rd_valid_o   (rpt_rd_valid[n]),
        .rpt_rd_dest_o    (rpt_rd_dest[n]),
        .rpt_msg_valid_i  (rpt_msg_valid[n]),
        .rpt_msg_last_i   (rpt_msg_last[n]),
        .rpt_msg_i        (rpt_msg[n]),
        .report_valid_o   (report_valid[n]),
        .report_msg_o     (report_msg[n]),
        .report_room_i    (1'b1),
        .gnt_pend_valid_i (gnt_pend_valid[n]),
        .gnt_pend_src_i   (gnt_pend_src[n]),
        .gnt_pend_urgent_i(gnt_pend_urgent[n]),
        .gnt_rd_valid_o   (gnt_rd_valid[n]),
        .gnt_rd_src_o     (gnt_rd_src[n]),
        .gnt_msg_valid_i  (gnt_msg_valid[n]),
        .gnt_msg_last_i   (gnt_msg_last[n]),
        .gnt_msg_i        (gnt_msg[n]),
        .pair_synced_i    ('1),
        .rsy_valid_o      (),
        .rsy_msg_o        (),
        .rsy_pend_valid_i (1'b0),
        .rsy_pend_dest_i  ('0),
        .rsy_rd_valid_o   (rsy_rd_valid[n]),
        .rsy_rd_dest_o    (),
        .rsy_msg_valid_i  (rsy_msg_valid[n]),
        .rsy_msg_last_i   (rsy_msg_valid[n]),
        .rsy_msg_i        ('0),
        .msg_malformed_o  (ev[n].msg_malformed),
        .msg_ignored_o    (),
        .ctrl_overrun_o   (ev[n].ctrl_overrun)
    );

    // No resync messages: every read is closed by one null message.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) rsy_msg_valid[n] <= 1'b0;
      else rsy_msg_valid[n] <= rsy_rd_valid[n];
    end

    chb_egress_credit u_ec (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .glb_i              (glb),
        .cfg_i              (ecs_cfg),
        .self_id_i          (AdapterIdW'(n)),
        .grant_cap_i        (8'(GrantCap)),
        .pause_i            ('0),
        .free_granules_i    (free_granules[n]),
        .open_valid_i       (1'b0),
        .open_i             ('0),
        .done_valid_i       (done_valid[n]),
        .done_i             (done[n]),
        .kept_valid_o       (kept_valid[n]),
        .kept_o             (kept[n]),
        .report_valid_i     (report_valid[n]),
        .report_msg_i       (report_msg[n]),
        .gnt_pend_valid_o   (gnt_pend_valid[n]),
        .gnt_pend_src_o     (gnt_pend_src[n]),
        .gnt_pend_urgent_o  (gnt_pend_urgent[n]),
        .gnt_rd_valid_i     (gnt_rd_valid[n]),
        .gnt_rd_src_i       (gnt_rd_src[n]),
        .gnt_msg_valid_o    (gnt_msg_valid[n]),
        .gnt_msg_last_o     (gnt_msg_last[n]),
        .gnt_msg_o          (gnt_msg[n]),
        .rsy_op_valid_i     (1'b0),
        .rsy_op_ready_o     (),
        .rsy_op_i           ('0),
        .rsy_res_valid_o    (),
        .rsy_res_o          (),
        .rsy_rel_valid_i    (1'b0),
        .rsy_rel_ready_o    (),
        .rsy_rel_i          ('0),
        .rsy_rel_res_valid_o(),
        .rsy_rel_done_next_o(),
        .src_busy_o         (),
        .report_stale_o     (ev[n].report_stale),
        .report_bad_o       (ev[n].report_bad),
        .release_bad_o      (ev[n].release_bad),
        .focus_grant_o      (ev[n].focus_grant)
    );
  end

  // TEST KNOBS
  int unsigned errors = 0;
  longint unsigned now = 0;
  int unsigned ctrl_loss = 0;  // per mille
  int unsigned ctrl_dup = 0;
  int unsigned data_loss = 0;
  int unsigned flush_rate = 0;  // per million cycles
  int unsigned arrival_rate = 0;  // per mille per cycle and active VOQ
  int unsigned source_cap = 8;
  bit demand_on = 1'b0;

  // URGENT PROBES
  // A probe is one packet put into an idle VOQ of a quiet adapter. Its first report is
  // urgent, and the cell that carries it is timed from the arrival.
  bit probe_put[Nodes][NumVoqs];
  longint unsigned probe_at[Nodes][NumVoqs];  // arrival cycle, 0 once its report left
  longint unsigned last_cell_at[Nodes];
  int unsigned probe_bound;
  int unsigned probe_worst = 0;
  int unsigned probes_timed = 0;

  function automatic int unsigned voq_of(input int unsigned dest, input int unsigned cls);
    return dest * NumClasses + cls;
  endfunction

  // INGRESS MODEL: VOQs, VOQ updates and departures
  int unsigned vq[Nodes][NumVoqs][$];
  int unsigned vq_bytes[Nodes][NumVoqs];
  bit upd_queued[Nodes][NumVoqs];
  int unsigned upd_fifo[Nodes][$];
  longint unsigned land[Nodes][NumVoqs][$];  // 0 until the VOQ update of a departure is sent
  int unsigned tokens[Nodes][NumVoqs];  // dequeue tokens held, as the spray scheduler does
  longint unsigned flush_land[Nodes][NumVoqs];  // VOQ held back until its flush is seen
  longint unsigned demand_bytes[Nodes];
  longint unsigned sent_bytes[Nodes];
  longint unsigned flushed_bytes[Nodes];

  typedef struct {
    longint unsigned cycle;
    int unsigned backlog;
  } hist_t;
  hist_t bl_hist[Nodes][NumVoqs][$];

  // SOURCE MODEL
  typedef struct {
    longint unsigned due;
    int unsigned voq;
    int unsigned seq;
    int unsigned charge;
  } stamp_exp_t;
  stamp_exp_t stamp_exp[Nodes][$];
  longint unsigned deps[Nodes][NumVoqs];
  longint unsigned flushes[Nodes][NumVoqs];
  bit gap_owed[Nodes][NumVoqs];  // a flush since the VOQ's last departure
  longint unsigned dep_hist[Nodes][NumVoqs][$];  // cycles of departures, for reports
  longint unsigned flush_hist[Nodes][NumVoqs][$];
  longint unsigned cum_full[Nodes][NumVoqs];
  longint unsigned applied_full[Nodes][NumVoqs];
  int unsigned rseq_model[Nodes][NumVoqs];
  longint unsigned returned[Nodes][NumVoqs];
  longint unsigned last_credit[Nodes][NumVoqs];
  longint unsigned last_demand[Nodes][NumVoqs];
  int unsigned rd_dest[Nodes];
  int unsigned exp_stale[Nodes];
  int unsigned exp_overcap[Nodes];
  int unsigned seen_stale[Nodes];
  int unsigned seen_overcap[Nodes];
  int unsigned reports_seen[Nodes];

  // DATA CELLS AND RESEQUENCER MODEL (indexed by destination, then context)
  typedef enum int {
    FateCell,
    FateLost,
    FateFlush
  } fate_e;
  typedef struct {
    fate_e fate;
    longint unsigned arrive;
    int unsigned cum;
    int unsigned charge;
  } seq_info_t;
  seq_info_t flow[Nodes][NumVoqs][int unsigned];  // [dest][ctx][seq]
  int unsigned rsq_next[Nodes][NumVoqs];
  int unsigned rsq_top[Nodes][NumVoqs];  // one past the highest sequence known to exist
  longint unsigned rsq_known[Nodes][NumVoqs];
  int unsigned rsq_rr[Nodes];
  longint unsigned inflight_bytes[Nodes][NumVoqs];  // charged cells not yet released
  int unsigned occupied[Nodes];
  longint unsigned drain_at[Nodes][$];
  int unsigned drain_amount[Nodes][$];
  int unsigned max_occupied = 0;

  // EGRESS SIDE MODEL
  int unsigned ecs_seq[Nodes][NumVoqs];
  int unsigned issued_seen[Nodes][NumVoqs];
  int unsigned grant_allow[Nodes][NumVoqs];  // grants the accepted reports justify
  int unsigned beyond_demand = 0;
  int unsigned exp_rstale[Nodes];
  int unsigned exp_rbad[Nodes];
  int unsigned seen_rstale[Nodes];
  int unsigned seen_rbad[Nodes];
  int unsigned seen_relbad[Nodes];
  int unsigned seen_ctrl_overrun[Nodes];
  int unsigned seen_malformed[Nodes];
  int unsigned exp_malformed[Nodes];
  longint unsigned granted_bytes[Nodes];
  bit forged_report[ctrl_msg_t];
  rsq_report_t kept_exp[Nodes][$];  // reports the scheduler must pass to the resequencer
  int unsigned kept_seen[Nodes];
  bit forge_done[Nodes];
  int unsigned gnt_rd_src_q[Nodes];

  // CONTROL CHANNEL
  typedef struct {
    longint unsigned arrive;
    rxcell_t rx;
  } chan_t;
  chan_t chan[Nodes][NumPlanes][$];
  longint unsigned chan_last[Nodes][NumPlanes];
  int unsigned plane_delay[NumPlanes];
  int unsigned ctrl_cells = 0;
  int unsigned ctrl_msgs = 0;
  int unsigned count_seen[MaxMsgs+1];  // control cells by message count
  int unsigned last_count[Nodes];
  int unsigned shrunk = 0;  // cells with fewer messages than the node's cell before

  function automatic longint unsigned hist_backlog(input int unsigned n, input int unsigned v,
                                                   input longint unsigned at);
    longint unsigned b;
    b = 0;
    for (int i = 0; i < bl_hist[n][v].size(); i++) begin
      if (bl_hist[n][v][i].cycle <= at) b = bl_hist[n][v][i].backlog;
    end
    return b;
  endfunction

  function automatic longint unsigned count_upto(input longint unsigned q[$],
                                                 input longint unsigned at, input longint base);
    longint unsigned c;
    c = base;
    foreach (q[i]) if (q[i] <= at) c++;
    return c;
  endfunction

  // State of models that survive only until the next reset
  task automatic clear_models();
    for (int n = 0; n < Nodes; n++) begin
      upd_fifo[n].delete();
      stamp_exp[n].delete();
      drain_at[n].delete();
      drain_amount[n].delete();
      occupied[n] = 0;
      rd_dest[n]  = 0;
      rsq_rr[n]   = 0;
      last_cell_at[n] = 0;
      for (int v = 0; v < NumVoqs; v++) begin
        vq[n][v].delete();
        vq_bytes[n][v]   = 0;
        upd_queued[n][v] = 0;
        land[n][v].delete();
        flush_land[n][v] = 0;
        tokens[n][v] = 0;
        bl_hist[n][v].delete();
        deps[n][v] = 0;
        flushes[n][v] = 0;
        gap_owed[n][v] = 0;
        dep_hist[n][v].delete();
        flush_hist[n][v].delete();
        cum_full[n][v] = 0;
        applied_full[n][v] = 0;
        rseq_model[n][v] = 0;
        last_credit[n][v] = 0;
        last_demand[n][v] = 0;
        flow[n][v].delete();
        rsq_next[n][v] = 0;
        rsq_top[n][v] = 0;
        rsq_known[n][v] = 0;
        inflight_bytes[n][v] = 0;
        ecs_seq[n][v] = 0;
        issued_seen[n][v] = 0;
        grant_allow[n][v] = 0;
        probe_put[n][v] = 1'b0;
        probe_at[n][v] = 0;
      end
      for (int l = 0; l < NumPlanes; l++) begin
        chan[n][l].delete();
        chan_last[n][l] = 0;
      end
    end
  endtask

  // MONITORS AND MODELS, ONE CLOCK EDGE
  // Values sampled here belong to cycle "now". Inputs driven here take effect in now + 1.
  task automatic edge_work();
    for (int n = 0; n < Nodes; n++) begin
      // Dequeue tokens. A flush in the same cycle drops them all.
      if (elig_valid[n]) begin
        tokens[n][elig[n].voq] += elig[n].tokens;
        if (tokens[n][elig[n].voq] > DeqTokenMax) begin
          $error("node %0d voq %0d: %0d tokens", n, elig[n].voq, tokens[n][elig[n].voq]);
          errors++;
        end
      end
      if (flush_valid[n]) tokens[n][flush_voq[n]] = 0;

      // Reports leaving the request and credit unit. A report seen now passed stage 2 one
      // cycle before a stamp seen now, so it is taken first.
      if (rpt_rd_valid[n]) rd_dest[n] = rpt_rd_dest[n];
      if (rpt_msg_valid[n] && rpt_msg[n].mtype == MsgReport) check_report(n);

      // Stamps against the sequence and cumulative count models
      if (stamp_exp[n].size() != 0 && stamp_exp[n][0].due == now) begin
        stamp_exp_t e;
        e = stamp_exp[n].pop_front();
        if (!stamp_valid[n]) begin
          $error("node %0d: no stamp for voq %0d in cycle %0d", n, e.voq, now);
          errors++;
        end else begin
          int unsigned dest;
          int unsigned ctx;
          seq_info_t   info;
          cum_full[n][e.voq] += e.charge;
          if (stamp[n].seq != SeqW'(e.seq) || stamp[n].credit_cum != 32'(cum_full[n][e.voq])) begin
            $error("node %0d voq %0d: stamp seq %0d cum %0d, expected %0d %0d", n, e.voq,
                   stamp[n].seq, stamp[n].credit_cum, SeqW'(e.seq), 32'(cum_full[n][e.voq]));
            errors++;
          end
          if (cum_full[n][e.voq] > applied_full[n][e.voq] * GrantBytes) begin
            $error("node %0d voq %0d: departure beyond the credit applied", n, e.voq);
            errors++;
          end
          // The data cell goes to its destination's resequencer model.
          dest = e.voq / NumClasses;
          ctx = n * NumClasses + e.voq % NumClasses;
          info.cum = stamp[n].credit_cum;
          info.charge = e.charge;
          if ($urandom_range(0, 999) < data_loss) begin
            info.fate   = FateLost;
            info.arrive = now;
          end else begin
            info.fate   = FateCell;
            info.arrive = now + $urandom_range(5, 120);
          end
          flow[dest][ctx][SeqW'(e.seq)] = info;
          if (info.fate == FateCell) inflight_bytes[dest][ctx] += e.charge;
          if (e.seq + 1 > rsq_top[dest][ctx]) rsq_top[dest][ctx] = e.seq + 1;
        end
      end else if (stamp_valid[n]) begin
        $error("node %0d: unexpected stamp in cycle %0d", n, now);
        errors++;
      end

      // Grants delivered to the request and credit unit, by the same rules
      if (grant_valid[n]) begin
        int unsigned v;
        grant_body_t gb;
        int unsigned delta;
        gb = grant_body_t'(grant_msg[n].body);
        v = voq_of(grant_msg[n].sender, grant_msg[n].cls);
        delta = (gb.grant_cum - applied_full[n][v][15:0]) & 16'hFFFF;
        if (delta != 0 && delta < 32768) begin
          if (delta > GrantCap) exp_overcap[n]++;
          else applied_full[n][v] += delta;
        end else if (!gb.sync) begin
          exp_stale[n]++;
        end
      end
      seen_stale[n] += ev[n].grant_stale;
      seen_overcap[n] += ev[n].grant_over_cap;


      // Grants leaving the egress credit scheduler
      if (gnt_msg_valid[n] && gnt_msg[n].mtype == MsgGrant) begin
        int unsigned ctx;
        int unsigned cum;
        int unsigned step;
        grant_body_t gb;
        gb   = grant_body_t'(gnt_msg[n].body);
        ctx  = voq_of(gnt_rd_src_q[n], gnt_msg[n].cls);
        cum  = gb.grant_cum;
        step = (cum - issued_seen[n][ctx]) & 16'hFFFF;
        if (step >= 32768) begin
          $error("node %0d ctx %0d: grant count went back", n, ctx);
          errors++;
        end else begin
          issued_seen[n][ctx] = cum;
          granted_bytes[n] += longint'(step) * GrantBytes;
        end
        // No grant beyond the demand of a report the scheduler accepted
        if (((grant_allow[n][ctx] - cum) & 16'hFFFF) >= 32768) begin
          $error("node %0d ctx %0d: grant count %0d beyond reported demand (%0d)", n, ctx, cum,
                 grant_allow[n][ctx]);
          errors++;
          beyond_demand++;
        end
      end

      // Reports delivered to the egress credit scheduler
      if (report_valid[n]) begin
        int unsigned  ctx;
        report_body_t rb;
        int unsigned  diff;
        rb   = report_body_t'(report_msg[n].body);
        ctx  = voq_of(report_msg[n].sender, report_msg[n].cls);
        diff = (rb.report_seq - ecs_seq[n][ctx]) & 16'hFFFF;
        if (diff == 0 || diff >= 32768) exp_rstale[n]++;
        else if (forged_report.exists(report_msg[n])) exp_rbad[n]++;
        else begin
          ecs_seq[n][ctx] = rb.report_seq;
          begin
            int unsigned allow;
            allow = (rb.grant_cum + (rb.backlog + GrantBytes - 1) / GrantBytes) & 16'hFFFF;
            if (((allow - grant_allow[n][ctx]) & 16'hFFFF) < 32768) grant_allow[n][ctx] = allow;
          end
          // The resequencer model learns of sequence numbers from the report's next_seq.
          if (rb.next_seq > rsq_top[n][ctx]) rsq_top[n][ctx] = rb.next_seq;
          kept_exp[n].push_back('{ctx: CtxW'(ctx), next_seq: rb.next_seq});
        end
      end

      // Kept reports passed on to the resequencer, in order and only those
      if (kept_valid[n]) begin
        if (kept_exp[n].size() == 0) begin
          $error("node %0d: report for ctx %0d passed on but not kept by the model", n,
                 kept[n].ctx);
          errors++;
        end else if (kept[n] != kept_exp[n][0]) begin
          $error("node %0d: passed report ctx %0d next_seq %0d, model ctx %0d next_seq %0d", n,
                 kept[n].ctx, kept[n].next_seq, kept_exp[n][0].ctx, kept_exp[n][0].next_seq);
          errors++;
          void'(kept_exp[n].pop_front());
        end else begin
          void'(kept_exp[n].pop_front());
          kept_seen[n]++;
        end
      end
      seen_rstale[n] += ev[n].report_stale;
      seen_rbad[n] += ev[n].report_bad;
      seen_relbad[n] += ev[n].release_bad;
      seen_malformed[n] += ev[n].msg_malformed;
      seen_ctrl_overrun[n] += 32'(ev[n].ctrl_overrun);

      // Control cells taken by the TB links
      for (int l = 0; l < NumPlanes; l++) begin
        if (tx_valid[n][l] && tx_ready[n][l]) send_ctrl(n, l, tx_cell[n][l]);
      end
      for (int l = 0; l < NumPlanes; l++) begin
        if (rx_valid[n][l] && rx_ready[n][l]) void'(chan[n][l].pop_front());
      end
    end
  endtask

  // The grant stream's source is the one the engine asked for.
  always @(posedge clk_i) begin
    for (int n = 0; n < Nodes; n++) if (gnt_rd_valid[n]) gnt_rd_src_q[n] <= gnt_rd_src[n];
  end

  task automatic check_report(input int unsigned n);
    report_body_t rb;
    int unsigned v;
    longint unsigned at;
    longint unsigned back;
    longint unsigned applied_at;
    int unsigned lag;
    longint signed credit_after;
    longint unsigned r;
    longint unsigned deps_at;
    longint unsigned flush_at;
    int unsigned seq_gap;
    rb = report_body_t'(rpt_msg[n].body);
    v  = voq_of(rd_dest[n], rpt_msg[n].cls);
    at = now - 3;  // the report read its state in stage 0
    reports_seen[n]++;
    if (rpt_msg[n].sender != AdapterIdW'(n)) begin
      $error("node %0d: report sender %0d", n, rpt_msg[n].sender);
      errors++;
    end
    // Sequence of reports
    rseq_model[n][v] = (rseq_model[n][v] + 1) & 16'hFFFF;
    if (rb.report_seq != 16'(rseq_model[n][v])) begin
      $error("node %0d voq %0d: report_seq %0d, expected %0d", n, v, rb.report_seq,
             rseq_model[n][v]);
      errors++;
    end
    // Returned credit is what the cumulative count moved beyond the charges.
    r = (rb.credit_cum - 32'(cum_full[n][v])) & 32'hFFFF_FFFF;
    if (r >= 32'h8000_0000) begin
      $error("node %0d voq %0d: report credit_cum behind the charges", n, v);
      errors++;
      r = 0;
    end
    cum_full[n][v] += r;
    returned[n][v] += r;
    // Applied count: a few grants may still wait in the unit's queue.
    lag = (applied_full[n][v][15:0] - rb.grant_cum) & 16'hFFFF;
    if (lag > 4 * GrantCap) begin
      $error("node %0d voq %0d: report grant_cum %0d, model %0d", n, v, rb.grant_cum,
             applied_full[n][v] & 16'hFFFF);
      errors++;
      lag = 0;
    end
    applied_at = applied_full[n][v] - lag;
    credit_after = longint'(applied_at * GrantBytes) - longint'(cum_full[n][v]);
    back = hist_backlog(n, v, at);
    if (credit_after < 0) begin
      $error("node %0d voq %0d: credit below zero after report", n, v);
      errors++;
    end else if (longint'(rb.backlog) + credit_after != longint'(back)) begin
      $error("node %0d voq %0d: report backlog %0d plus credit %0d, VOQ held %0d", n, v,
             rb.backlog, credit_after, back);
      errors++;
    end
    last_credit[n][v] = credit_after;
    last_demand[n][v] = rb.backlog;
    // Next send sequence: every departure before the read, and the flushes done by then.
    deps_at = count_upto(dep_hist[n][v], at, 0);
    flush_at = count_upto(flush_hist[n][v], at, 0);
    seq_gap = (rb.next_seq - SeqW'(deps_at)) & ((1 << SeqW) - 1);
    if (seq_gap > flush_at) begin
      $error("node %0d voq %0d: next_seq %0d, %0d departures and %0d flushes", n, v, rb.next_seq,
             deps_at, flush_at);
      errors++;
    end
  endtask

  task automatic send_ctrl(input int unsigned n, input int unsigned l, input ctrl_cell_t c);
    chan_t e;
    int unsigned dest;
    int unsigned copies;
    dest = c.dest;
    ctrl_cells++;
    ctrl_msgs += c.msg_count;

    // Cell layout: 1 to 14 messages, unused slots and the tail of the payload zero
    if (c.msg_count == 0 || c.msg_count > MaxMsgs) begin
      $error("node %0d: control cell with %0d messages", n, c.msg_count);
      errors++;
    end else begin
      count_seen[c.msg_count]++;
      if (c.msg_count < last_count[n]) shrunk++;
      last_count[n] = c.msg_count;
    end
    last_cell_at[n] = now;
    for (int i = 0; i < int'(c.msg_count) && i < MaxMsgs; i++) begin
      ctrl_msg_t m;
      int unsigned v;
      m = ctrl_msg_t'(c.payload[128*i+:128]);
      v = voq_of(c.dest, m.cls);
      if (m.mtype == MsgReport && dest < Nodes && probe_at[n][v] != 0) begin
        int unsigned wait_time;
        wait_time = int'(now - probe_at[n][v]);
        probe_at[n][v] = 0;
        probes_timed++;
        if (wait_time > probe_worst) probe_worst = wait_time;
        if (wait_time > probe_bound) begin
          $error("node %0d voq %0d: urgent report left %0d cycles after the arrival, bound %0d",
                 n, v, wait_time, probe_bound);
          errors++;
        end
      end
    end
    for (int i = 0; i < MaxMsgs; i++) begin
      if (i >= int'(c.msg_count) && c.payload[128*i+:128] != '0) begin
        $error("node %0d: control cell with %0d messages, slot %0d not zero", n, c.msg_count, i);
        errors++;
      end
    end
    if (c.payload[PayloadBits-1:MaxMsgs*128] != '0) begin
      $error("node %0d: control cell payload bytes 224 to 235 not zero", n);
      errors++;
    end
    if (dest >= Nodes) begin
      $error("node %0d: control cell for adapter %0d", n, dest);
      errors++;
      return;
    end
    e.rx = '0;
    e.rx.hdr.ctype = CellControl;
    e.rx.hdr.dest = c.dest;
    e.rx.hdr.src = AdapterIdW'(n);
    e.rx.hdr.plane = PlaneIdW'(l);
    e.rx.hdr.msg_count = c.msg_count;
    e.rx.payload = c.payload;
    if ($urandom_range(0, 999) < ctrl_loss) return;
    copies = ($urandom_range(0, 999) < ctrl_dup) ? 2 : 1;
    for (int k = 0; k < int'(copies); k++) begin
      e.arrive = now + plane_delay[l] + $urandom_range(0, 20) + k * $urandom_range(1, 300);
      // A link delivers at most one cell per cell time.
      if (e.arrive < chan_last[dest][l] + CellBeats) e.arrive = chan_last[dest][l] + CellBeats;
      chan_last[dest][l] = e.arrive;
      chan[dest][l].push_back(e);
    end
  endtask

  // A forged control cell: a grant jumping past the cap and a report acknowledging grants
  // never issued, beside a good-looking but stale report.
  task automatic inject_forged(input int unsigned n);
    chan_t e;
    ctrl_msg_t m;
    grant_body_t gb;
    report_body_t rb;
    int unsigned peer;
    peer = 1 - n;
    e.rx = '0;
    e.rx.hdr.ctype = CellControl;
    e.rx.hdr.dest = AdapterIdW'(n);
    e.rx.hdr.src = AdapterIdW'(peer);
    e.rx.hdr.msg_count = 4'd2;
    m = '0;
    m.mtype = MsgGrant;
    m.sender = AdapterIdW'(peer);
    m.cls = ClassIdW'($urandom_range(0, NumClasses - 1));
    gb = '0;
    gb.grant_cum =
        16'(applied_full[n][voq_of(peer, m.cls)] + GrantCap + 1 + $urandom_range(0, 100));
    m.body = gb;
    e.rx.payload[127:0] = m;
    m = '0;
    m.mtype = MsgReport;
    m.sender = AdapterIdW'(peer);
    m.cls = ClassIdW'($urandom_range(0, NumClasses - 1));
    rb = '0;
    rb.report_seq = 16'(ecs_seq[n][voq_of(peer, m.cls)] + 1);
    rb.grant_cum = 16'(issued_seen[n][voq_of(peer, m.cls)] + 20000);
    m.body = rb;
    forged_report[m] = 1'b1;
    e.rx.payload[255:128] = m;
    // A report whose backlog is past what an ingress buffer can hold
    rb.report_seq = 16'(ecs_seq[n][voq_of(peer, m.cls)] + 2);
    rb.grant_cum = 16'(issued_seen[n][voq_of(peer, m.cls)]);
    rb.backlog = 24'(IngressCells * PayloadBytes + 1 + $urandom_range(0, 5000));
    m.body = rb;
    e.rx.payload[383:256] = m;
    e.rx.hdr.msg_count = 4'd3;
    exp_malformed[n]++;
    e.arrive = now + 1;
    if (e.arrive < chan_last[n][0] + CellBeats) e.arrive = chan_last[n][0] + CellBeats;
    chan_last[n][0] = e.arrive;
    chan[n][0].push_back(e);
    // A report from a source out of range, in a cell from that source
    e.rx.hdr.src = AdapterIdW'(NumAdapters + $urandom_range(0, 3));
    e.rx.hdr.msg_count = 4'd1;
    m.sender = e.rx.hdr.src;
    rb.backlog = 24'(PayloadBytes);
    m.body = rb;
    e.rx.payload = '0;
    e.rx.payload[127:0] = m;
    exp_malformed[n]++;
    e.arrive = chan_last[n][0] + CellBeats;
    chan_last[n][0] = e.arrive;
    chan[n][0].push_back(e);
  endtask

  // DRIVERS, ONE CLOCK EDGE
  task automatic drive_work();
    for (int n = 0; n < Nodes; n++) begin
      int unsigned upd_voq;
      bit upd_send;
      bit dep_send;
      departure_t dep_d;
      bit flush_send;
      int unsigned flush_v;

      // Host arrivals
      for (int d = 0; d < Nodes; d++) begin
        for (int c = 0; c < NumClasses; c++) begin
          int unsigned v;
          v = voq_of(d, c);
          if (probe_put[n][v] || (demand_on && vq[n][v].size() < MaxQueued && $urandom_range(
                  0, 999
              ) < arrival_rate)) begin
            int unsigned charge;
            charge = ($urandom_range(0, 3) == 0) ? PayloadBytes - 8 * $urandom_range(0, 2) :
                $urandom_range(1, PayloadBytes);
            if (probe_put[n][v]) begin
              probe_put[n][v] = 1'b0;
              probe_at[n][v]  = now;
            end
            vq[n][v].push_back(charge);
            vq_bytes[n][v] += charge;
            demand_bytes[n] += charge;
            if (!upd_queued[n][v]) begin
              upd_queued[n][v] = 1;
              upd_fifo[n].push_back(v);
            end
          end
        end
      end

      // Departure every other cycle, from a VOQ that holds a token
      dep_send = 0;
      dep_d = '0;
      if ((now % 2) == 0) begin
        int unsigned cand[$];
        for (int v = 0; v < NumVoqs; v++) begin
          int unsigned inflight;
          inflight = 0;
          while (land[n][v].size() != 0 && land[n][v][0] != 0 && land[n][v][0] <= now) begin
            void'(land[n][v].pop_front());
          end
          inflight = land[n][v].size();
          if (flush_land[n][v] != 0 && flush_land[n][v] <= now) flush_land[n][v] = 0;
          if (tokens[n][v] != 0) begin
            if (vq[n][v].size() == 0) begin
              $error("node %0d voq %0d: %0d tokens without a cell, %0d in flight", n, v,
                     tokens[n][v], inflight);
              errors++;
            end else begin
              cand.push_back(v);
            end
          end
        end
        if (cand.size() != 0) begin
          int unsigned v;
          int unsigned charge;
          v = cand[$urandom_range(0, cand.size()-1)];
          charge = vq[n][v].pop_front();
          tokens[n][v]--;
          vq_bytes[n][v] -= charge;
          sent_bytes[n] += charge;
          land[n][v].push_back(0);
          dep_send = 1;
          dep_d.voq = VoqW'(v);
          dep_d.charge = 8'(charge);
          stamp_exp[n].push_back('{due: now + 1 + StampLatency, voq: v,
                                 seq: (deps[n][v] + flushes[n][v]) & ((1 << SeqW) - 1),
                                 charge: charge});
          deps[n][v]++;
          gap_owed[n][v] = 0;
          dep_hist[n][v].push_back(now + 1);
          if (!upd_queued[n][v]) begin
            upd_queued[n][v] = 1;
            upd_fifo[n].push_back(v);
          end
        end
      end

      // Flush of a VOQ with nothing in flight
      flush_send = 0;
      flush_v = 0;
      if (flush_rate != 0 && $urandom_range(0, 999_999) < flush_rate) begin
        flush_v = voq_of($urandom_range(0, Nodes - 1), $urandom_range(0, NumClasses - 1));
        if (land[n][flush_v].size() == 0 && flush_land[n][flush_v] == 0 && !dep_send) begin
          int unsigned dest;
          int unsigned ctx;
          seq_info_t   info;
          flush_send = 1;
          while (vq[n][flush_v].size() != 0) begin
            int unsigned charge;
            charge = vq[n][flush_v].pop_front();
            flushed_bytes[n] += charge;
          end
          vq_bytes[n][flush_v] = 0;
          // The flush takes the next sequence number, so the destination sees a gap there.
          // A flush with one still owed since the last departure takes none.
          dest = flush_v / NumClasses;
          ctx = n * NumClasses + flush_v % NumClasses;
          info.fate = FateFlush;
          info.arrive = now;
          info.cum = 0;
          info.charge = 0;
          if (!gap_owed[n][flush_v]) begin
            flow[dest][ctx][SeqW'(deps[n][flush_v]+flushes[n][flush_v])] = info;
            flushes[n][flush_v]++;
            flush_hist[n][flush_v].push_back(now + 1);
          end
          gap_owed[n][flush_v] = 1;
          flush_land[n][flush_v] = '1;
          if (!upd_queued[n][flush_v]) begin
            upd_queued[n][flush_v] = 1;
            upd_fifo[n].push_back(flush_v);
          end
        end
      end

      // One VOQ update per cycle, with the state at that time. The update of a departure or
      // a flush goes out with it, as the VOQ manager's does once the credit unit has held it.
      upd_send = 0;
      upd_voq  = 0;
      if (dep_send || flush_send || upd_fifo[n].size() != 0) begin
        if (dep_send || flush_send) begin
          upd_voq = dep_send ? int'(dep_d.voq) : flush_v;
          foreach (upd_fifo[n][i]) begin
            if (upd_fifo[n][i] == upd_voq) begin
              upd_fifo[n].delete(i);
              break;
            end
          end
        end else begin
          upd_voq = upd_fifo[n].pop_front();
        end
        upd_queued[n][upd_voq] = 0;
        upd_send = 1;
        bl_hist[n][upd_voq].push_back('{cycle: now + 1, backlog: vq_bytes[n][upd_voq]});
        if (bl_hist[n][upd_voq].size() > 64) void'(bl_hist[n][upd_voq].pop_front());
        if (flush_land[n][upd_voq] == '1) flush_land[n][upd_voq] = now + 1 + UpdLatency;
        for (int i = 0; i < land[n][upd_voq].size(); i++) begin
          if (land[n][upd_voq][i] == 0) land[n][upd_voq][i] = now + 1 + UpdLatency;
        end
      end
      voq_upd_valid[n] <= upd_send;
      voq_upd[n].voq <= VoqW'(upd_voq);
      voq_upd[n].cells <= (IcellW + 1)'(vq[n][upd_voq].size());
      voq_upd[n].backlog <= 24'(vq_bytes[n][upd_voq]);
      voq_upd[n].head_charge <= (vq[n][upd_voq].size() != 0) ? 8'(vq[n][upd_voq][0]) : 8'd0;
      dep_valid[n] <= dep_send;
      dep[n] <= dep_d;
      flush_valid[n] <= flush_send;
      flush_voq[n] <= VoqW'(flush_v);

      // Egress buffer: a cell takes its granules on arrival.
      for (int ctx = 0; ctx < NumVoqs; ctx++) begin
        int unsigned q;
        if (flow[n][ctx].first(q)) begin
          do begin
            if (flow[n][ctx][q].fate == FateCell && flow[n][ctx][q].arrive == now) begin
              occupied[n] += (flow[n][ctx][q].charge + GranuleBytes - 1) / GranuleBytes;
            end
          end while (flow[n][ctx].next(
              q
          ));
        end
      end
      // Resequencer model: one done per cycle, in sequence order per context
      begin
        bit sent;
        sent = 0;
        done_valid[n] <= 1'b0;
        if (forge_done[n]) begin
          // A data cell whose count runs far beyond every grant issued
          forge_done[n] = 0;
          sent = 1;
          done_valid[n] <= 1'b1;
          done[n].ctx <= '0;
          done[n].skipped <= 1'b0;
          done[n].credit_cum <= 32'h4000_0000;
        end
        for (int k = 0; k < NumVoqs && !sent; k++) begin
          int unsigned ctx;
          int unsigned s;
          ctx = (rsq_rr[n] + k) % NumVoqs;
          s   = rsq_next[n][ctx];
          if (flow[n][ctx].exists(s)) begin
            seq_info_t info;
            info = flow[n][ctx][s];
            if (info.fate == FateCell && info.arrive <= now) begin
              sent = 1;
              done_valid[n] <= 1'b1;
              done[n].ctx <= CtxW'(ctx);
              done[n].skipped <= 1'b0;
              done[n].credit_cum <= info.cum;
              inflight_bytes[n][ctx] -= info.charge;
              drain_at[n].push_back(now + $urandom_range(1, 40));
              drain_amount[n].push_back((info.charge + GranuleBytes - 1) / GranuleBytes);
            end else if (info.fate != FateCell
                         && ((rsq_top[n][ctx] - s - 1) & ((1 << SeqW) - 1)) < (1 << (SeqW - 1))) begin
              // Skipped once a later sequence number is known and the gap has waited.
              if (rsq_known[n][ctx] == 0) rsq_known[n][ctx] = now;
              if (now >= rsq_known[n][ctx] + GapWait) begin
                sent = 1;
                done_valid[n] <= 1'b1;
                done[n].ctx <= CtxW'(ctx);
                done[n].skipped <= 1'b1;
                done[n].credit_cum <= '0;
              end
            end
            if (sent) begin
              flow[n][ctx].delete(s);
              rsq_next[n][ctx] = (s + 1) & ((1 << SeqW) - 1);
              rsq_known[n][ctx] = 0;
              rsq_rr[n] = (ctx + 1) % NumVoqs;
            end
          end
        end
      end

      // Egress buffer: granules free once drained.
      while (drain_at[n].size() != 0 && drain_at[n][0] <= now) begin
        void'(drain_at[n].pop_front());
        occupied[n] -= drain_amount[n].pop_front();
      end
      if (occupied[n] > max_occupied) max_occupied = occupied[n];
      if (occupied[n] > BufferGranules) begin
        $error("node %0d: egress buffer over full, %0d granules", n, occupied[n]);
        errors++;
      end
      free_granules[n] <= (GranuleW + 1)'(BufferGranules - occupied[n]);

      // Control links: random acceptance, and receive queues by arrival time
      for (int l = 0; l < NumPlanes; l++) begin
        tx_ready[n][l] <= ($urandom_range(0, 3) == 0);
        tx_owed[n][l] <= ($urandom_range(0, 1) == 0);
        rx_valid[n][l] <= (chan[n][l].size() != 0 && chan[n][l][0].arrive <= now + 1);
        rx_cell[n][l]  <= (chan[n][l].size() != 0) ? chan[n][l][0].rx : '0;
      end
    end
  endtask

  // The receive queue head is popped in edge_work before drive_work looks at it, so a cell
  // is offered from the cycle after the previous one was taken.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      edge_work();
      drive_work();
    end else begin
      for (int n = 0; n < Nodes; n++) begin
        voq_upd_valid[n] <= 1'b0;
        dep_valid[n] <= 1'b0;
        flush_valid[n] <= 1'b0;
        done_valid[n] <= 1'b0;
        rx_valid[n] <= '0;
        tx_ready[n] <= '0;
        tx_owed[n] <= '0;
        free_granules[n] <= (GranuleW + 1)'(BufferGranules);
      end
    end
    now <= now + 1;
  end

  // RESERVATION COVERS EVERY CELL IN FLIGHT
  // The scheduler's issued count and release position are read from its tables. Both may
  // trail by a pipeline stage, which only makes the reservation look larger.
  function automatic longint signed reserved_bytes(input int unsigned n, input int unsigned ctx);
    logic [31:0] released;
    logic [31:0] issued_bytes;
    released = '0;
    issued_bytes = '0;
    if (n == 0) begin
      if (g_node[0].u_ec.rel_valid_q[ctx])
        released = g_node[0].u_ec.u_rel_ram.g_flops.mem_q[ctx][45:14];
      if (g_node[0].u_ec.rpt_valid_q[ctx])
        issued_bytes = {g_node[0].u_ec.u_rpt_ram.g_flops.mem_q[ctx][20:0], 11'd0};
    end else begin
      if (g_node[1].u_ec.rel_valid_q[ctx])
        released = g_node[1].u_ec.u_rel_ram.g_flops.mem_q[ctx][45:14];
      if (g_node[1].u_ec.rpt_valid_q[ctx])
        issued_bytes = {g_node[1].u_ec.u_rpt_ram.g_flops.mem_q[ctx][20:0], 11'd0};
    end
    return longint'($signed(issued_bytes - released));
  endfunction

  // Outstanding grants of one context: issued less whole grants released
  function automatic int unsigned reserved_whole(input int unsigned n, input int unsigned ctx);
    longint signed b;
    b = reserved_bytes(n, ctx);
    return (b <= 0) ? 0 : int'((b + GrantBytes - 1) / GrantBytes);
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && now > 10) begin
      for (int n = 0; n < Nodes; n++) begin
        for (int c = 0; c < Nodes * NumClasses; c++) begin
          if (c % NumClasses == 0) begin
            int unsigned grants;
            grants = 0;
            for (int k = c; k < c + NumClasses; k++) grants += reserved_whole(n, k);
            if (grants > source_cap) begin
              $error("node %0d source %0d: %0d grants outstanding, cap %0d", n, c / NumClasses,
                     grants, source_cap);
              errors++;
            end
          end
          if (reserved_bytes(n, c) < longint'(inflight_bytes[n][c])) begin
            $error("node %0d ctx %0d: %0d bytes reserved for %0d in flight", n, c, reserved_bytes(
                   n, c), inflight_bytes[n][c]);
            errors++;
          end
        end
      end
    end
  end

  // RESERVATIONS SEEN FROM OUTSIDE
  function automatic int unsigned reserved_grants(input int unsigned n);
    return (n == 0) ? int'(g_node[0].u_ec.u_reserve.total_out_q) : int'(g_node[1].u_ec.u_reserve.total_out_q);
  endfunction

  // WATCHDOG
  longint unsigned max_cycles = 300000;
  always @(posedge clk_i) begin
    if (now > max_cycles) $fatal(1, "watchdog: test did not finish in %0d cycles", max_cycles);
  end

  task automatic wait_cycles(input int unsigned k);
    repeat (k) @(posedge clk_i);
  endtask

  function automatic bit queues_empty();
    for (int n = 0; n < Nodes; n++) begin
      for (int v = 0; v < NumVoqs; v++) if (vq[n][v].size() != 0) return 0;
    end
    return 1;
  endfunction

  function automatic bit drained();
    for (int n = 0; n < Nodes; n++) begin
      if (upd_fifo[n].size() != 0 || stamp_exp[n].size() != 0 || occupied[n] != 0) return 0;
      for (int v = 0; v < NumVoqs; v++) if (vq[n][v].size() != 0) return 0;
      for (int c = 0; c < NumVoqs; c++) begin
        if (flow[n][c].size() > 1) return 0;
        if (flow[n][c].size() == 1 && !trailing_flush(n, c)) return 0;
      end
    end
    return 1;
  endfunction

  // The last number of a flow, used up by a flush with no cell after it. The destination
  // learns of it only from a report, and a flush that merges into it sends none, so the
  // report and its one refresh may both be lost. It is skipped at the flow's next cell.
  function automatic bit trailing_flush(input int unsigned n, input int unsigned c);
    int unsigned src;
    int unsigned v;
    int unsigned last;
    src = c / NumClasses;
    v = voq_of(n, c % NumClasses);
    last = (deps[src][v] + flushes[src][v] - 1) & ((1 << SeqW) - 1);
    return flow[n][c].exists(last) && flow[n][c][last].fate == FateFlush;
  endfunction

  function automatic bit settled();
    for (int n = 0; n < Nodes; n++) begin
      if (reserved_grants(n) != 0) return 0;
      for (int v = 0; v < NumVoqs; v++) begin
        if (last_credit[n][v] != 0 || last_demand[n][v] != 0) return 0;
      end
    end
    return 1;
  endfunction

  task automatic reset_all(input int unsigned cycles);
    rst_ni <= 1'b0;
    wait_cycles(cycles);
    clear_models();
    // Events that were on their way are dropped by the reset on both sides.
    for (int n = 0; n < Nodes; n++) begin
      exp_stale[n] = seen_stale[n];
      exp_overcap[n] = seen_overcap[n];
      exp_rstale[n] = seen_rstale[n];
      exp_rbad[n] = seen_rbad[n];
      kept_exp[n].delete();
    end
    rst_ni <= 1'b1;
  endtask

  int unsigned seed;
  string test;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "loop";
    void'($urandom(seed));
    glb = '0;
    glb.enable = 1'b1;
    glb.adapter_count = 9'(Nodes);
    ctrl_cfg = '0;
    ctrl_cfg.hold = 8'd16;
    ctrl_cfg.refresh = 16'd200;
    ctrl_cfg.report_gap = 8'd2;
    ctrl_cfg.grant_cap = 8'(GrantCap);
    ctrl_cfg.spacing = 8'd4;
    ecs_cfg = '0;
    ecs_cfg.class_strict = '0;
    for (int c = 0; c < NumClasses; c++) ecs_cfg.class_weight[c] = 8'(c + 1);
    for (int p = 0; p < NumPorts; p++) ecs_cfg.port_rate[p] = 14'd200;
    ecs_cfg.source_cap = 8'(source_cap);
    ecs_cfg.sync_interval = 16'd500;
    spray_mask = '1;
    reach = '1;
    for (int l = 0; l < NumPlanes; l++) plane_delay[l] = 10 + 37 * l;
    for (int n = 0; n < Nodes; n++) begin
      demand_bytes[n] = 0;
      sent_bytes[n] = 0;
      flushed_bytes[n] = 0;
      exp_stale[n] = 0;
      exp_overcap[n] = 0;
      seen_stale[n] = 0;
      seen_overcap[n] = 0;
      exp_rstale[n] = 0;
      exp_rbad[n] = 0;
      seen_rstale[n] = 0;
      seen_rbad[n] = 0;
      seen_relbad[n] = 0;
      seen_malformed[n] = 0;
      exp_malformed[n] = 0;
      granted_bytes[n] = 0;
      reports_seen[n] = 0;
      gnt_rd_src_q[n] = 0;
      kept_exp[n].delete();
      kept_seen[n] = 0;
      forge_done[n] = 0;
      for (int v = 0; v < NumVoqs; v++) returned[n][v] = 0;
    end
    clear_models();
    wait_cycles(5);
    rst_ni <= 1'b1;
    wait_cycles(5);

    arrival_rate = 30;
    if (test == "loop") begin
      flush_rate = 200;
    end else if (test == "lossy") begin
      ctrl_loss  = 50;
      ctrl_dup   = 50;
      data_loss  = 10;
      flush_rate = 300;
      source_cap = 2;
    end else if (test == "sparse") begin
      // Few cells and a lossy channel, so the last grant of a burst is often lost.
      ctrl_loss = 250;
      ctrl_dup = 50;
      arrival_rate = 3;
      source_cap = 1;
    end else if (test == "outage") begin
      // Every control cell is lost for a while after each burst, so only refresh and
      // credit sync can bring the final counts across.
      data_loss = 20;
    end else if (test == "reset") begin
      ctrl_loss  = 20;
      ctrl_dup   = 20;
      data_loss  = 5;
      source_cap = 1;
    end else if (test == "strict") begin
      // The top class and class 1 go before the classes shared by weight.
      ecs_cfg.class_strict = '0;
      ecs_cfg.class_strict[NumClasses-1] = 1'b1;
      ecs_cfg.class_strict[1] = 1'b1;
    end else if (test == "forged") begin
      ctrl_dup   = 30;
      source_cap = 2;
    end else if (test == "cell_format") begin
      // A long hold gathers many messages per cell, and the quiet spells between bursts
      // send cells with fewer messages than the one before.
      ctrl_cfg.hold = 8'd120;
      arrival_rate = 80;
    end else if (test == "urgent_order") begin
      // Spacing at its reset value, and no traffic but the probes. Refresh and credit sync
      // are off, because a normal build that takes an urgent destination's messages
      // leaves its urgent entry queued, and in its spacing that entry holds back the
      // urgent destinations behind it.
      ctrl_cfg.spacing = 8'd22;
      ctrl_cfg.refresh = '0;
      ecs_cfg.sync_interval = '0;
      arrival_rate = 0;
    end else begin
      $fatal(1, "unknown test %s", test);
    end
    ecs_cfg.source_cap = 8'(source_cap);
    // A quiet destination is served after the hold, behind at most the build of the
    // other one. Two builds of 20 cycles, the report's own pipeline and the testbench's
    // random link acceptance fit in the 100 cycles beyond the hold.
    probe_bound = int'(ctrl_cfg.hold) + 100;

    // Urgent reports to two quiet destinations a few cycles apart, in both orders
    if (test == "urgent_order") begin
      for (int round = 0; round < 16; round++) begin
        int unsigned quiet;
        int unsigned first;
        int unsigned waited;
        bit timed;
        quiet = 16 * int'(ctrl_cfg.spacing) + int'(ctrl_cfg.hold) + 200;
        waited = 0;
        while (!(drained() && settled() && now > last_cell_at[0] + quiet
                 && now > last_cell_at[1] + quiet)) begin
          wait_cycles(50);
          waited += 50;
          if (waited > 40000) $fatal(1, "urgent_order: adapters not quiet before round %0d",
                                     round);
        end
        first = round % 2;
        for (int n = 0; n < Nodes; n++) begin
          probe_put[n][voq_of(first, $urandom_range(0, NumClasses - 1))] = 1'b1;
        end
        // The second report is queued before any grant for the first can come back.
        wait_cycles($urandom_range(1, 8));
        for (int n = 0; n < Nodes; n++) begin
          probe_put[n][voq_of(1 - first, $urandom_range(0, NumClasses - 1))] = 1'b1;
        end
        waited = 0;
        timed = 1'b0;
        while (!timed && waited < 4000) begin
          wait_cycles(10);
          waited += 10;
          timed = 1'b1;
          for (int n = 0; n < Nodes; n++) begin
            for (int v = 0; v < NumVoqs; v++) begin
              if (probe_put[n][v] || probe_at[n][v] != 0) timed = 0;
            end
          end
        end
        if (!timed) begin
          $error("urgent_order: round %0d, a probe's report never left", round);
          errors++;
        end
      end
    end

    // Demand in bursts, then a pause in which every VOQ goes idle
    for (int burst = 0; burst < 4 && test != "urgent_order"; burst++) begin
      demand_on = 1'b1;
      for (int k = 0; k < 20; k++) begin
        wait_cycles(500);
        if (test == "forged" && k % 4 == 0) begin
          inject_forged(0);
          inject_forged(1);
        end
        if (test == "reset" && burst == 1 && k == 10) reset_all(7);
      end
      demand_on = 1'b0;
      if (test == "outage") begin
        // Starts once every queued cell has left, so the reports that return the last
        // credit are lost.
        while (!queues_empty()) wait_cycles(4);
        ctrl_loss = 1000;
        wait_cycles(2000);
        ctrl_loss = 0;
      end
      wait_cycles(3000);
    end

    // Drain: every queued cell leaves, every cell is released and every reservation returns.
    begin
      int unsigned waited;
      waited = 0;
      while (!(drained() && settled()) && waited < 150000) begin
        wait_cycles(100);
        waited += 100;
      end
    end

    if (test == "forged") begin
      int unsigned held_before[Nodes];
      for (int n = 0; n < Nodes; n++) begin
        held_before[n] = reserved_grants(n);
        forge_done[n]  = 1;
      end
      wait_cycles(20);
      for (int n = 0; n < Nodes; n++) begin
        if (seen_relbad[n] != 1 || reserved_grants(n) != held_before[n]) begin
          $error("node %0d: forged release counted %0d times, reservations %0d then %0d", n,
                 seen_relbad[n], held_before[n], reserved_grants(n));
          errors++;
        end
        seen_relbad[n] = 0;
      end
    end

    // END CHECKS
    for (int n = 0; n < Nodes; n++) begin
      longint unsigned ret;
      ret = 0;
      for (int v = 0; v < NumVoqs; v++) ret += returned[n][v];
      $display("node %0d: demand %0d B, sent %0d B, flushed %0d B, returned %0d B; granted %0d B",
               n, demand_bytes[n], sent_bytes[n], flushed_bytes[n], ret, granted_bytes[n]);
      $display(
          "node %0d: grants stale %0d/%0d over cap %0d/%0d, reports %0d stale %0d/%0d bad %0d/%0d",
          n, seen_stale[n], exp_stale[n], seen_overcap[n], exp_overcap[n], reports_seen[n],
          seen_rstale[n], exp_rstale[n], seen_rbad[n], exp_rbad[n]);
      if (seen_stale[n] != exp_stale[n] || seen_overcap[n] != exp_overcap[n]) begin
        $error("node %0d: grant event counts differ from the model", n);
        errors++;
      end
      if (seen_rstale[n] != exp_rstale[n] || seen_rbad[n] != exp_rbad[n]) begin
        $error("node %0d: report event counts differ from the model", n);
        errors++;
      end
      if (kept_exp[n].size() != 0 || kept_seen[n] == 0) begin
        $error("node %0d: %0d kept reports passed on, %0d never passed on", n, kept_seen[n],
               kept_exp[n].size());
        errors++;
      end
      // The links deliver a cell per cell time at most, which the engine takes at these loads.
      if (seen_ctrl_overrun[n] != 0) begin
        $error("node %0d: %0d control overruns", n, seen_ctrl_overrun[n]);
        errors++;
      end
      if (seen_malformed[n] != exp_malformed[n] || seen_relbad[n] != 0) begin
        $error("node %0d: %0d malformed (%0d expected), %0d bad releases", n, seen_malformed[n],
               exp_malformed[n], seen_relbad[n]);
        errors++;
      end
      if (test == "forged" && exp_rbad[n] == 0) begin
        $error("node %0d: no forged report reached the scheduler", n);
        errors++;
      end
    end
    $display("control: %0d cells, %0d messages; max egress occupancy %0d granules", ctrl_cells,
             ctrl_msgs, max_occupied);
    if (test == "urgent_order") begin
      $display("urgent_order: %0d probes timed, worst %0d cycles, bound %0d", probes_timed,
               probe_worst, probe_bound);
      if (probes_timed != 16 * 2 * Nodes) begin
        $error("urgent_order: %0d of %0d probes timed", probes_timed, 16 * 2 * Nodes);
        errors++;
      end
    end
    if (test == "cell_format") begin
      int unsigned counts;
      counts = 0;
      for (int k = 1; k <= MaxMsgs; k++) begin
        if (count_seen[k] != 0) counts++;
        if (count_seen[k] != 0) $display("cells with %0d messages: %0d", k, count_seen[k]);
      end
      if (counts < 3 || shrunk == 0) begin
        $error("cell_format: %0d message counts and %0d shorter cells seen", counts, shrunk);
        errors++;
      end
    end
    if (!drained()) begin
      for (int n = 0; n < Nodes; n++) begin
        $display("node %0d: %0d updates, %0d stamps, %0d granules held", n, upd_fifo[n].size(),
                 stamp_exp[n].size(), occupied[n]);
        for (int v = 0; v < NumVoqs; v++) begin
          if (vq[n][v].size() != 0) begin
            $display("node %0d voq %0d: %0d cells queued, %0d tokens, last report demand %0d", n,
                     v, vq[n][v].size(), tokens[n][v], last_demand[n][v]);
          end
          if (flow[n][v].size() != 0) begin
            $display("node %0d ctx %0d: %0d sequence numbers open, next %0d top %0d", n, v,
                     flow[n][v].size(), rsq_next[n][v], rsq_top[n][v]);
          end
        end
      end
      $error("traffic did not drain");
      errors++;
    end
    if (!settled()) begin
      for (int n = 0; n < Nodes; n++) begin
        $display("node %0d: %0d grants still reserved", n, reserved_grants(n));
        for (int v = 0; v < NumVoqs; v++) begin
          if (last_credit[n][v] != 0 || last_demand[n][v] != 0) begin
            $display("node %0d voq %0d: last report credit %0d demand %0d", n, v,
                     last_credit[n][v], last_demand[n][v]);
          end
        end
      end
      $error("credit or reservations did not return to zero");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
