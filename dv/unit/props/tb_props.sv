// Random legal stimulus for the proof harnesses, so their concurrent properties run in simulation.
module tb_props;
  import chb_pkg::*;

  localparam int Cycles = 20000;
  localparam int CellCycles = 16;
  localparam int LinkFifo = 2;
  localparam int ProgressBound = 74;
  localparam int TiedBound = 67;

  logic clk;
  string harness;
  int seed;
  int run_cycles;
  int flow;
  longint cyc;
  int since_reset;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // RESEQUENCER
  logic rsq_rst_n;
  rsq_cfg_t rsq_cfg;
  logic [NumPlanes-1:0] rsq_live;
  logic rsq_valid;
  rsq_arrival_t rsq_arr;
  logic rsq_out_ready;
  logic rsq_ready;
  logic rsq_flush_valid;
  rsq_flush_t rsq_flush;
  logic rsq_flush_ready;
  logic rsq_rpt_valid;
  rsq_report_t rsq_rpt;
  logic rsq_rpt_ready;
  logic rsq_init_done;
  logic [HandleW-1:0] rsq_free_handle;

  chb_formal_reseq u_reseq (
    .clk_i        (clk),
    .rst_ni       (rsq_rst_n),
    .cfg_i        (rsq_cfg),
    .rx_live_i    (rsq_live),
    .arr_valid_i  (rsq_valid),
    .arr_i        (rsq_arr),
    .flush_valid_i(rsq_flush_valid),
    .flush_i      (rsq_flush),
    .rpt_valid_i  (rsq_rpt_valid),
    .rpt_i        (rsq_rpt),
    .out_ready_i  (rsq_out_ready),
    .arr_ready_o  (rsq_ready),
    .flush_ready_o(rsq_flush_ready),
    .rpt_ready_o  (rsq_rpt_ready),
    .init_done_o  (rsq_init_done),
    .free_handle_o(rsq_free_handle)
  );

  logic [SeqW-1:0] rsq_next[NumContexts];

  task automatic reseq_reset();
    rsq_valid <= 1'b0;
    rsq_arr <= '0;
    rsq_out_ready <= 1'b0;
    rsq_flush_valid <= 1'b0;
    rsq_flush <= '0;
    rsq_rpt_valid <= 1'b0;
    rsq_rpt <= '0;
    rsq_cfg <= '{gap_timeout: 16'd300};
    rsq_live <= '1;
    for (int c = 0; c < NumContexts; c++) rsq_next[c] = '0;
  endtask

  // Sequences aim at the context's next expected, or at the edges of the window.
  function automatic logic [SeqW-1:0] reseq_seq(input int ctx);
    case ($urandom_range(9))
      0: return rsq_next[ctx] + SeqW'($urandom_range(1, 3));
      1: return rsq_next[ctx] - SeqW'($urandom_range(1, 3));
      2: return rsq_next[ctx] + SeqW'(SeqWindow) - SeqW'($urandom_range(1));
      3: return SeqW'($urandom);
      default: return rsq_next[ctx];
    endcase
  endfunction

  task automatic reseq_drive();
    if (rsq_valid && rsq_ready && rsq_arr.seq == rsq_next[rsq_arr.ctx]) begin
      rsq_next[rsq_arr.ctx] = rsq_arr.seq + 1'b1;
    end
    rsq_out_ready <= chance(80);
    if (!(rsq_flush_valid && !rsq_flush_ready)) begin
      rsq_flush_valid <= $urandom_range(999) < 3;
      rsq_flush <= '{ctx: CtxW'($urandom_range(NumContexts - 1)), seq: SeqW'($urandom)};
    end
    if (!(rsq_rpt_valid && !rsq_rpt_ready)) begin
      rsq_rpt_valid <= $urandom_range(999) < 5;
      rsq_rpt <= '{ctx: CtxW'($urandom_range(NumContexts - 1)), next_seq: SeqW'($urandom)};
    end
    if (rsq_valid && !rsq_ready) return;
    rsq_valid <= chance(70) && !u_reseq.held_q[rsq_free_handle] &&
        !(rsq_valid && rsq_arr.handle == rsq_free_handle);
    begin
      rsq_arrival_t a;
      a.ctx = CtxW'($urandom_range(NumContexts - 1));
      a.seq = reseq_seq(int'(a.ctx));
      a.handle = rsq_free_handle;
      a.plane = PlaneW'($urandom);
      a.no_evidence = 1'($urandom);
      a.credit_cum = $urandom;
      rsq_arr <= a;
    end
  endtask

  // VOQ MANAGER
  logic voq_rst_n;
  voq_cfg_t voq_cfg;
  logic [1:0] voq_adm_valid;
  adm_req_t [1:0] voq_adm;
  logic voq_cell_valid;
  logic [VoqW-1:0] voq_cell_voq;
  logic [7:0] voq_cell_charge;
  logic voq_deq_valid;
  logic [VoqW-1:0] voq_deq_voq;
  logic voq_ph_valid;
  logic [AdapterW-1:0] voq_ph_dest;
  logic voq_sw_valid;
  logic [VoqW-1:0] voq_sw_voq;
  logic voq_cell_ready;
  logic voq_init_done;

  chb_formal_voq u_voq (
    .clk_i           (clk),
    .rst_ni          (voq_rst_n),
    .cfg_i           (voq_cfg),
    .adm_req_valid_i (voq_adm_valid),
    .adm_req_i       (voq_adm),
    .cell_valid_i    (voq_cell_valid),
    .cell_voq_i      (voq_cell_voq),
    .cell_charge_i   (voq_cell_charge),
    .deq_valid_i     (voq_deq_valid),
    .deq_voq_i       (voq_deq_voq),
    .ph_flush_valid_i(voq_ph_valid),
    .ph_flush_dest_i (voq_ph_dest),
    .sw_flush_valid_i(voq_sw_valid),
    .sw_flush_voq_i  (voq_sw_voq),
    .cell_ready_o    (voq_cell_ready),
    .init_done_o     (voq_init_done)
  );

  int voq_known[NumVoqs];  // cells in the last update
  int voq_in_flight[NumVoqs];
  longint voq_deq_at[NumVoqs];
  longint voq_flush_until[NumVoqs];
  int voq_total;

  task automatic voq_reset();
    voq_adm_valid <= '0;
    voq_adm <= '0;
    voq_cell_valid <= 1'b0;
    voq_cell_voq <= '0;
    voq_cell_charge <= '0;
    voq_deq_valid <= 1'b0;
    voq_deq_voq <= '0;
    voq_ph_valid <= 1'b0;
    voq_ph_dest <= '0;
    voq_sw_valid <= 1'b0;
    voq_sw_voq <= '0;
    voq_cfg <= '0;
    voq_total = 0;
    for (int v = 0; v < NumVoqs; v++) begin
      voq_known[v] = 0;
      voq_in_flight[v] = 0;
      voq_deq_at[v] = -100;
      voq_flush_until[v] = -1;
    end
  endtask

  // The unit's own updates tell which VOQs hold cells, as they tell the spray scheduler.
  task automatic voq_drive();
    if (u_voq.upd_valid) voq_known[u_voq.upd.voq] = int'(u_voq.upd.cells);
    voq_total = 0;
    for (int v = 0; v < NumVoqs; v++) begin
      if (voq_in_flight[v] > 0 && cyc - voq_deq_at[v] > 4) voq_in_flight[v] = 0;
      voq_total += voq_known[v];
    end

    voq_adm_valid <= voq_init_done ? 2'($urandom) : '0;
    voq_adm <= {adm_req_t'($urandom), adm_req_t'($urandom)};

    if (!(voq_cell_valid && !voq_cell_ready)) begin
      voq_cell_valid <= voq_init_done && voq_total < IngressCells - 8 && chance(60);
      voq_cell_voq <= VoqW'($urandom_range(NumVoqs - 1));
      voq_cell_charge <= 8'($urandom_range(PayloadBytes));
    end

    voq_deq_valid <= 1'b0;
    if (voq_init_done && !voq_deq_valid && chance(60)) begin
      int v;
      v = $urandom_range(NumVoqs - 1);
      if (voq_known[v] - voq_in_flight[v] > 0 && cyc > voq_flush_until[v]) begin
        voq_deq_valid <= 1'b1;
        voq_deq_voq <= VoqW'(v);
        voq_in_flight[v]++;
        voq_deq_at[v] = cyc;
      end
    end

    // A flush keeps dequeues of its VOQs away until well after its notice.
    voq_sw_valid <= 1'b0;
    voq_ph_valid <= 1'b0;
    if (voq_init_done && !voq_sw_valid && $urandom_range(999) < 8) begin
      int v;
      v = $urandom_range(NumVoqs - 1);
      voq_sw_valid <= 1'b1;
      voq_sw_voq <= VoqW'(v);
      voq_flush_until[v] = cyc + 40;
    end else if (voq_init_done && $urandom_range(999) < 3) begin
      int d;
      d = $urandom_range(NumAdapters - 1);
      voq_ph_valid <= 1'b1;
      voq_ph_dest <= AdapterW'(d);
      for (int c = 0; c < NumClasses; c++) voq_flush_until[d*NumClasses+c] = cyc + 60;
    end
  endtask

  // SPRAY SCHEDULER, BALANCE AND PROGRESS
  typedef struct {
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
    logic [7:0] charge;
    logic [SeqW-1:0] stamp_seq;
  } spray_in_t;

  logic bal_rst_n;
  spray_in_t bal_in;
  logic [NumPlanes-1:0] bal_tx_ready;

  chb_formal_spray_balance u_balance (
    .clk_i          (clk),
    .rst_ni         (bal_rst_n),
    .cfg_i          (bal_in.cfg),
    .self_id_i      (bal_in.self_id),
    .voq_upd_valid_i(bal_in.voq_upd_valid),
    .voq_upd_i      (bal_in.voq_upd),
    .elig_valid_i   (bal_in.elig_valid),
    .elig_i         (bal_in.elig),
    .flush_start_valid_i(bal_in.flush_valid),
    .flush_start_voq_i  (bal_in.flush_voq),
    .spray_mask_i   (bal_in.spray_mask),
    .reach_i        (bal_in.reach),
    .xoff_i         (bal_in.xoff),
    .tx_ready_i     (bal_tx_ready),
    .charge_i       (bal_in.charge),
    .stamp_seq_i    (bal_in.stamp_seq)
  );

  logic prg_rst_n;
  spray_in_t prg_in;
  link_cfg_t prg_link_cfg;
  logic prg_init_done;
  logic [NumPlanes-1:0] prg_ctrl_valid;
  logic [NumPlanes-1:0] prg_pcs_ready;
  int prg_stall[NumPlanes];  // PCS stall cycles left per link
  logic [VoqW-1:0] prg_flow;

  chb_formal_spray_progress #(
    .Bound(ProgressBound)
  ) u_progress (
    .clk_i          (clk),
    .rst_ni         (prg_rst_n),
    .cfg_i          (prg_in.cfg),
    .self_id_i      (prg_in.self_id),
    .voq_upd_valid_i(prg_in.voq_upd_valid),
    .voq_upd_i      (prg_in.voq_upd),
    .elig_valid_i   (prg_in.elig_valid),
    .elig_i         (prg_in.elig),
    .flush_start_valid_i(prg_in.flush_valid),
    .flush_start_voq_i  (prg_in.flush_voq),
    .spray_mask_i   (prg_in.spray_mask),
    .reach_i        (prg_in.reach),
    .xoff_i         (prg_in.xoff),
    .link_cfg_i     (prg_link_cfg),
    .init_done_i    (prg_init_done),
    .ctrl_valid_i   (prg_ctrl_valid),
    .ready_i        (prg_pcs_ready),
    .charge_i       (prg_in.charge),
    .stamp_seq_i    (prg_in.stamp_seq),
    .flow_i         (prg_flow)
  );

  // The same harness with the hand-back ports tied off, behind link models
  logic tie_rst_n;
  spray_in_t tie_in;
  logic [NumPlanes-1:0] tie_ready;

  chb_formal_spray_progress #(
    .Bound(TiedBound),
    .HandBack(1'b0)
  ) u_progress_tied (
    .clk_i          (clk),
    .rst_ni         (tie_rst_n),
    .cfg_i          (tie_in.cfg),
    .self_id_i      (tie_in.self_id),
    .voq_upd_valid_i(tie_in.voq_upd_valid),
    .voq_upd_i      (tie_in.voq_upd),
    .elig_valid_i   (tie_in.elig_valid),
    .elig_i         (tie_in.elig),
    .flush_start_valid_i(tie_in.flush_valid),
    .flush_start_voq_i  (tie_in.flush_voq),
    .spray_mask_i   (tie_in.spray_mask),
    .reach_i        (tie_in.reach),
    .xoff_i         (tie_in.xoff),
    .link_cfg_i     ('0),
    .init_done_i    (1'b1),
    .ctrl_valid_i   ('0),
    .ready_i        (tie_ready),
    .charge_i       (tie_in.charge),
    .stamp_seq_i    (tie_in.stamp_seq),
    .flow_i         (prg_flow)
  );

  // Link transmit FIFOs of two cells, one cell leaving every 16 cycles
  typedef struct {
    int fill[NumPlanes];
    longint busy_until[NumPlanes];
  } links_t;

  links_t bal_links;
  links_t tie_links;

  function automatic void links_reset(inout links_t l);
    for (int p = 0; p < NumPlanes; p++) begin
      l.fill[p] = 0;
      l.busy_until[p] = 0;
    end
  endfunction

  function automatic logic [NumPlanes-1:0] links_step(inout links_t l,
                                                      input logic [NumPlanes-1:0] push);
    logic [NumPlanes-1:0] ready;
    for (int p = 0; p < NumPlanes; p++) begin
      if (push[p]) l.fill[p]++;
      if (l.fill[p] > 0 && cyc >= l.busy_until[p]) begin
        l.fill[p]--;
        l.busy_until[p] = cyc + CellCycles;
      end
      ready[p] = l.fill[p] < LinkFifo;
    end
    return ready;
  endfunction

  function automatic spray_in_t spray_idle();
    spray_in_t s;
    s = '{default: '0};
    s.cfg.threshold_shift = 4'd2;
    s.self_id = 8'd1;
    s.spray_mask = '1;
    for (int d = 0; d < NumAdapters; d++) s.reach[d] = '1;
    return s;
  endfunction

  // Flow flags change often, the live sets and xoff now and then. VOQ updates wait for the
  // threshold init walk, as they do for the VOQ manager's own.
  function automatic spray_in_t spray_step(input spray_in_t s, input int quiet_class);
    spray_in_t n;
    n = s;
    n.voq_upd_valid = since_reset > NumVoqs + 2 && chance(40);
    n.voq_upd.voq = VoqW'($urandom_range(NumVoqs - 1));
    n.voq_upd.cells = chance(80) ? (IcellW + 1)'($urandom_range(1, 9)) : '0;
    n.voq_upd.backlog = 24'($urandom_range(4000));
    n.voq_upd.head_charge = 8'($urandom_range(PayloadBytes));
    if (int'(n.voq_upd.voq[ClassW-1:0]) == quiet_class) n.voq_upd.backlog = '0;
    n.elig_valid = chance(30);
    n.elig.voq = VoqW'($urandom_range(NumVoqs - 1));
    n.elig.tokens = 2'($urandom_range(1, 2));
    n.flush_valid = $urandom_range(999) < 5;
    n.flush_voq = VoqW'($urandom_range(NumVoqs - 1));
    if ($urandom_range(999) < 4) n.spray_mask = NumPlanes'($urandom) | NumPlanes'(1 << $urandom_range(NumPlanes - 1));
    if ($urandom_range(999) < 4) begin
      int d;
      d = $urandom_range(NumAdapters - 1);
      n.reach[d] = chance(50) ? '1 : NumPlanes'($urandom);
    end
    if ($urandom_range(999) < 10) n.xoff[$urandom_range(NumPlanes - 1)][$urandom_range(NumClasses - 1)] = chance(30);
    n.charge = 8'($urandom_range(PayloadBytes));
    n.stamp_seq = SeqW'($urandom);
    return n;
  endfunction

  // The PCS of a link stalls now and then, a few times a run past the long stall, and
  // control cells wait until their link takes them.
  task automatic progress_links();
    logic [NumPlanes-1:0] ready;
    logic [NumPlanes-1:0] ctrl;
    prg_init_done <= since_reset > 4;
    for (int p = 0; p < NumPlanes; p++) begin
      if (prg_stall[p] > 0) prg_stall[p]--;
      else if ($urandom_range(9999) < 3) prg_stall[p] = $urandom_range(40, 150);
      else if ($urandom_range(999) < 4) prg_stall[p] = $urandom_range(1, 20);
      ready[p] = prg_stall[p] == 0;
      ctrl[p] = prg_ctrl_valid[p] ? !u_progress.ctrl_ready[p] : chance(1);
    end
    prg_pcs_ready <= ready;
    prg_ctrl_valid <= ctrl;
  endtask

  // REQUEST AND CREDIT UNIT, WITH THE SPRAY SCHEDULER
  logic crd_rst_n;
  glb_cfg_t crd_glb;
  ctrl_cfg_t crd_cfg;
  logic crd_deq_valid;
  logic [VoqW-1:0] crd_deq_voq;
  logic crd_deq_allowed;
  logic crd_enq_valid;
  logic [VoqW-1:0] crd_enq_voq;
  logic [7:0] crd_enq_charge;
  logic crd_flush_valid;
  logic [VoqW-1:0] crd_flush_voq;
  logic crd_grant_valid;
  ctrl_msg_t crd_grant;
  logic crd_rd_valid;
  logic [AdapterW-1:0] crd_rd_dest;
  logic crd_enq_allowed;
  logic crd_flush_allowed;
  logic crd_grant_allowed;
  logic crd_rd_allowed;
  logic [1:0][VoqW-1:0] crd_flows;

  chb_formal_credit u_credit (
    .clk_i          (clk),
    .rst_ni         (crd_rst_n),
    .glb_i          (crd_glb),
    .cfg_i          (crd_cfg),
    .deq_valid_i    (crd_deq_valid),
    .deq_voq_i      (crd_deq_voq),
    .enq_valid_i    (crd_enq_valid),
    .enq_voq_i      (crd_enq_voq),
    .enq_charge_i   (crd_enq_charge),
    .flush_valid_i  (crd_flush_valid),
    .flush_voq_i    (crd_flush_voq),
    .grant_valid_i  (crd_grant_valid),
    .grant_msg_i    (crd_grant),
    .rpt_rd_valid_i (crd_rd_valid),
    .rpt_rd_dest_i  (crd_rd_dest),
    .flows_i        (crd_flows),
    .deq_allowed_o  (crd_deq_allowed),
    .enq_allowed_o  (crd_enq_allowed),
    .flush_allowed_o(crd_flush_allowed),
    .grant_allowed_o(crd_grant_allowed),
    .rd_allowed_o   (crd_rd_allowed)
  );

  logic [15:0] crd_grant_cum[NumVoqs];

  task automatic credit_reset();
    crd_glb <= '{enable: 1'b1, adapter_count: 9'(NumAdapters)};
    crd_cfg <= '{hold: 8'd4, refresh: 16'd300, report_gap: 8'd2, grant_cap: 8'd8, spacing: 8'd0,
                resync_quiet: 16'd0, silent_time: 20'd0};
    crd_deq_valid <= 1'b0;
    crd_deq_voq <= '0;
    crd_enq_valid <= 1'b0;
    crd_enq_voq <= '0;
    crd_enq_charge <= '0;
    crd_flush_valid <= 1'b0;
    crd_flush_voq <= '0;
    crd_grant_valid <= 1'b0;
    crd_grant <= '0;
    crd_rd_valid <= 1'b0;
    crd_rd_dest <= '0;
    for (int v = 0; v < NumVoqs; v++) crd_grant_cum[v] = '0;
  endtask

  // Choices are made between clock edges, once the harness tells which are legal now.
  task automatic credit_drive();
    ctrl_msg_t m;
    grant_body_t g;
    int v;
    #1;
    crd_deq_voq = crd_flows[$urandom_range(1)];
    crd_enq_voq = crd_flows[$urandom_range(1)];
    crd_enq_charge = chance(10) ? 8'd0 : 8'($urandom_range(1, PayloadBytes));
    crd_flush_voq = crd_flows[$urandom_range(1)];
    crd_rd_dest = AdapterW'($urandom_range(NumAdapters - 1));
    v = int'(crd_flows[$urandom_range(1)]);
    g = '0;
    g.grant_cum = crd_grant_cum[v] + 16'($urandom_range(1, 3));
    m = '0;
    m.mtype = MsgGrant;
    m.sender = AdapterIdW'(v / NumClasses);
    m.cls = ClassIdW'(v % NumClasses);
    m.body = 113'(g);
    crd_grant = m;
    #1;
    crd_deq_valid = crd_deq_allowed && chance(70);
    crd_enq_valid = crd_enq_allowed && chance(60);
    crd_flush_valid = crd_flush_allowed && $urandom_range(999) < 10;
    crd_grant_valid = crd_grant_allowed && chance(15);
    if (crd_grant_valid) crd_grant_cum[v] = g.grant_cum;
    crd_rd_valid = crd_rd_allowed && chance(10);
  endtask

  // RESETS
  // The harness under test sees a few resets in mid-traffic. The others stay in reset.
  logic run_reset_n;

  assign rsq_rst_n = run_reset_n && harness == "reseq";
  assign voq_rst_n = run_reset_n && harness == "voq";
  assign bal_rst_n = run_reset_n && harness == "spray_balance";
  assign prg_rst_n = run_reset_n && harness == "spray_progress";
  assign tie_rst_n = run_reset_n && harness == "spray_progress_tied";
  assign crd_rst_n = run_reset_n && harness == "credit";

  task automatic all_reset();
    reseq_reset();
    voq_reset();
    credit_reset();
    bal_in <= spray_idle();
    prg_in <= spray_idle();
    bal_tx_ready <= '1;
    links_reset(bal_links);
    links_reset(tie_links);
    tie_in <= spray_idle();
    tie_ready <= '1;
    prg_link_cfg <= '{keepalive_interval: 16'd500, ctrl_share: 5'd8};
    prg_init_done <= 1'b0;
    prg_ctrl_valid <= '0;
    prg_pcs_ready <= '1;
    for (int p = 0; p < NumPlanes; p++) prg_stall[p] = 0;
  endtask

  // ACTIVITY
  // Each run must exercise the events its properties speak of.
  longint seen[string];

  always @(posedge clk) begin
    if (rsq_rst_n) begin
      if (u_reseq.done_valid) seen["release"]++;
      if (u_reseq.drop_event) seen["drop"]++;
      if (u_reseq.gap_item) seen["gap"]++;
    end
    if (voq_rst_n) begin
      if (u_voq.alloc && u_voq.from_list) seen["list_alloc"]++;
      if (u_voq.alloc && u_voq.u_voq.alloc_recycle) seen["recycle_alloc"]++;
      if (u_voq.take_out) seen["dequeue"]++;
      if (u_voq.splice && u_voq.splice_count != '0) seen["splice"]++;
    end
    if (bal_rst_n) begin
      if (u_balance.counted) seen["counted"]++;
      if (u_balance.deq_valid && u_balance.fenced) seen["fenced"]++;
      if (u_balance.stamp_valid) seen["push"]++;
    end
    if (prg_rst_n) begin
      if (u_progress.leaves) seen["leave"]++;
      if ((u_progress.ret_valid & u_progress.ret_ready) != '0) seen["handback"]++;
      if (u_progress.u_spray.spill_push_q) seen["spill_push"]++;
      if (!seen.exists("longest_wait")) seen["longest_wait"] = 0;
      if (u_progress.waiting && longint'(u_progress.wait_q) > seen["longest_wait"]) begin
        seen["longest_wait"] = longint'(u_progress.wait_q);
      end
    end
    if (tie_rst_n) begin
      if (u_progress_tied.leaves) seen["leave"]++;
      if (!seen.exists("longest_wait")) seen["longest_wait"] = 0;
      if (u_progress_tied.waiting && longint'(u_progress_tied.wait_q) > seen["longest_wait"]) begin
        seen["longest_wait"] = longint'(u_progress_tied.wait_q);
      end
    end
    if (crd_rst_n) begin
      if (u_credit.dep_valid) seen["departure"]++;
      if (u_credit.rpt_msg_valid && u_credit.rpt_msg.mtype == MsgReport) seen["report"]++;
    end
  end

  task automatic require(input string what, input longint least);
    longint n;
    n = seen.exists(what) ? seen[what] : 0;
    if (n < least) $fatal(1, "%s seen %0d times, fewer than %0d", what, n, least);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("harness=%s", harness)) harness = "reseq";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = Cycles;
    void'($urandom(seed));
    if (!$value$plusargs("flow=%d", flow)) flow = $urandom_range(NumVoqs - 1);
    prg_flow = VoqW'(flow);
    crd_flows[0] = VoqW'($urandom_range(NumVoqs - 1));
    crd_flows[1] = VoqW'($urandom_range(NumVoqs - 1));
    cyc = 0;
    since_reset = 0;
    run_reset_n = 1'b0;
    all_reset();
    repeat (3) @(posedge clk);
    run_reset_n <= 1'b1;

    for (int k = 0; k < run_cycles; k++) begin
      @(posedge clk);
      cyc++;
      since_reset++;
      if (cyc > 2 * run_cycles) $fatal(1, "watchdog: run did not finish");
      if (k % 5000 == 4999) begin
        run_reset_n <= 1'b0;
        all_reset();
        repeat ($urandom_range(1, 3)) @(posedge clk);
        run_reset_n <= 1'b1;
        since_reset = 0;
        continue;
      end
      case (harness)
        "reseq": reseq_drive();
        "voq": voq_drive();
        "spray_balance": begin
          bal_tx_ready <= links_step(bal_links, u_balance.tx_valid);
          begin
            spray_in_t n;
            n = spray_step(bal_in, -1);
            if (n.elig_valid && 32'(u_balance.u_spray.token_q[n.elig.voq[ClassW-1:0]][n.elig.voq[VoqW-1:ClassW]]) + 32'(n.elig.tokens) + 2 > DeqTokenMax) n.elig_valid = 1'b0;
            bal_in <= n;
          end
        end
        "spray_progress": begin
          spray_in_t n;
          n = spray_step(prg_in, int'(prg_flow[ClassW-1:0]));
          // keep the watched flow queued and credited most of the time
          if (n.voq_upd_valid && chance(30)) begin
            n.voq_upd.voq = prg_flow;
            n.voq_upd.cells = (IcellW + 1)'(5);
            n.voq_upd.backlog = '0;
          end
          if (n.elig_valid && chance(30)) n.elig = '{voq: prg_flow, tokens: 2'(1)};
          if (n.elig_valid && 32'(u_progress.u_spray.token_q[n.elig.voq[ClassW-1:0]][n.elig.voq[VoqW-1:ClassW]]) + 32'(n.elig.tokens) + 2 > DeqTokenMax) n.elig_valid = 1'b0;
          prg_in <= n;
          progress_links();
        end
        "spray_progress_tied": begin
          spray_in_t n;
          n = spray_step(tie_in, int'(prg_flow[ClassW-1:0]));
          if (n.voq_upd_valid && chance(30)) begin
            n.voq_upd.voq = prg_flow;
            n.voq_upd.cells = (IcellW + 1)'(5);
            n.voq_upd.backlog = '0;
          end
          if (n.elig_valid && chance(30)) n.elig = '{voq: prg_flow, tokens: 2'(1)};
          if (n.elig_valid && 32'(u_progress_tied.u_spray.token_q[n.elig.voq[ClassW-1:0]][n.elig.voq[VoqW-1:ClassW]]) + 32'(n.elig.tokens) + 2 > DeqTokenMax) n.elig_valid = 1'b0;
          tie_ready <= links_step(tie_links, u_progress_tied.tx_valid);
          tie_in <= n;
        end
        "credit": credit_drive();
        default: $fatal(1, "unknown harness %s", harness);
      endcase
    end

    $display("harness %s: %0d cycles of random legal stimulus", harness, run_cycles);
    foreach (seen[k]) $display("  %s %0d", k, seen[k]);
    case (harness)
      "reseq": begin
        require("release", 1000);
        require("drop", 200);
        require("gap", 10);
      end
      "voq": begin
        require("dequeue", 1000);
        require("list_alloc", 100);
        require("recycle_alloc", 100);
        require("splice", 5);
      end
      "spray_balance": begin
        require("counted", 1000);
        require("push", 1000);
        require("fenced", 5);
      end
      "spray_progress": begin
        require("leave", 100);
        // Waits of a whole rotation come from a few seeds only, and which ones moves with
        // every change to the links, so the longest wait is printed and not required.
        // The proof task bound_cover reaches a wait one short of the bound.
        require("handback", 20);
        require("spill_push", 20);
      end
      "spray_progress_tied": begin
        require("leave", 100);
        require("longest_wait", 16);
      end
      "credit": begin
        require("departure", 200);
        require("report", 50);
      end
      default: ;
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
