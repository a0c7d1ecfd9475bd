  // PORT DEFECT TESTS

  localparam logic [15:0] RegSeg = 16'h0104;
  localparam logic [15:0] RegCtrlRefresh = 16'h011C;
  localparam logic [15:0] RegSilent = 16'h0150;
  localparam logic [15:0] RegLowWater = 16'h0280;
  localparam logic [31:0] PhAll = 32'h0000_10FF;  // every plane enabled, error threshold 16
  localparam int unsigned ServedCount = 39;
  localparam int unsigned AdoptedCount = 40;
  localparam int unsigned IgnoredCount = 41;
  localparam int unsigned SilentCount = 42;
  localparam int unsigned LateCount = 49;
  localparam int unsigned ResetAdapter = 1;
  localparam longint ResyncQuiet = 4600;  // reset value of RESYNC
  // The handshake after the quiet time is three control cells each way, each within a
  // control spacing and a plane delay, and then the adoptions. Three quarters of a quiet
  // time cover them, and a retry comes only a whole quiet time later.
  localparam longint HandshakeCycles = 3 * ResyncQuiet / 4;
  localparam longint AdoptSlack = 1024;  // adoptions of every class after the last answer
  localparam int unsigned XoffPlane = 3;
  localparam int unsigned XoffClass = 1;
  localparam longint XoffHoldCycles = 5200;
  localparam int unsigned LeavePlane = 5;
  localparam int unsigned SilentSrc = 2;
  localparam int unsigned SilentDst = 1;
  localparam int unsigned SilentClass = 2;
  localparam logic [31:0] SilentTime = 1500;
  localparam logic [31:0] RefreshStep = 256;
  localparam longint LoneLimit = 6000;
  localparam longint WaterLimit = 20000;
  localparam int unsigned BalanceBursts = 6;
  localparam int unsigned BurstPackets = 12;
  localparam logic [15:0] RegLink = 16'h0114;
  localparam int unsigned SmallCount = 2;  // adapter count of the two-adapter runs
  localparam int unsigned HandPlane = 3;
  localparam int unsigned HandClass = 1;
  localparam int unsigned HandBurst = 30;
  localparam longint HandGap = 2000;
  localparam int unsigned HandFast = 40;
  localparam int unsigned HandSlowMin = 340;
  localparam int unsigned HandSlowMax = 1140;
  localparam int unsigned PeerSrc = 1;
  localparam int unsigned GrantDst = 0;
  localparam int unsigned PeerClass = 2;
  localparam int unsigned PeerPackets = 150;
  localparam int unsigned PeerCells = 40;  // cells the peer sends before each silence, 35 to 45
  localparam int unsigned SlowDelay = 1140;
  localparam int unsigned FastDelay = 40;
  localparam logic [31:0] ServeQuiet = 4700;
  localparam logic [31:0] SlowGrantRate = 80;  // 1/64 byte a cycle per port, a grant every 102 cycles
  localparam int unsigned GrantDropCount = 44;
  localparam int unsigned StreamBytes = 1508;  // in-cell header and 1,500 bytes
  localparam logic [7:0] RoundSpacing = 8'd30;  // 480 cycles
  localparam longint RoundLead = 60;  // grant arrival to the start of the measured packet
  localparam longint RoundSettle = 800;  // the report returning credit leaves within a spacing
  localparam int unsigned RoundRetries = 2;

  // MONITORS
  // Cells are gathered beat by beat at the ports of every adapter, on both sides.
  bit port_watch;
  longint watch_from = -1;
  cell_t tx_gather[SysAdapters][NumPlanes];
  int tx_beats[SysAdapters][NumPlanes];
  cell_t rx_gather[SysAdapters][NumPlanes];
  int rx_beats[SysAdapters][NumPlanes];
  int hellos[SysAdapters][SysAdapters];  // by sender and receiver
  int answers[SysAdapters][SysAdapters];  // by receiver and sender
  longint first_answer[SysAdapters][SysAdapters];
  longint other_msgs[SysAdapters][$];  // arrival times at the reset adapter
  logic [SeqW-1:0] answer_tx_next[NumClasses];
  bit answer_seen[NumClasses];
  longint after_answer_late;  // cells of the silent source behind its answer
  longint balance[NumPlanes] = '{default: 0};  // departed cells of the balanced flow per plane
  int last_seq_on[NumPlanes];  // newest sequence of the held flow per link
  int held_seq = -1, newest_elsewhere = -1;
  longint held_left = -1;
  longint xoff_rise = -1, xoff_fall = -1;
  sys_pkt watch_pkt;
  int watch_lane = -1;
  int quiet_src = SilentSrc, quiet_dst = SilentDst;  // source whose answers and late cells are followed
  logic [SeqW-1:0] peer_seq[$];  // cells of the peer's flow as they leave it
  int peer_fill[$];
  sys_pkt peer_pkts[$];
  int peer_tolerated;
  logic [NumPlanes-1:0] round_used;  // planes of the flow's current round, from its cells
  logic [15:0] round_grant;
  longint round_grant_at = -1;
  longint link_start_at[NumPlanes] = '{default: -1};  // latest cell start of adapter 0 per link

  function automatic bit is_port_test();
    return env.test inside {"reset_answers", "xoff_hold", "plane_leave", "silent_resync", "rx_small",
                        "pack_idle0", "low_water", "flush_balance", "no_end_split", "hand_back",
                        "grant_serve", "latency_round", "latency_mc"};
  endfunction

  // Runs that measure starts against the flow's plane round
  function automatic bit is_round_test();
    return env.test inside {"latency_round", "latency_mc"};
  endfunction

  // Runs that lose cells, reset an adapter or hold a cell for long keep the reset timing.
  function automatic bit port_reset_timing();
    return env.test inside {"reset_answers", "xoff_hold", "plane_leave", "silent_resync", "flush_balance",
                            "hand_back", "grant_serve"};
  endfunction

  // A system of fewer adapters: the others stay out of it, cut off in the planes.
  function automatic void isolate(int count);
    env.adapter_count = count;
    env.first_transfer = 1'b0;
    for (int a = count; a < SysAdapters; a++) begin
      env.src_dests[a].delete();
      for (int d = 0; d < count; d++) begin
        env.cut[a][d] = 1'b1;
        env.cut[d][a] = 1'b1;
      end
    end
  endfunction

  function automatic void port_tx_cell(int a, int plane, cell_t frame);
    cell_hdr_t h;
    ctrl_msg_t msg;
    resync_body_t body;
    h = frame[127:0];
    if (h.ctype != CellControl || h.msg_count > MaxMsgs || h.dest >= SysAdapters) return;
    for (int m = 0; m < h.msg_count; m++) begin
      msg = frame[128+128*m+:128];
      body = msg.body[112:0];
      if (msg.mtype == MsgResyncReq && body.step == StepHello) hellos[a][h.dest]++;
    end
  endfunction

  function automatic void port_rx_cell(int d, int plane, cell_t frame);
    cell_hdr_t h;
    ctrl_msg_t msg;
    resync_answer_t answer;
    h = frame[127:0];
    if (h.ctype == CellData && d == quiet_dst && h.src == quiet_src && answer_seen[h.cls] &&
        env.test inside {"silent_resync", "grant_serve"} && ((answer_tx_next[h.cls] - h.seq) & (SeqMod - 1)) != 0 &&
        ((answer_tx_next[h.cls] - h.seq) & (SeqMod - 1)) < SeqMod / 2)
      after_answer_late++;
    if (h.ctype != CellControl || h.msg_count > MaxMsgs || h.src >= SysAdapters) return;
    for (int m = 0; m < h.msg_count; m++) begin
      msg = frame[128+128*m+:128];
      if (msg.mtype == MsgResyncAck) begin
        answer = msg.body[112:0];
        answers[d][h.src]++;
        if (first_answer[d][h.src] < 0) first_answer[d][h.src] = env.now;
        if (d == quiet_dst && h.src == quiet_src && !answer.single && msg.cls < NumClasses) begin
          if (env.test == "grant_serve" && msg.cls == PeerClass &&
              (!answer_seen[msg.cls] || answer_tx_next[msg.cls] != answer.tx_next))
            tolerate_served(answer.tx_next);
          answer_tx_next[msg.cls] = answer.tx_next;
          answer_seen[msg.cls] = 1'b1;
        end
      end else begin
        other_msgs[d].push_back(env.now);
        if (msg.mtype == MsgGrant && d == 0 && h.src == 1 && msg.cls == 0 && is_round_test()) begin
          grant_body_t grant;
          grant = msg.body;
          if (round_grant_at < 0 || env.count_ahead(grant.grant_cum, round_grant)) begin
            round_grant = grant.grant_cum;
            round_grant_at = env.now;
          end
        end
      end
    end
  endfunction

  // Departures of flow 0 -> 1 class 0, counted when the first beat enters a plane. Cells
  // wait in the link FIFOs after the decision, so the counts are compared once the flow
  // has drained.
  function automatic void check_balance();
    longint most, fewest;
    most = balance[0];
    fewest = balance[0];
    foreach (balance[p]) begin
      if (balance[p] > most) most = balance[p];
      if (balance[p] < fewest) fewest = balance[p];
    end
    $display("RESULT flush_balance cells_per_plane=%p", balance);
    if (most - fewest > 1)
      env.fail($sformatf("flow 0->1 class 0 departed %0d to %0d cells on the planes, more than one apart", fewest,
                         most));
  endfunction

  // The balanced flow sends its first cell after its live set has settled, so its rounds
  // start there and its departures are counted from reset. A count from the start of the
  // test would begin inside the round under way, one cell ahead on some planes.
  always @(posedge clk) begin
    if (env != null && env.test == "flush_balance" && rst_n[0]) begin
      for (int p = 0; p < NumPlanes; p++) begin
        cell_hdr_t h;
        h = ltx_data[0][p][127:0];
        if (ltx_valid[0][p] && ltx_ready[0][p] && ltx_start[0][p] && h.ctype == CellData && h.dest == 1 &&
            h.cls == 0)
          balance[p]++;
      end
    end
  end

  always @(posedge clk) begin
    if (env != null && port_watch && env.now >= watch_from) begin
      for (int a = 0; a < SysAdapters; a++) begin
        for (int p = 0; p < NumPlanes; p++) begin
          cell_hdr_t h;
          if (rst_n[a] && ltx_valid[a][p] && ltx_ready[a][p]) begin
            if (ltx_start[a][p]) begin
              tx_beats[a][p] = 0;
              h = ltx_data[a][p][127:0];
              if (env.test == "grant_serve" && a == PeerSrc && h.ctype == CellData && h.dest == GrantDst &&
                  h.cls == PeerClass) begin
                peer_seq.push_back(h.seq);
                peer_fill.push_back(h.fill);
              end
              if (is_round_test() && a == 0 && h.ctype == CellData && h.dest == 1 && h.cls == 0)
                round_step(p);
              if (a == 0) link_start_at[p] = env.now;
              if (env.test == "xoff_hold" && a == 0 && h.ctype == CellData && h.dest == 0 && h.cls == XoffClass) begin
                if (p == XoffPlane && xoff_fall >= 0 && held_seq < 0) begin
                  held_seq = h.seq;
                  held_left = env.now;
                end
                last_seq_on[p] = h.seq;
              end
            end
            if (tx_beats[a][p] < CellBeats) begin
              tx_gather[a][p][BeatBits*tx_beats[a][p]+:BeatBits] = ltx_data[a][p];
              tx_beats[a][p]++;
              if (tx_beats[a][p] == CellBeats) port_tx_cell(a, p, tx_gather[a][p]);
            end
          end
          if (rst_n[a] && lrx_valid[a][p]) begin
            if (lrx_start[a][p]) rx_beats[a][p] = 0;
            if (rx_beats[a][p] < CellBeats) begin
              rx_gather[a][p][BeatBits*rx_beats[a][p]+:BeatBits] = lrx_data[a][p];
              rx_beats[a][p]++;
              if (rx_beats[a][p] == CellBeats) port_rx_cell(a, p, rx_gather[a][p]);
            end
          end
        end
      end

      // lane of the watched start on the host receive bus of adapter 0
      if (watch_pkt != null && rx_valid[0] && rx_ready[0]) begin
        for (int s = 0; s < HostSegs; s++) begin
          int lane;
          lane = s * SegLanes + int'(rx_seg[0][s].sop_lane);
          if (rx_seg[0][s].sop && rx_data[0][128*lane+:32] == watch_pkt.id) watch_lane = lane;
        end
      end
    end
  end

  task automatic port_watch_reset();
    foreach (hellos[a, b]) hellos[a][b] = 0;
    foreach (answers[a, b]) answers[a][b] = 0;
    foreach (first_answer[a, b]) first_answer[a][b] = -1;
    foreach (other_msgs[a]) other_msgs[a].delete();
    foreach (last_seq_on[p]) last_seq_on[p] = -1;
    foreach (tx_beats[a, p]) tx_beats[a][p] = CellBeats;
    foreach (rx_beats[a, p]) rx_beats[a][p] = CellBeats;
    foreach (answer_seen[c]) answer_seen[c] = 1'b0;
    after_answer_late = 0;
    peer_seq.delete();
    peer_fill.delete();
    round_used = '0;
    watch_from = env.now;
    port_watch = 1'b1;
  endtask

  // SETUP
  function automatic void only_flow(int src, int dst, int port, int cls, real rate);
    foreach (env.src_dests[a]) begin
      env.src_dests[a].delete();
      env.src_ports[a] = {0};
      env.src_classes[a] = {0};
    end
    env.src_dests[src] = {dst};
    env.src_ports[src] = {port};
    env.src_classes[src] = {cls};
    env.src_gbps[src] = rate;
  endfunction

  task automatic port_setup(ref string size);
    int slow_min, slow_max;
    case (env.test)
      "reset_answers": begin
        set_all_to_all(300.0, 4, 2);
        env.allow_src_gap = 1'b1;
        env.spray_check = 1'b0;
        env.measure = 16000;
        size = "imix";
      end
      // The flow's cell held by xoff may leave on another plane, so balance is not checked.
      "xoff_hold": begin
        only_flow(0, 0, 0, XoffClass, 400.0);
        env.port_gbps[0] = 400.0;
        env.ready_permille = 1000;
        env.spray_check = 1'b0;
        env.measure = 12000;
        size = "1500";
      end
      "plane_leave": begin
        set_all_to_all(400.0, 4, NumClasses);
        for (int a = 1; a < SysAdapters; a++) env.src_dests[a].delete();
        env.src_dests[0] = {0, 1, 2};
        foreach (env.port_gbps[p]) env.port_gbps[p] = 200.0;
        env.ready_permille = 1000;
        env.tx_stall_permille = 30;
        env.spray_check = 1'b0;
        env.measure = 14000;
        size = "1500";
      end
      "silent_resync": begin
        set_all_to_all(100.0, 4, 2);
        foreach (env.src_dests[a]) env.src_dests[a] = {0, 3};
        env.src_dests[SilentSrc] = {SilentDst};
        env.src_ports[SilentSrc] = {0};
        env.src_classes[SilentSrc] = {SilentClass};
        env.src_gbps[SilentSrc] = 400.0;
        env.port_gbps[0] = 100.0;
        env.allow_src_gap = 1'b1;
        env.allow_adm_drop = 1'b1;
        env.measure = 24000;
        size = "1500";
      end
      "rx_small": begin
        set_all_to_all(1000.0 / 3.0, NumPorts, NumClasses);
        env.src_dests[0].delete();
        for (int a = 1; a < SysAdapters; a++) env.src_dests[a] = {0};
        foreach (env.port_gbps[p]) env.port_gbps[p] = 400.0;
        env.ready_permille = 1000;
        env.allow_adm_drop = 1'b1;
        env.size_min = 64;
        env.size_max = 65;
        env.measure = 25000;
        size = "random";
      end
      // A plane in a long stall leaves the flow's rounds for many cells, which the balance
      // check counted from the start of traffic does not allow for.
      "hand_back": begin
        only_flow(0, 0, 0, HandClass, 400.0);
        env.spray_check = 1'b0;
        isolate(SmallCount);
        env.src_dests[0].delete();
        env.port_gbps[0] = 400.0;
        env.ready_permille = 1000;
        slow_min = HandSlowMin;
        slow_max = HandSlowMax;
        void'($value$plusargs("slow_min=%d", slow_min));
        void'($value$plusargs("slow_max=%d", slow_max));
        foreach (env.plane_delay[p]) env.plane_delay[p] = slow_min + $urandom % (slow_max - slow_min + 1);
        env.plane_delay[HandPlane] = HandFast;
        size = "1500";
      end
      // Cells that the peer held at the silence and the packets they belong to are lost
      // with its open packets, which the run tolerates at each answer. Every link of the
      // peer stalls and resumes at each silence, and its serve leaves a sequence gap that
      // the parser closes late, so the balance over planes is not checked.
      "grant_serve": begin
        only_flow(PeerSrc, GrantDst, 0, PeerClass, 400.0);
        isolate(SmallCount);
        env.src_dests[PeerSrc].delete();
        env.port_gbps[0] = 400.0;
        env.ready_permille = 1000;
        env.allow_src_gap = 1'b1;
        env.spray_check = 1'b0;
        foreach (env.plane_delay[p]) env.plane_delay[p] = FastDelay;
        env.plane_delay[$urandom%NumPlanes] = SlowDelay;
        quiet_src = PeerSrc;
        quiet_dst = GrantDst;
        size = "1500";
      end
      "latency_round", "latency_mc": begin
        only_flow(0, 1, 0, 0, 400.0);
        isolate(SmallCount);
        env.src_dests[0].delete();
        env.ready_permille = 1000;
        env.track_cells = 1'b1;
        size = "1500";
      end
      // The flushed VOQ also carries a steady flow, so that it holds credit and departs
      // when each flush comes.
      "pack_idle0", "low_water", "flush_balance", "no_end_split": begin
        only_flow(0, 1, 0, 0, 200.0);
        if (env.test != "flush_balance") env.src_dests[0].delete();
        env.port_gbps[0] = 400.0;
        if (env.test == "flush_balance") env.allow_src_gap = 1'b1;
        size = "1500";
      end
      default: ;
    endcase
  endtask

  // Registers written during init
  task automatic port_configure(int a);
    int unsigned water;
    logic [31:0] rdata;
    bit slverr;
    int keepalive;
    // The silent period must exceed the refresh period of the two adapters.
    if (env.test == "grant_serve") begin
      reg_write(a, RegSilent, SilentTime);
      reg_write(a, RegCtrlRefresh, RefreshStep);
      reg_write(a, RegResync, ServeQuiet);
    end
    if (is_round_test()) begin
      reg_read(a, RegCtrl, rdata);
      reg_write(a, RegCtrl, {RoundSpacing, rdata[23:0]});
      keepalive = 1;
      void'($value$plusargs("keepalive=%d", keepalive));
      if (keepalive == 0) begin
        reg_read(a, RegLink, rdata);
        reg_write(a, RegLink, {rdata[31:16], 16'h0});
      end
    end
    if (env.test == "silent_resync") begin
      reg_write(a, RegSilent, SilentTime);
      reg_write(a, RegCtrlRefresh, RefreshStep);
    end
    if (env.test == "pack_idle0" && a == 0) reg_write(a, RegSeg, 32'h0);
    // The field may refuse a value it cannot take, so a pslverr is only printed.
    if (env.test == "low_water" && a == 0) begin
      water = 12175;
      void'($value$plusargs("low_water=%d", water));
      apb(a, 1'b1, RegLowWater, 32'(water), rdata, slverr);
      apb(a, 1'b0, RegLowWater, '0, rdata, slverr);
      $display("RESULT low_water written=%0d reads=%0d", water, rdata);
    end
  endtask

  // PACKETS PUT ON THE HOST BUS BY THE TEST
  int unsigned made;

  function automatic sys_pkt lone(int src, int dst, int port, int cls, int len, pkt_kind_e kind = KindGood,
                                  int wire_bytes = 0);
    sys_pkt p;
    p = new();
    p.id = {8'(src), 8'hE0, 16'(made)};
    made++;
    p.src = src;
    p.dst = dst;
    p.port = port;
    p.cls = cls;
    p.kind = kind;
    p.decl_len = len;
    p.wire_len = wire_bytes > 0 ? wire_bytes : len;
    return p;
  endfunction

  task automatic wait_all_delivered(sys_pkt pkts[$], longint limit_cycles, string what);
    longint limit;
    bit all;
    limit = env.now + limit_cycles;
    do begin
      @(posedge clk);
      all = 1'b1;
      foreach (pkts[i]) all &= pkts[i].delivered;
    end while (!all && env.now < limit);
    foreach (pkts[i]) begin
      if (!pkts[i].delivered)
        env.fail($sformatf("%s: packet %s not delivered within %0d cycles", what, pkts[i].name(), limit_cycles));
      else
        $display("RESULT %s packet=%s sop_to_eop_out=%0d", what, pkts[i].name(), pkts[i].eop_out - pkts[i].sop_in);
    end
  endtask

  task automatic read_status(int a, output logic [31:0] status);
    reg_read(a, RegStatus, status);
  endtask

  // 1. ANSWERS OF EVERY PEER AFTER A RESET
  longint served_base[SysAdapters];
  longint reset_released = -1;
  longint synced_after = -1;

  task automatic test_reset_answers();
    longint tolerate_after;
    logic [31:0] status;
    tolerate_after = 8 * 575 + 4000;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    repeat (env.warm + 4000) @(posedge clk);
    for (int a = 0; a < SysAdapters; a++) if (a != ResetAdapter) read_count(a, ServedCount, served_base[a]);
    port_watch_reset();
    reset_one(ResetAdapter, 40, tolerate_after);
    reset_released = env.now;
    fork
      configure(ResetAdapter);
      while (synced_after < 0) begin
        repeat (32) @(posedge clk);
        read_status(ResetAdapter, status);
        if (status[1] === 1'b1) synced_after = env.now - reset_released;
      end
    join_none
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  task automatic check_reset_answers();
    longint value, bound, window_end;
    logic [31:0] status;
    window_end = -1;
    for (int p = 0; p < SysAdapters; p++) begin
      if (p == ResetAdapter) continue;
      $display("RESULT reset_answers peer=%0d hellos=%0d answers=%0d first_answer_after=%0d", p,
               hellos[ResetAdapter][p], answers[ResetAdapter][p],
               first_answer[ResetAdapter][p] < 0 ? -1 : first_answer[ResetAdapter][p] - reset_released);
      if (hellos[ResetAdapter][p] != 1)
        env.fail($sformatf("adapter %0d sent %0d hellos to peer %0d after its reset, expected one", ResetAdapter,
                           hellos[ResetAdapter][p], p));
      if (answers[ResetAdapter][p] != NumClasses)
        env.fail($sformatf("peer %0d sent %0d resync answers to adapter %0d, expected one per class (%0d)", p,
                           answers[ResetAdapter][p], ResetAdapter, NumClasses));
      if (first_answer[ResetAdapter][p] > window_end) window_end = first_answer[ResetAdapter][p];
      read_count(p, ServedCount, value);
      $display("RESULT counter adapter=%0d name=resync_served expected=%0d read=%0d", p, NumClasses,
               value - served_base[p]);
      if (value - served_base[p] != NumClasses)
        env.fail($sformatf("peer %0d served %0d classes for adapter %0d, expected %0d", p, value - served_base[p],
                           ResetAdapter, NumClasses));
    end

    // Reports and grants of a pair still in resync are counted as ignored, and nothing else is.
    bound = 0;
    if (window_end >= 0) window_end += AdoptSlack;
    if (synced_after >= 0 && reset_released + synced_after + 64 > window_end)
      window_end = reset_released + synced_after + 64;
    foreach (other_msgs[ResetAdapter][i])
      if (other_msgs[ResetAdapter][i] >= reset_released && other_msgs[ResetAdapter][i] <= window_end) bound++;
    read_count(ResetAdapter, AdoptedCount, value);
    $display("RESULT counter adapter=%0d name=resync_adopted expected=%0d read=%0d", ResetAdapter,
             NumClasses * (SysAdapters - 1), value);
    if (value != NumClasses * (SysAdapters - 1))
      env.fail($sformatf("adapter %0d adopted %0d resync answers, expected %0d", ResetAdapter, value,
                         NumClasses * (SysAdapters - 1)));
    read_count(ResetAdapter, IgnoredCount, value);
    $display("RESULT counter adapter=%0d name=resync_ignored read=%0d most=%0d", ResetAdapter, value, bound);
    if (value > bound)
      env.fail($sformatf("adapter %0d counted %0d resync messages ignored, but only %0d messages came from pairs in resync",
                         ResetAdapter, value, bound));

    $display("RESULT reset_answers pairs_synced_after=%0d bound=%0d", synced_after, ResyncQuiet + HandshakeCycles);
    if (synced_after < 0 || synced_after > ResyncQuiet + HandshakeCycles)
      env.fail($sformatf("adapter %0d had every pair resynced %0d cycles after its reset, expected within %0d",
                         ResetAdapter, synced_after, ResyncQuiet + HandshakeCycles));
    for (int a = 0; a < SysAdapters; a++) begin
      read_status(a, status);
      if (status[1] !== 1'b1) env.fail($sformatf("adapter %0d STATUS %08h: not every pair resynced", a, status));
    end
  endtask

  // 2a. A LONG XOFF OF THE FLOW'S CLASS ON ONE LINK
  function automatic bit flow_start(int a, int p, int dst, int cls);
    cell_hdr_t h;
    h = ltx_data[a][p][127:0];
    return ltx_valid[a][p] && ltx_ready[a][p] && ltx_start[a][p] && h.ctype == CellData && h.dest == dst &&
           h.cls == cls;
  endfunction

  task automatic test_xoff_hold();
    int after;
    longint limit;
    after = 4;
    void'($value$plusargs("xoff_after=%d", after));
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    port_watch_reset();
    sources(1'b1);
    repeat (env.warm + 2000) @(posedge clk);
    limit = env.now + 2000;
    while (env.now < limit && !flow_start(0, XoffPlane, 0, XoffClass)) @(posedge clk);
    if (env.now >= limit) env.fail("the flow sent no cell on the link to be held");
    repeat (after) @(posedge clk);
    env.xoff_forced[XoffPlane][XoffClass] = 1'b1;
    xoff_rise = env.now;
    $display("RESULT xoff_hold plane=%0d class=%0d rise=%0d cycles_after_start=%0d", XoffPlane, XoffClass,
             xoff_rise, after);
    repeat (XoffHoldCycles) @(posedge clk);
    env.xoff_forced[XoffPlane][XoffClass] = 1'b0;
    xoff_fall = env.now;
    foreach (last_seq_on[p]) if (p != XoffPlane && last_seq_on[p] > newest_elsewhere) newest_elsewhere = last_seq_on[p];
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
    $display("RESULT xoff_hold fall=%0d first_seq_after=%0d left_after_fall=%0d newest_seq_elsewhere_at_fall=%0d",
             xoff_fall, held_seq, held_left < 0 ? -1 : held_left - xoff_fall, newest_elsewhere);
  endtask

  // 2b. A PLANE LEAVES THE SPRAY AND RETURNS, BY ITS LINK AND BY SOFTWARE
  task automatic test_plane_leave();
    longint limit, took;
    logic [31:0] status;
    int hold;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    repeat (env.warm + 1500) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      hold = 500 + $urandom % 501;
      if (k % 2 == 0) begin
        env.link_down[LeavePlane][0] = 1'b1;
        $display("RESULT plane_leave event=link_down plane=%0d cycle=%0d hold=%0d", LeavePlane, env.now, hold);
        repeat (hold) @(posedge clk);
        env.link_down[LeavePlane][0] = 1'b0;
      end else begin
        reg_write(0, RegPh, PhAll & ~(32'h1 << LeavePlane));
        $display("RESULT plane_leave event=disable plane=%0d cycle=%0d hold=%0d", LeavePlane, env.now, hold);
        repeat (hold) @(posedge clk);
        reg_write(0, RegPh, PhAll);
      end
      limit = env.now + 8 * CleanCycles + 2000;
      took = env.now;
      do begin
        repeat (16) @(posedge clk);
        read_status(0, status);
      end while (status[8+LeavePlane] !== 1'b1 && env.now < limit);
      if (status[8+LeavePlane] !== 1'b1) env.fail($sformatf("plane %0d did not rejoin adapter 0", LeavePlane));
      $display("RESULT plane_leave rejoin_cycles=%0d", env.now - took);
      repeat (1500) @(posedge clk);
    end
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  // 3. A SILENT SOURCE, THEN NEW PACKETS AFTER ITS RESYNC
  longint silent_at = -1, resynced_at = -1;
  longint adopted_base, late_base;

  task automatic test_silent_resync();
    longint limit, value, cut_at;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    port_watch_reset();
    sources(1'b1);
    repeat (env.warm + 2000) @(posedge clk);
    read_count(SilentDst, AdoptedCount, adopted_base);
    read_count(SilentDst, LateCount, late_base);

    // The source runs out of grants and reports its backlog, then falls silent.
    for (int c = 0; c < NumClasses; c++) env.tolerate_stream(SilentSrc, SilentDst, c, env.win_end + env.drain);
    env.cut[SilentDst][SilentSrc] = 1'b1;
    cut_at = env.now;
    repeat (1500) @(posedge clk);
    env.cut[SilentSrc][SilentDst] = 1'b1;
    $display("RESULT silent_resync grants_cut=%0d silence=%0d", cut_at, env.now);
    limit = env.now + 6 * SilentTime;
    do begin
      repeat (4) @(posedge clk);
      read_count(SilentDst, SilentCount, value);
    end while (value == 0 && env.now < limit);
    env.cut[SilentSrc][SilentDst] = 1'b0;
    env.cut[SilentDst][SilentSrc] = 1'b0;
    if (value == 0) begin
      env.fail($sformatf("adapter %0d never counted source %0d silent", SilentDst, SilentSrc));
    end else begin
      silent_at = env.now;
      $display("RESULT silent_resync silent_seen=%0d after_silence=%0d", silent_at, silent_at - cut_at - 1500);
    end

    // Every packet the source takes from here on must be delivered, in every class.
    limit = env.now + 3 * ResyncQuiet;
    do begin
      repeat (16) @(posedge clk);
      read_count(SilentDst, AdoptedCount, value);
    end while (value < adopted_base + NumClasses && env.now < limit);
    if (value < adopted_base + NumClasses) begin
      env.fail($sformatf("adapter %0d adopted %0d of source %0d's answers", SilentDst, value - adopted_base,
                         SilentSrc));
    end else begin
      resynced_at = env.now;
      $display("RESULT silent_resync resynced=%0d", resynced_at);
    end
    for (int c = 0; c < NumClasses; c++) env.tol_stream[stream_key(SilentSrc, SilentDst, c)] = env.now;
    env.src_classes[SilentSrc] = {0, 1, 2, 3, 4, 5, 6, 7};
    env.port_gbps[0] = 400.0;
    reg_write(SilentDst, RegEcsRate, rate_units(400.0));
    reg_write(SilentDst, RegEgrRate, rate_units(400.0));
    if (env.win_end < env.now + 8000) env.win_end = env.now + 8000;
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  task automatic check_silent_resync();
    longint value, after;
    longint delivered[NumClasses];
    read_count(SilentDst, SilentCount, value);
    $display("RESULT counter adapter=%0d name=silent_source expected=1 read=%0d", SilentDst, value);
    if (value != 1) env.fail($sformatf("adapter %0d counted %0d silent sources, expected 1", SilentDst, value));
    read_count(SilentDst, LateCount, value);
    $display("RESULT counter adapter=%0d name=late expected=%0d read=%0d cells_behind_answer=%0d", SilentDst,
             after_answer_late, value - late_base, after_answer_late);
    if (value - late_base > after_answer_late)
      env.fail($sformatf("adapter %0d dropped %0d cells as late, but only %0d cells of source %0d came behind its answer",
                         SilentDst, value - late_base, after_answer_late, SilentSrc));
    foreach (delivered[c]) delivered[c] = 0;
    after = 0;
    foreach (env.pkts[id]) begin
      sys_pkt p = env.pkts[id];
      if (p.src != SilentSrc || p.dst != SilentDst || resynced_at < 0 || p.sop_in <= resynced_at) continue;
      after++;
      if (p.delivered) delivered[p.cls]++;
    end
    $display("RESULT silent_resync packets_after=%0d delivered_per_class=%p", after, delivered);
    foreach (delivered[c])
      if (delivered[c] == 0) env.fail($sformatf("no packet of class %0d was delivered after the resync", c));
    env.count_floor[SilentDst]["gap_skip"] = 1'b1;
    env.count_floor[SilentDst]["bad_discard"] = 1'b1;
    env.count_floor[SilentDst]["unsynced"] = 1'b1;
  endtask

  // 4. PACKED SMALL PACKETS INTO ONE ADAPTER
  task automatic check_rx_small();
    logic [31:0] value;
    for (int l = 0; l < NumPlanes; l++) begin
      reg_read(0, RegCounter + 16'(4 * (LinkCounters + 16 * l + 7)), value);
      $display("RESULT rx_small link=%0d rx_overrun=%0d", l, value);
    end
  endtask

  // 5. A LONE PACKET WITH PACKING IDLE 0
  task automatic test_pack_idle0();
    int unsigned holds[3];
    sys_pkt sent[$];
    holds = '{0, 64, 4095};
    env.win_start = env.now;
    for (int k = 0; k < 3; k++) begin
      if (k > 0) reg_write(0, RegSeg, holds[k]);
      sent = {lone(0, 1, 1, 2 + k, 64 + $urandom % 87), lone(0, 0, 2, 5 + k, 64 + $urandom % 87)};
      $display("RESULT pack_idle0 hold=%0d lengths=%0d,%0d", holds[k], sent[0].decl_len, sent[1].decl_len);
      foreach (sent[i]) env.inject[0].push_back(sent[i]);
      wait_all_delivered(sent, LoneLimit, $sformatf("pack_idle0 hold %0d", holds[k]));
    end
    env.win_end = env.now;
  endtask

  // 6. A LOW-BUFFER WATERMARK ABOVE THE IDLE BUFFER
  task automatic test_low_water();
    sys_pkt sent[$];
    env.win_start = env.now;
    for (int k = 0; k < 20; k++) sent.push_back(lone(1, 0, k % 4, 0, 1500));
    for (int k = 0; k < 4; k++) sent.push_back(lone(0, 0, 4 + k, 1, 1500));
    foreach (sent[i]) env.inject[sent[i].src].push_back(sent[i]);
    wait_all_delivered(sent, WaterLimit, "low_water");
    env.win_end = env.now;
  endtask

  // 7. FLUSHES IN BURSTS OF ONE VOQ
  task automatic test_flush_balance();
    sys_pkt burst[$];
    int unsigned voq, into, bursts;
    longint limit;
    voq = (1 << ClassIdW) | 0;
    bursts = BalanceBursts;
    void'($value$plusargs("bursts=%d", bursts));
    env.win_start = env.now;
    port_watch_reset();
    sources(1'b1);
    repeat (2000) @(posedge clk);
    for (int b = 0; b < bursts; b++) begin
      burst.delete();
      for (int k = 0; k < BurstPackets; k++) burst.push_back(lone(0, 1, 0, 0, 1500));
      foreach (burst[i]) env.inject[0].push_back(burst[i]);
      limit = env.now + 2000;
      while (burst[0].sop_in < 0 && env.now < limit) @(posedge clk);
      into = 150 + $urandom % 251;
      repeat (into) @(posedge clk);
      reg_write(0, RegFlush, 32'h8000_0000 | 32'(voq));
      env.tolerate_stream(0, 1, 0, env.now + 64);
      $display("RESULT flush_balance burst=%0d cycle=%0d flush_cycles_into_burst=%0d", b, env.now,
               env.now - burst[0].sop_in);
      repeat (4000) @(posedge clk);
    end
    sources(1'b0);
    env.win_end = env.now;
  endtask

  // 8. A PACKET WITH NO END THAT FILLS TWO OR SIX CELLS
  task automatic test_no_end_split();
    int rounds, first;
    sys_pkt cut, next, lead;
    sys_pkt sent[$];
    rounds = 20;
    first = 0;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("lane0_first=%d", first));
    env.win_start = env.now;
    port_watch_reset();
    for (int r = 0; r < rounds; r++) begin
      bit from_lane3;
      from_lane3 = (r + first) % 2 == 0;
      sent.delete();
      // A packet of 11 lanes to another VOQ ends on lane 2, so the cut packet starts on lane 3.
      if (from_lane3) begin
        lead = lone(0, 2, 0, 0, 176);
        cut = lone(0, 1, 1, 3, 472 + $urandom % 229, KindNoEop, 464);
        sent.push_back(lead);
      end else begin
        cut = lone(0, 1, 1, 3, 1416 + $urandom % 285, KindNoEop, 1408);
      end
      next = lone(0, 1, 2, 3, 1500);
      sent.push_back(cut);
      sent.push_back(next);
      while (g_adapter[0].u_src.cur != null || g_adapter[0].u_src.pending.size() != 0 ||
             env.inject[0].size() != 0)
        @(posedge clk);
      watch_pkt = cut;
      watch_lane = -1;
      foreach (sent[i]) env.inject[0].push_back(sent[i]);
      repeat (400) @(posedge clk);
      if (watch_lane != (from_lane3 ? 3 : 0)) begin
        env.fail($sformatf("the testbench started packet %s on lane %0d, not %0d", cut.name(), watch_lane,
                           from_lane3 ? 3 : 0));
      end
      $display("RESULT no_end_split round=%0d received=%0d declared=%0d start_lane=%0d", r, cut.wire_len,
               cut.decl_len, watch_lane);
      sent = {next};
      wait_all_delivered(sent, 4000, "no_end_split");
      repeat (600) @(posedge clk);
    end
    watch_pkt = null;
    env.win_end = env.now;
  endtask

  // 9. HANDED-BACK CELLS UNDER PLANE SKEW
  // The flow sends to its own adapter in bursts. A few cycles after one of its cells
  // leaves on the fast plane, that link holds its class in xoff or stalls its PCS long
  // enough for the next cell to be handed back to a slow plane.
  task automatic test_hand_back();
    string mode, what;
    int events, kind, hold, after, into, on_link, xoff_min, xoff_max;
    sys_pkt burst[$];
    longint limit, last_on_link;
    mode = "mix";
    events = 6;
    xoff_min = 80;
    xoff_max = 600;
    void'($value$plusargs("xoff_min=%d", xoff_min));
    void'($value$plusargs("xoff_max=%d", xoff_max));
    void'($value$plusargs("hand=%s", mode));
    void'($value$plusargs("events=%d", events));
    env.win_start = env.now;
    port_watch_reset();
    for (int e = 0; e < events; e++) begin
      burst.delete();
      for (int k = 0; k < HandBurst; k++) burst.push_back(lone(0, 0, 0, HandClass, 1500));
      foreach (burst[i]) env.inject[0].push_back(burst[i]);

      // Some cells of the burst go on the fast link first. The event follows a cell that
      // came one cell time after the flow's previous one there, so the flow runs at the
      // link rate and its next cell for the link may already be decided.
      into = 2 + $urandom % 12;
      on_link = 0;
      last_on_link = -1;
      limit = env.now + 20000;
      while (env.now < limit) begin
        @(posedge clk);
        if (flow_start(0, HandPlane, 0, HandClass)) begin
          on_link++;
          if (on_link >= into && env.now - last_on_link <= CellBeats) break;
          last_on_link = env.now;
        end
      end
      if (env.now >= limit) begin
        env.fail($sformatf("burst %0d sent no cell on link %0d at the link rate", e, HandPlane));
        break;
      end

      after = 2 + $urandom % 7;
      repeat (after) @(posedge clk);
      kind = mode == "xoff" ? 0 : (mode == "stall" ? 1 : int'($urandom % 2));
      if (kind == 0) begin
        what = "xoff";
        hold = xoff_min + $urandom % (xoff_max - xoff_min + 1);
        env.xoff_forced[HandPlane][HandClass] = 1'b1;
      end else begin
        what = "stall";
        hold = 40 + $urandom % 561;
        env.tx_hold[HandPlane][0] = 1'b1;
      end
      $display("RESULT hand_back event=%0d kind=%s plane=%0d cells_on_link=%0d after=%0d hold=%0d cycle=%0d", e,
               what, HandPlane, on_link, after, hold, env.now);
      repeat (hold) @(posedge clk);
      env.xoff_forced[HandPlane][HandClass] = 1'b0;
      env.tx_hold[HandPlane][0] = 1'b0;
      repeat (HandGap) @(posedge clk);
    end
    env.win_end = env.now;
    $display("RESULT hand_back plane_delays=%p handed_back_cells=%0d", env.plane_delay, env.handed_cells);
  endtask

  // 10. GRANTS IN FLIGHT WHEN A SILENT PEER IS SERVED
  // The peer holds a large backlog and is granted about every 100 cycles, one plane
  // being slow. Its links are then held, so that nothing of it reaches the planes, until
  // the adapter counts it silent. Every packet that had no cell out before the peer's
  // serve must be delivered, and no cell of it may fail the grant check.
  longint grant_base[3];

  task automatic port_rates(int a);
    if (env.test == "grant_serve")
      for (int p = 0; p < NumPorts; p++) reg_write(a, RegEcsRate + 16'(4 * p), SlowGrantRate);
  endtask

  function automatic void tolerate_served(logic [SeqW-1:0] tx_next);
    longint bytes;
    int begun;
    logic [SeqW-1:0] behind;
    bytes = 0;
    foreach (peer_seq[i]) begin
      behind = tx_next - peer_seq[i];
      if (behind != 0 && behind <= SeqMod / 2) bytes += peer_fill[i];
    end
    begun = int'((bytes + StreamBytes - 1) / StreamBytes);
    for (int i = peer_tolerated; i < begun && i < peer_pkts.size(); i++) peer_pkts[i].tolerant = 1'b1;
    if (begun > peer_tolerated) peer_tolerated = begun;
    $display("RESULT grant_serve answer cycle=%0d tx_next=%0d bytes_before=%0d packets_begun=%0d", env.now,
             tx_next, bytes, begun);
  endfunction

  task automatic test_grant_serve();
    int repeats, sent_before, cells;
    longint limit, value, held_at;
    repeats = 4;
    void'($value$plusargs("repeats=%d", repeats));
    env.win_start = env.now;
    port_watch_reset();
    read_count(GrantDst, AdoptedCount, grant_base[0]);
    read_count(GrantDst, LateCount, grant_base[1]);
    read_count(GrantDst, SilentCount, grant_base[2]);
    peer_tolerated = 0;
    peer_pkts.delete();
    $display("RESULT grant_serve plane_delays=%p", env.plane_delay);

    // The peer spends the grants of each silence once its links are free, before its
    // serve, so its backlog is brought back to 150 packets every round.
    for (int r = 0; r < repeats; r++) begin
      while (peer_pkts.size() - peer_tolerated < PeerPackets) begin
        peer_pkts.push_back(lone(PeerSrc, GrantDst, 0, PeerClass, 1500));
        env.inject[PeerSrc].push_back(peer_pkts[$]);
      end
      sent_before = peer_seq.size();
      cells = PeerCells - 5 + $urandom % 11;
      limit = env.now + 30000;
      while (peer_seq.size() < sent_before + cells && env.now < limit) @(posedge clk);
      if (peer_seq.size() < sent_before + cells) begin
        env.fail($sformatf("round %0d: the peer sent %0d cells, %0d expected", r, peer_seq.size() - sent_before,
                           cells));
        break;
      end

      // silence
      for (int p = 0; p < NumPlanes; p++) env.tx_hold[p][PeerSrc] = 1'b1;
      held_at = env.now;
      limit = env.now + 6 * SilentTime + 2000;
      do begin
        repeat (4) @(posedge clk);
        read_count(GrantDst, SilentCount, value);
      end while (value < grant_base[2] + r + 1 && env.now < limit);
      for (int p = 0; p < NumPlanes; p++) env.tx_hold[p][PeerSrc] = 1'b0;
      if (value < grant_base[2] + r + 1) begin
        env.fail($sformatf("round %0d: adapter %0d never counted source %0d silent", r, GrantDst, PeerSrc));
        break;
      end
      $display("RESULT grant_serve round=%0d cells_sent=%0d held=%0d silent_after=%0d", r, peer_seq.size(), held_at,
               env.now - held_at);

      // resync
      limit = env.now + 3 * ServeQuiet;
      do begin
        repeat (16) @(posedge clk);
        read_count(GrantDst, AdoptedCount, value);
      end while (value < grant_base[0] + (r + 1) * NumClasses && env.now < limit);
      if (value < grant_base[0] + (r + 1) * NumClasses) begin
        env.fail($sformatf("round %0d: adapter %0d adopted %0d answers of source %0d, %0d expected", r, GrantDst,
                           value - grant_base[0], PeerSrc, (r + 1) * NumClasses));
        break;
      end
      $display("RESULT grant_serve round=%0d resynced=%0d after_silent=%0d", r, env.now, env.now - held_at);
    end

    // The rest of the backlog drains at the reset grant rate.
    for (int p = 0; p < NumPorts; p++) reg_write(GrantDst, RegEcsRate + 16'(4 * p), rate_units(400.0));
    env.win_end = env.now;
  endtask

  task automatic check_grant_serve();
    longint value;
    int delivered;
    read_count(GrantDst, GrantDropCount, value);
    $display("RESULT counter adapter=%0d name=grant_drop expected=0 read=%0d", GrantDst, value);
    if (value != 0)
      env.fail($sformatf("adapter %0d dropped %0d cells of source %0d for credit beyond the grants issued", GrantDst,
                         value, PeerSrc));
    read_count(GrantDst, LateCount, value);
    $display("RESULT counter adapter=%0d name=late most=%0d read=%0d", GrantDst, after_answer_late,
             value - grant_base[1]);
    if (value - grant_base[1] > after_answer_late)
      env.fail($sformatf("adapter %0d dropped %0d cells as late, but only %0d cells of source %0d came behind an answer",
                         GrantDst, value - grant_base[1], after_answer_late, PeerSrc));
    delivered = 0;
    foreach (peer_pkts[i]) if (peer_pkts[i].delivered) delivered++;
    $display("RESULT grant_serve packets=%0d delivered=%0d tolerated_begun=%0d", peer_pkts.size(), delivered,
             peer_tolerated);
    env.count_floor[GrantDst]["gap_skip"] = 1'b1;
    env.count_floor[GrantDst]["bad_discard"] = 1'b1;
    env.count_floor[GrantDst]["unsynced"] = 1'b1;
    env.count_floor[GrantDst]["dup_late"] = 1'b1;
  endtask

  // 11. START TO FIRST CELL WITH PART OF THE PLANE ROUND USED
  // Each measured packet follows a 64-byte packet of its VOQ whose grant leaves 1,984
  // bytes held, and starts 60 to 75 cycles after that grant reached the adapter. The
  // control spacing holds back the report that would return the credit. A packet sized
  // to fill whole cells goes first where the round must be moved to the planned count.
  int round_plan[$] = {1, 1, 1, 1, 1, 1, 2, 2, 2, 3, 3, 4, 5, 6, 7, 8};

  function automatic void round_step(int plane);
    logic [NumPlanes-1:0] next;
    if (round_used[plane]) $display("RESULT %s plane=%0d taken twice in one round at cycle %0d", env.test, plane, env.now);
    next = round_used | (NumPlanes'(1) << plane);
    round_used = (next == '1) ? '0 : next;
  endfunction

  // Moves the round to the planned count, the 64-byte packet's cell included, then sends
  // that packet once the last grant has settled, and returns when its grant has arrived.
  task automatic round_prime(int k, int want, output sys_pkt primer, output longint granted_at,
                             output longint lag, output bit ok);
    int filler;
    longint limit, started, seen_at;
    sys_pkt fill;
    bit delivered;
    ok = 1'b0;
    filler = (3 * NumPlanes - want - 1 - $countones(round_used)) % NumPlanes;
    if (filler > 0) begin
      fill = lone(0, 1, 1, 0, filler * PayloadBytes - IchBytes);
      env.inject[0].push_back(fill);
      wait_delivered(fill, delivered);
      repeat (RoundSettle) @(posedge clk);
    end

    // credit held, from a grant that nothing else asked for
    while (env.now - round_grant_at < RoundSettle) @(posedge clk);
    primer = lone(0, 1, 1, 0, PrimerBytes);
    started = env.now;
    seen_at = round_grant_at;
    env.inject[0].push_back(primer);
    limit = env.now + 6000;
    while (round_grant_at == seen_at && env.now < limit) @(posedge clk);
    if (round_grant_at == seen_at) begin
      env.fail($sformatf("packet %0d: no grant reached adapter 0 after its 64-byte packet", k));
      return;
    end
    granted_at = round_grant_at;
    lag = primer.sop_in - started;
    ok = 1'b1;
  endtask

  task automatic test_latency_round();
    int packets, want, phase, left, retries;
    longint desired, lag, first, granted_at;
    longint worst[NumPlanes+1];
    logic [26:0] granted, shortfall;
    sys_pkt primer, p;
    bit ok;
    packets = round_plan.size();
    void'($value$plusargs("packets=%d", packets));
    foreach (worst[n]) worst[n] = -1;
    retries = 0;
    env.win_start = env.now;
    port_watch_reset();
    for (int k = 0; k < packets; k++) begin
      want = round_plan[k%round_plan.size()];
      round_prime(k, want, primer, granted_at, lag, ok);
      if (!ok) continue;
      phase = int'((k * 7 + env.seed) % CellBeats);
      desired = granted_at + RoundLead;
      while ((desired - env.release_at[0]) % CellBeats != phase) desired++;
      while (env.now < desired - lag) @(posedge clk);
      if (primer.first_cell < 0)
        env.fail($sformatf("packet %0d: the 64-byte packet had not left when the measured packet was offered", k));

      // measured packet
      left = NumPlanes - $countones(round_used);
      p = lone(0, 1, 0, 0, 1500);
      env.inject[0].push_back(p);
      wait_delivered(p, ok);
      if (!ok) continue;
      first = p.first_cell - p.sop_in;
      granted = granted_before(0, 1, p.sop_in);
      shortfall = p.first_cum[26:0] - granted;
      $display("RESULT latency_round packet=%0d links_left=%0d planned=%0d phase=%0d grant_to_start=%0d sop_to_first_cell=%0d target=%0d",
               k, left, want, (p.sop_in - env.release_at[0]) % CellBeats,
               p.sop_in - granted_at, first, StartTarget);
      $display("RESULT latency_round packet=%0d primer_start=%0d primer_first_cell=%0d grant_count=%0d grant_cycle=%0d start=%0d first_cell_credit_cum=%0d granted_before_start=%0d",
               k, primer.sop_in, primer.first_cell, round_grant, granted_at, p.sop_in, p.first_cum, granted);
      if (left != want) env.fail($sformatf("packet %0d met %0d links left in its round, %0d planned", k, left, want));
      // A packet whose held credit was gone by its start waited for the credit loop, which
      // the target leaves out, so it is measured again from a new 64-byte packet.
      if (shortfall != 0 && !shortfall[26]) begin
        retries++;
        $display("RESULT latency_round packet=%0d measured again: its first cell needed %0d bytes of grant that reached the source after its start",
                 k, shortfall);
        if (retries > RoundRetries) env.fail($sformatf("packet %0d found its held credit gone %0d times", k, retries));
        else k--;
        repeat (RoundSettle) @(posedge clk);
        continue;
      end
      if (first > worst[left]) worst[left] = first;
      retries = 0;
      if (first > StartTarget)
        env.miss("start_latency", $sformatf("packet %0d with %0d links left in its round took %0d cycles from start to first cell, over %0d",
                                            k, left, first, StartTarget));
      repeat (RoundSettle) @(posedge clk);
    end
    env.win_end = env.now;
    $display("RESULT latency_round worst_by_links_left=%p", worst);
    for (int n = 1; n <= NumPlanes; n++)
      if (packets >= round_plan.size() && worst[n] < 0)
        env.fail($sformatf("no measured packet had %0d links left in its round", n));
  endtask

  // 12. START TO FIRST COPY OF A MULTICAST PACKET WITH PART OF THE PLANE ROUND USED
  // As above, but the measured packet goes to a group whose one member is the peer, so its
  // one copy joins the same VOQ. A start that just misses the turn of a link left in the
  // round waits longest when the next link left is far off in the rotation. Each start is
  // therefore placed against the cell boundary, seen at the ports, of the link left that
  // is followed by the longest span without another. The first 16 packets have one link
  // left and take every phase against it. Every other count then takes the two phases
  // that were slowest there.
  localparam int unsigned RoundGroup = 1234;  // the peer alone
  localparam int unsigned RoundSlowPhases = 2;

  // Link left in the round whose boundary is followed by the longest span without one
  function automatic int round_anchor();
    logic [NumPlanes-1:0] left;
    int anchor, longest, span, gap;
    left = ~round_used;
    anchor = -1;
    longest = -1;
    for (int l = 0; l < NumPlanes; l++) begin
      if (!left[l]) continue;
      span = CellBeats;
      for (int m = 0; m < NumPlanes; m++) begin
        if (m == l || !left[m]) continue;
        gap = int'(((link_start_at[m] - link_start_at[l]) % CellBeats + CellBeats) % CellBeats);
        if (gap > 0 && gap < span) span = gap;
      end
      if (span > longest) begin
        anchor = l;
        longest = span;
      end
    end
    return anchor;
  endfunction

  task automatic test_latency_mc();
    int want, phase, seen_phase, left, retries, anchor, k;
    int plan_left[$], plan_phase[$], slow[$];
    longint desired, lag, first, granted_at, base, limit;
    longint worst[NumPlanes+1];
    longint by_phase[CellBeats];
    logic [26:0] granted, shortfall;
    sys_pkt primer, p, copy;
    bit ok;
    group_write(0, RoundGroup, 0, 32'h1 << 1);
    group_check(0, RoundGroup, 0);
    foreach (worst[n]) worst[n] = -1;
    foreach (by_phase[i]) by_phase[i] = -1;
    for (int i = 0; i < CellBeats; i++) begin
      plan_left.push_back(1);
      plan_phase.push_back(int'((i * 7 + env.seed) % CellBeats));
    end
    retries = 0;
    env.win_start = env.now;
    port_watch_reset();
    k = 0;
    forever begin
      // the slowest phases with one link left, for every other count
      if (k == CellBeats && plan_left.size() == CellBeats) begin
        for (int r = 0; r < RoundSlowPhases; r++) begin
          int pick;
          pick = -1;
          foreach (by_phase[i]) begin
            bit taken;
            taken = 1'b0;
            foreach (slow[j]) if (slow[j] == i) taken = 1'b1;
            if (!taken && by_phase[i] >= 0 && (pick < 0 || by_phase[i] > by_phase[pick])) pick = i;
          end
          if (pick < 0) pick = (slow.size() > 0) ? (slow[0] + 1) % CellBeats : 0;
          slow.push_back(pick);
        end
        $display("RESULT latency_mc slowest_phases=%p by_phase=%p", slow, by_phase);
        for (int n = 2; n <= NumPlanes; n++) begin
          foreach (slow[i]) begin
            plan_left.push_back(n);
            plan_phase.push_back(slow[i]);
          end
        end
      end
      if (k >= plan_left.size()) break;
      want = plan_left[k];
      phase = plan_phase[k];
      round_prime(k, want, primer, granted_at, lag, ok);
      if (!ok) begin
        k++;
        continue;
      end

      // start placed against the anchor link, once the 64-byte packet's cell has left
      limit = granted_at + 2000;
      while (primer.first_cell < 0 && env.now < limit) @(posedge clk);
      if (primer.first_cell < 0)
        env.fail($sformatf("packet %0d: the 64-byte packet had not left 2,000 cycles after its grant", k));
      anchor = round_anchor();
      base = link_start_at[anchor];
      desired = granted_at + RoundLead;
      if (desired - lag <= env.now) desired = env.now + lag + 1;
      while ((desired - base) % CellBeats != phase) desired++;
      while (env.now < desired - lag) @(posedge clk);

      // measured packet
      left = NumPlanes - $countones(round_used);
      p = mc_packet(0, RoundGroup, 0, 1500, int'(made));
      made++;
      env.inject[0].push_back(p);
      limit = env.now + 1000;
      while (p.sop_in < 0 && env.now < limit) @(posedge clk);
      copy = p.copies[1];
      if (copy == null) begin
        env.fail($sformatf("packet %0d: multicast packet %s was not taken with a copy to adapter 1", k, p.name()));
        k++;
        continue;
      end
      wait_delivered(copy, ok);
      if (!ok) begin
        k++;
        continue;
      end
      first = copy.first_cell - copy.sop_in;
      seen_phase = int'((copy.sop_in - base) % CellBeats);
      granted = granted_before(0, 1, copy.sop_in);
      shortfall = copy.first_cum[26:0] - granted;
      $display("RESULT latency_mc packet=%0d links_left=%0d planned=%0d anchor_link=%0d phase=%0d planned_phase=%0d grant_to_start=%0d sop_to_first_cell=%0d target=%0d",
               k, left, want, anchor, seen_phase, phase, copy.sop_in - granted_at, first, StartTarget);
      $display("RESULT latency_mc packet=%0d primer_start=%0d primer_first_cell=%0d grant_count=%0d grant_cycle=%0d start=%0d first_cell_credit_cum=%0d granted_before_start=%0d",
               k, primer.sop_in, primer.first_cell, round_grant, granted_at, copy.sop_in, copy.first_cum, granted);
      if (left != want) env.fail($sformatf("packet %0d met %0d links left in its round, %0d planned", k, left, want));
      if (shortfall != 0 && !shortfall[26]) begin
        retries++;
        $display("RESULT latency_mc packet=%0d measured again: its first cell needed %0d bytes of grant that reached the source after its start",
                 k, shortfall);
        if (retries > RoundRetries) begin
          env.fail($sformatf("packet %0d found its held credit gone %0d times", k, retries));
          retries = 0;
          k++;
        end
        repeat (RoundSettle) @(posedge clk);
        continue;
      end
      if (first > worst[left]) worst[left] = first;
      if (left == 1 && first > by_phase[seen_phase]) by_phase[seen_phase] = first;
      retries = 0;
      if (first > StartTarget)
        env.miss("start_latency", $sformatf("multicast packet %0d with %0d links left in its round took %0d cycles from start to the first cell of its first copy, over %0d",
                                            k, left, first, StartTarget));
      repeat (RoundSettle) @(posedge clk);
      k++;
    end
    env.win_end = env.now;
    $display("RESULT latency_mc worst_by_links_left=%p", worst);
    for (int n = 1; n <= NumPlanes; n++)
      if (worst[n] < 0) env.fail($sformatf("no measured multicast packet had %0d links left in its round", n));
  endtask

  // DISPATCH
  task automatic port_run();
    case (env.test)
      "reset_answers": test_reset_answers();
      "xoff_hold": test_xoff_hold();
      "plane_leave": test_plane_leave();
      "silent_resync": test_silent_resync();
      "pack_idle0": test_pack_idle0();
      "low_water": test_low_water();
      "flush_balance": test_flush_balance();
      "no_end_split": test_no_end_split();
      "hand_back": test_hand_back();
      "grant_serve": test_grant_serve();
      "latency_round": test_latency_round();
      "latency_mc": test_latency_mc();
      default: run_window();
    endcase
  endtask

  task automatic port_check();
    if (!is_port_test()) return;
    case (env.test)
      "reset_answers": check_reset_answers();
      "silent_resync": check_silent_resync();
      "rx_small": check_rx_small();
      "grant_serve": check_grant_serve();
      "xoff_hold": begin
        if (env.xoff_rises == 0) env.fail("the plane never raised xoff");
      end
      "flush_balance": begin
        env.count_floor[0]["pkts"] = 1'b1;
        env.count_floor[0]["ingress_drop"] = 1'b1;
        env.count_floor[0]["flush_cells"] = 1'b1;
        env.count_floor[1]["gap_skip"] = 1'b1;
        env.count_floor[1]["bad_discard"] = 1'b1;
        if (env.got_cnt[0]["flush_cells"] == 0) env.fail("the flushes removed no cell");
        check_balance();
      end
      "no_end_split": begin
        if (env.got_cnt[0]["missing_eop"] == 0) env.fail("no packet was counted as a missing end");
      end
      default: ;
    endcase
  endtask
