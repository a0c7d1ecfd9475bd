  // FAULT, RECOVERY AND FORGERY TESTS

  localparam logic [15:0] RegPh = 16'h0130;
  localparam logic [15:0] RegPhFlap = 16'h0140;
  localparam logic [15:0] RegPhKeepalive = 16'h0138;
  localparam int unsigned PlaneDownCount = 80;
  localparam int unsigned PlaneUpCount = 88;
  localparam int unsigned DownErrorsCount = 256;
  localparam int unsigned DownKeepaliveCount = 264;
  localparam int unsigned DownLinkCount = 272;
  localparam int unsigned GrantStaleCount = 33;
  localparam int unsigned ReportStaleCount = 35;
  localparam int unsigned GapDiscardCount = 67;
  localparam int unsigned CtrlOverrunCount = 43;
  localparam int unsigned FarResyncCount = 45;
  localparam int unsigned FloodAdapter = 1;
  localparam longint FloodCycles = 2000;
  localparam longint FloodCellCycles = 16;  // 8 grants and 6 reports, from the engine's rate
  localparam int unsigned FarSrc = 2;
  localparam int unsigned FarDst = 3;
  localparam int unsigned FarCls = 1;
  localparam int unsigned FarStep = 12;
  localparam int unsigned FarGrants = 3;
  localparam int unsigned CatchLimit = 16;
  localparam int unsigned HeldSrc = 0;
  localparam int unsigned HeldDst = 2;
  localparam int unsigned HeldPort = 1;
  localparam int unsigned HeldCls = 0;
  localparam longint HeldCycles = 3000;
  localparam int unsigned HeldAhead = 8;
  localparam int unsigned PulledPlane = 5;
  localparam int unsigned FlapPlane = 3;
  localparam int unsigned JoinSlack = 200;  // keepalive arrival, link up and status poll
  localparam int unsigned MalformedCount = 32;
  localparam int unsigned BurstAdapter = 2;
  localparam int unsigned RatedBursts = 12;
  localparam int unsigned RatedSlots = 8;  // one cell per link every 128 cycles, the engine's own rate
  localparam longint FullCycles = 1024;
  localparam longint BurstDrain = 256;
  localparam longint ReleaseGap = 64;

  typedef enum int {
    PlaneDown,
    PlaneUp,
    PlaneDownErrors,
    PlaneDownKeepalive,
    PlaneDownLink
  } plane_count_e;

  longint plane_cnt[SysAdapters][5][NumPlanes];
  longint plane_start[SysAdapters][5][NumPlanes];
  longint forged_stale_grants[SysAdapters];
  longint forged_stale_reports[SysAdapters];
  int expected_pulls[NumPlanes];
  int expected_joins[NumPlanes];
  sys_pkt pull_victim;
  int flushes;
  longint flood_base[3];
  longint forged_at = -1;
  longint far_seen = -1;
  longint far_back = -1;

  function automatic bit is_fault_test();
    return env.test inside {"fault_pull", "pull_jumbo", "flap", "forged", "grant_beyond", "flush_grant",
                        "ctrl_flood", "forged_far", "forged_pause", "ctrl_burst", "ctrl_pack"};
  endfunction

  // PLANE EVENT COUNTERS
  task automatic read_plane_counts(int a);
    logic [31:0] value;
    int unsigned base[5];
    base = '{PlaneDownCount, PlaneUpCount, DownErrorsCount, DownKeepaliveCount, DownLinkCount};
    for (int k = 0; k < 5; k++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        reg_read(a, RegCounter + 16'(4 * (base[k] + p)), value);
        plane_cnt[a][k][p] = value;
      end
    end
  endtask

  task automatic snapshot_plane_counts();
    for (int a = 0; a < SysAdapters; a++) begin
      read_plane_counts(a);
      plane_start[a] = plane_cnt[a];
    end
  endtask

  // Every plane event since the snapshot must be one the test caused.
  task automatic check_plane_counts();
    string names[5];
    names = '{"down", "up", "down_errors", "down_keepalive", "down_link"};
    for (int a = 0; a < SysAdapters; a++) begin
      read_plane_counts(a);
      for (int p = 0; p < NumPlanes; p++) begin
        longint want[5];
        want = '{expected_pulls[p], expected_joins[p], 0, 0, expected_pulls[p]};
        for (int k = 0; k < 5; k++) begin
          longint got;
          got = plane_cnt[a][k][p] - plane_start[a][k][p];
          if (got != 0 || want[k] != 0)
            $display("RESULT plane_counter adapter=%0d plane=%0d name=%s expected=%0d read=%0d", a, p,
                     names[k], want[k], got);
          if (got != want[k])
            env.fail($sformatf("adapter %0d plane %0d counted %0d %s events, expected %0d", a, p, got,
                               names[k], want[k]));
        end
      end
    end
  endtask

  task automatic read_count(int a, int unsigned n, output longint value);
    logic [31:0] data;
    reg_read(a, RegCounter + 16'(4 * n), data);
    value = data;
  endtask

  // PULL AND REJOIN
  task automatic pull_plane(int p);
    env.pulled[p] = 1'b1;
    expected_pulls[p]++;
    env.tolerate(-1, env.now + 500);
    $display("RESULT pull plane=%0d cycle=%0d", p, env.now);
  endtask

  // Polls STATUS of every adapter until plane p is back in its spray mask.
  longint joined[SysAdapters];

  task automatic wait_join(int p, longint limit_cycles);
    longint limit;
    limit = env.now + limit_cycles;
    fork
      begin
        for (int a = 0; a < SysAdapters; a++) begin
          automatic int ad = a;
          joined[ad] = -1;
          fork
            begin
              logic [31:0] status;
              bit slverr;
              while (env.now < limit) begin
                apb(ad, 1'b0, RegStatus, '0, status, slverr);
                if (status[8+p] === 1'b1) begin
                  joined[ad] = env.now;
                  break;
                end
              end
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // SETUP
  task automatic fault_setup(ref string size);
    case (env.test)
      "fault_pull": begin
        env.hdr_ppb = 5000;
        env.pay_ppb = 5000;
        env.ctrl_drop_ppb = 1000000;
        env.ctrl_bad_ppb = 1000000;
        env.allow_src_gap = 1'b1;
        env.spray_check = 1'b0;
        env.measure = 30000;
        size = "1500";
      end
      "pull_jumbo": begin
        set_all_to_all(300.0, 4, 1);
        env.allow_src_gap = 1'b1;
        env.spray_check = 1'b0;
        env.measure = 20000;
        size = "9216";
      end
      "flap": begin
        set_all_to_all(300.0, 4, 1);
        env.allow_src_gap = 1'b1;
        env.spray_check = 1'b0;
        size = "1500";
      end
      "forged": begin
        set_all_to_all(300.0, 4, 2);
        env.dup_ppb = 100000;
        env.mis_ppb = 100000;
        env.spray_check = 1'b0;
        env.measure = 20000;
        size = "1500";
      end
      "grant_beyond": begin
        set_all_to_all(300.0, 4, 2);
        env.measure = 20000;
        size = "1500";
      end
      "ctrl_flood": begin
        env.measure = 12000;
        size = "1500";
      end
      "forged_far": begin
        set_all_to_all(300.0, 4, 2);
        env.allow_src_gap = 1'b1;
        env.measure = 20000;
        size = "1500";
      end
      "forged_pause": begin
        set_all_to_all(300.0, 4, 2);
        for (int a = 0; a < SysAdapters; a++) env.src_ports[a] = {0, 2, 3};
        env.src_dests[HeldSrc] = {HeldDst};
        env.src_ports[HeldSrc] = {HeldPort};
        env.src_classes[HeldSrc] = {HeldCls};
        env.src_gbps[HeldSrc] = 150.0;
        env.port_gbps[HeldPort] = 100.0;
        env.allow_adm_drop = 1'b1;
        env.measure = 20000;
        size = "1500";
      end
      "ctrl_burst": begin
        set_all_to_all(300.0, 4, 4);
        env.ctrl_drop_ppb = 10000000;
        env.ctrl_bad_ppb = 10000000;
        env.burst_bad_plane[2] = 1'b1;
        env.burst_bad_plane[5] = 1'b1;
        env.msg_check = 1'b1;
        env.measure = 10000;
        size = "imix";
      end
      "ctrl_pack": begin
        set_all_to_all(300.0, 4, 1);
        for (int a = 0; a < SysAdapters; a++) begin
          env.src_classes[a].delete();
          for (int c = 0; c < 5 + a; c++) env.src_classes[a].push_back(c);
        end
        env.ctrl_drop_ppb = 50000000;
        env.ctrl_bad_ppb = 50000000;
        env.msg_check = 1'b1;
        env.measure = 15000;
        size = "imix";
      end
      "flush_grant": begin
        set_all_to_all(200.0, 4, 1);
        for (int a = 1; a < SysAdapters; a++) env.src_ports[a] = {1, 2, 3};
        env.src_dests[0] = {1};
        env.src_ports[0] = {0};
        env.src_gbps[0] = 150.0;
        env.port_gbps[0] = 100.0;
        env.allow_src_gap = 1'b1;
        env.measure = 20000;
        size = "9216";
      end
      default: ;
    endcase
  endtask

  task automatic fault_run();
    snapshot_plane_counts();
    case (env.test)
      "fault_pull": test_fault_pull();
      "pull_jumbo": test_pull_jumbo();
      "flap": test_flap();
      "forged": test_forged();
      "grant_beyond": test_grant_beyond();
      "flush_grant": test_flush_grant();
      "ctrl_flood": test_ctrl_flood();
      "forged_far": test_forged_far();
      "forged_pause": test_forged_pause();
      "ctrl_burst": test_ctrl_burst();
      "ctrl_pack": test_ctrl_pack();
      default: ;
    endcase
  endtask

  // RECOVERY
  // The rate is measured from 20 us after the event to the end of the window, which is
  // moved out where needed so that at least RecoverSpan cycles are measured.
  function automatic void hold_for_recovery(longint event_at);
    if (env.win_end < event_at + RecoverCycles + RecoverSpan) env.win_end = event_at + RecoverCycles + RecoverSpan;
  endfunction

  function automatic void check_recovery(longint event_at);
    real offered, delivered;
    offered = 0.0;
    for (int a = 0; a < SysAdapters; a++) offered += env.src_on_rate(a);
    delivered = env.delivered_gbps(event_at + RecoverCycles, env.win_end);
    $display("RESULT recovery event_cycle=%0d from_cycle=%0d to_cycle=%0d delivered_gbps=%.2f offered_gbps=%.2f fraction=%.4f target=0.99",
             event_at, event_at + RecoverCycles, env.win_end, delivered, offered,
             offered > 0.0 ? delivered / offered : 0.0);
    if (delivered < 0.99 * offered)
      env.miss("recovery", $sformatf("%.2f Gb/s delivered from 20 us after cycle %0d to cycle %0d, below 99 %% of the offered %.2f Gb/s",
                                     delivered, event_at, env.win_end, offered));
  endfunction

  // 1e-5 corrupt cells per link, control-cell loss, and a plane pulled at full load.
  task automatic test_fault_pull();
    longint pull_at;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    repeat (env.warm + env.measure / 3) @(posedge clk);
    pull_at = env.now;
    pull_plane(PulledPlane);
    hold_for_recovery(pull_at);
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
    check_recovery(pull_at);
  endtask

  // The pull meets a 9,216-byte packet with a cell inside the plane and more to come.
  function automatic sys_pkt jumbo_in_plane();
    cell_hdr_t h;
    int unsigned k;
    for (int d = 0; d < SysAdapters; d++) begin
      for (int i = 0; i < g_plane[PulledPlane].u_plane.queue[d].size(); i++) begin
        if (!g_plane[PulledPlane].u_plane.queue[d][i].data) continue;
        h = g_plane[PulledPlane].u_plane.queue[d][i].frame[127:0];
        k = stream_key(h.src, h.dest, h.cls);
        if (!env.streams.exists(k)) continue;
        if (env.streams[k].open && env.streams[k].pkt != null && env.streams[k].pkt.decl_len == 9216 &&
            env.streams[k].left > PayloadBytes && h.seq == (env.streams[k].next_seq + SeqMod - 1) % SeqMod)
          return env.streams[k].pkt;
      end
    end
    return null;
  endfunction

  task automatic test_pull_jumbo();
    longint pull_at, limit;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    repeat (env.warm + env.measure / 3) @(posedge clk);
    limit = env.now + 20000;
    while (env.now < limit && pull_victim == null) begin
      @(negedge clk);
      pull_victim = jumbo_in_plane();
    end
    if (pull_victim == null) env.fail("no 9,216-byte packet spanned the plane");
    else $display("RESULT pull_jumbo packet=%s bytes_left=%0d", pull_victim.name(),
                  env.streams[stream_key(pull_victim.src, pull_victim.dst, pull_victim.cls)].left);
    @(posedge clk);
    pull_at = env.now;
    pull_plane(PulledPlane);
    hold_for_recovery(pull_at);
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
    check_recovery(pull_at);
  endtask

  // Failures soon after each rejoin double the clean interval up to 8 times, and a
  // failure after a long run restores it.
  task automatic test_flap();
    int unsigned clean, hold, down, up;
    int factor[6];
    longint back;
    clean = 1000;
    hold = 8000;
    down = 1500;
    up = 2000;
    void'($value$plusargs("clean=%d", clean));
    void'($value$plusargs("flap_hold=%d", hold));
    void'($value$plusargs("down=%d", down));
    void'($value$plusargs("up=%d", up));
    factor = '{1, 2, 4, 8, 8, 1};
    for (int a = 0; a < SysAdapters; a++) begin
      reg_write(a, RegPhClean, clean);
      reg_write(a, RegPhFlap, hold);
    end
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + 2 * hold + 25 * clean + 6 * down + 4 * up + 4 * env.warm;
    sources(1'b1);
    repeat (hold + env.warm) @(posedge clk);
    for (int k = 0; k < 6; k++) begin
      if (k == 5) repeat (hold + 1) @(posedge clk);
      pull_plane(FlapPlane);
      repeat (down) @(posedge clk);
      env.pulled[FlapPlane] = 1'b0;
      back = env.now;
      wait_join(FlapPlane, factor[k] * clean + 4 * JoinSlack);
      expected_joins[FlapPlane]++;
      for (int a = 0; a < SysAdapters; a++) begin
        longint took;
        took = joined[a] - back;
        $display("RESULT flap number=%0d adapter=%0d clean_cycles=%0d rejoin_cycles=%0d expected_min=%0d",
                 k + 1, a, clean * factor[k], joined[a] < 0 ? -1 : took, clean * factor[k]);
        if (joined[a] < 0)
          env.fail($sformatf("flap %0d: plane %0d not back at adapter %0d within %0d cycles", k + 1,
                             FlapPlane, a, factor[k] * clean + 4 * JoinSlack));
        else if (took < clean * factor[k] || took > clean * factor[k] + JoinSlack)
          env.fail($sformatf("flap %0d: plane %0d rejoined adapter %0d after %0d cycles, expected %0d to %0d",
                             k + 1, FlapPlane, a, took, clean * factor[k], clean * factor[k] + JoinSlack));
      end
      if (k < 4) repeat (up) @(posedge clk);
    end
    repeat (env.warm) @(posedge clk);
    env.win_end = env.now;
    sources(1'b0);
  endtask

  // FORGED CONTROL CELLS
  function automatic cell_t control_cell(int dest, int src, int plane, int count, ctrl_msg_t msgs[$]);
    cell_hdr_t h;
    logic [PayloadBits-1:0] payload;
    h = '0;
    h.ctype = CellControl;
    h.dest = 8'(dest);
    h.src = 8'(src);
    h.plane = 3'(plane);
    h.first_offset = OffsetNone;
    h.msg_count = 4'(count);
    payload = '0;
    foreach (msgs[m]) payload[128*m+:128] = msgs[m];
    return make_cell(h, payload);
  endfunction

  function automatic ctrl_msg_t grant_msg(int sender, int cls, logic [15:0] count);
    ctrl_msg_t msg;
    grant_body_t body;
    body = '0;
    body.grant_cum = count;
    msg = '0;
    msg.mtype = MsgGrant;
    msg.sender = 8'(sender);
    msg.cls = 3'(cls);
    msg.body = body;
    return msg;
  endfunction

  function automatic ctrl_msg_t report_msg(int sender, int cls, logic [15:0] report_seq,
                                            logic [15:0] grant_cum, logic [23:0] backlog);
    ctrl_msg_t msg;
    report_body_t body;
    body = '0;
    body.report_seq = report_seq;
    body.grant_cum = grant_cum;
    body.backlog = backlog;
    msg = '0;
    msg.mtype = MsgReport;
    msg.sender = 8'(sender);
    msg.cls = 3'(cls);
    msg.body = body;
    return msg;
  endfunction

  function automatic void forge(int plane, int dest, cell_t frame, string what);
    env.forge_q[plane][dest].push_back(frame);
    env.injected({"forged ", what});
  endfunction

  // A grant from y to x and a report from x to y must have been seen before they are forged.
  task automatic wait_counts(int x, int y, int cls);
    longint limit;
    limit = env.now + 20000;
    while (env.now < limit && !(env.last_grant.exists(stream_key(x, y, cls)) &&
                                env.last_report.exists(stream_key(y, x, cls))))
      @(posedge clk);
    if (env.now >= limit) env.fail($sformatf("no grant from %0d to %0d or report back seen", y, x));
  endtask

  task automatic test_forged();
    ctrl_msg_t msgs[$];
    ctrl_msg_t msg;
    report_body_t body;
    logic [15:0] g, r;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    repeat (env.warm + 2000) @(posedge clk);

    // source out of range, dropped by the link
    msgs = {grant_msg(9, 0, 16'd1)};
    forge(1, 0, control_cell(0, 9, 1, 1, msgs), "bad source");
    env.expect_more(0, "bad_src", 1);
    repeat (300) @(posedge clk);

    // message counts of 0 and 15
    wait_counts(1, 0, 0);
    msgs = {grant_msg(0, 0, env.last_grant[stream_key(1, 0, 0)])};
    forge(2, 1, control_cell(1, 0, 2, 0, msgs), "message count 0");
    env.expect_more(1, "msg_malformed", 1);
    repeat (300) @(posedge clk);
    forge(3, 1, control_cell(1, 0, 3, 15, msgs), "message count 15");
    env.expect_more(1, "msg_malformed", 1);
    repeat (300) @(posedge clk);

    // wrong sender, illegal type, reserved body bit and oversized backlog in one cell
    wait_counts(3, 2, 0);
    r = env.last_report[stream_key(2, 3, 0)] - 16'd4;
    msgs.delete();
    msgs.push_back(grant_msg(1, 0, env.last_grant[stream_key(3, 2, 0)] + 16'd1));
    msg = grant_msg(2, 0, env.last_grant[stream_key(3, 2, 0)] + 16'd1);
    msg.mtype = msg_type_e'(4'd7);
    msgs.push_back(msg);
    msg = report_msg(3, 0, r, 16'd0, 24'd0);
    body = msg.body;
    body.reserved[0] = 1'b1;
    msg.body = body;
    msgs.push_back(msg);
    msgs.push_back(report_msg(3, 0, r, 16'd0, 24'hFF_FFFF));
    forge(4, 2, control_cell(2, 3, 4, 4, msgs), "malformed slots");
    env.expect_more(2, "msg_malformed", 4);
    repeat (300) @(posedge clk);

    // grant past the cap
    wait_counts(0, 1, 0);
    g = env.last_grant[stream_key(0, 1, 0)] + 16'd200;
    msgs = {grant_msg(1, 0, g)};
    forge(5, 0, control_cell(0, 1, 5, 1, msgs), "grant past the cap");
    env.expect_more(0, "grant_over_cap", 1);
    repeat (300) @(posedge clk);

    // stale grant and stale report
    wait_counts(2, 1, 1);
    g = env.last_grant[stream_key(2, 1, 1)] - 16'd5;
    msgs = {grant_msg(1, 1, g)};
    forge(6, 2, control_cell(2, 1, 6, 1, msgs), "stale grant");
    forged_stale_grants[2]++;
    r = env.last_report[stream_key(1, 2, 1)] - 16'd3;
    msgs = {report_msg(2, 1, r, env.last_report_grant[stream_key(1, 2, 1)], 24'd4096)};
    forge(7, 1, control_cell(1, 2, 7, 1, msgs), "stale report");
    forged_stale_reports[1]++;
    repeat (300) @(posedge clk);

    // report acknowledging grants never issued
    wait_counts(0, 1, 1);
    r = env.last_report[stream_key(1, 0, 1)] + 16'd1000;
    g = env.last_grant[stream_key(0, 1, 1)] + 16'd300;
    msgs = {report_msg(0, 1, r, g, 24'd4096)};
    forge(0, 1, control_cell(1, 0, 0, 1, msgs), "report past the grants");
    env.expect_more(1, "report_bad", 1);
    tolerate_class(0, 1, 1, env.win_end + env.drain);
    repeat (300) @(posedge clk);

    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  // A grant within the cap but beyond any request is applied. Until the destination
  // has issued that many grants, the source's reports and cells count beyond them, so
  // those counts are lower bounds. The flow must keep its packets flowing.
  task automatic test_grant_beyond();
    ctrl_msg_t msgs[$];
    logic [15:0] g;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    repeat (env.warm + 2000) @(posedge clk);
    wait_counts(2, 3, 1);
    // Two counts ahead can already be covered by grants in flight, so go further.
    g = env.last_grant[stream_key(2, 3, 1)] + 16'd12;
    msgs = {grant_msg(3, 1, g)};
    forge(1, 2, control_cell(2, 3, 1, 1, msgs), "grant beyond requests");
    env.count_floor[3]["report_bad"] = 1'b1;
    env.count_floor[3]["release_bad"] = 1'b1;

    // Cells that spend the forged credit before the catch-up are dropped on arrival, so
    // the forged flow alone may lose packets, each a counted gap.
    env.tolerate_stream(2, 3, 1, env.win_end + env.drain);
    env.count_floor[3]["gap_skip"] = 1'b1;
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  // A grant held in its plane arrives just after its VOQ was flushed. It must be
  // applied, and the next report must acknowledge it.
  task automatic test_flush_grant();
    longint limit, flush_at;
    int unsigned voq;
    int plane;
    cell_t held;
    cell_hdr_t h;
    ctrl_msg_t msg;
    grant_body_t body;
    logic [15:0] g;
    bit found;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    env.tolerate_stream(0, 1, 0, env.win_end + env.drain);
    sources(1'b1);
    repeat (env.warm + env.measure / 3) @(posedge clk);
    env.hold_grant_from = 1;
    env.hold_grant_cls = 0;
    env.hold_grant_to = 0;
    limit = env.now + 20000;
    plane = -1;
    while (env.now < limit && plane < 0) begin
      @(posedge clk);
      for (int p = 0; p < NumPlanes; p++) if (env.held_q[p][0].size() > 0) plane = p;
    end
    if (plane < 0) begin
      env.fail("no grant for the VOQ was seen in the planes");
      env.hold_grant_to = -1;
    end else begin
      held = env.held_q[plane][0][0];
      h = held[127:0];
      found = 1'b0;
      for (int m = 0; m < h.msg_count; m++) begin
        msg = held[128+128*m+:128];
        if (msg.mtype == MsgGrant && msg.sender == 1 && msg.cls == 0) begin
          body = msg.body;
          g = body.grant_cum;
          found = 1'b1;
        end
      end
      voq = (1 << ClassIdW) | 0;
      flush_at = env.now;
      reg_write(0, RegFlush, 32'h8000_0000 | 32'(voq));
      flushes++;
      env.tolerate_stream(0, 1, 0, env.now + 64);
      env.src_gbps[0] = 80.0;
      repeat (2) @(posedge clk);
      env.hold_grant_to = -1;
      for (int p = 0; p < NumPlanes; p++) begin
        while (env.held_q[p][0].size() > 0) env.forge_q[p][0].push_back(env.held_q[p][0].pop_front());
      end
      $display("RESULT flush_grant flush_cycle=%0d grant_released_cycle=%0d grant_cum=%0d", flush_at, env.now, g);

      // the report that follows must acknowledge the grant
      limit = env.now + 20000;
      while (env.now < limit && found && !(env.last_report_grant.exists(stream_key(1, 0, 0)) &&
                                            !env.count_ahead(g, env.last_report_grant[stream_key(1, 0, 0)])))
        @(posedge clk);
      if (!found || env.now >= limit)
        env.fail($sformatf("no report acknowledged grant count %0d sent to the flushed VOQ", g));
      else $display("RESULT flush_grant acknowledged_after=%0d", env.now - flush_at);
    end
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  // CONTROL FLOOD
  // Every idle slot of every link to one adapter carries a full control cell of stale
  // messages, while data runs at full rate everywhere.
  task automatic test_ctrl_flood();
    longint flood_end;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    repeat (env.warm + env.measure / 4) @(posedge clk);
    read_count(FloodAdapter, GrantStaleCount, flood_base[0]);
    read_count(FloodAdapter, ReportStaleCount, flood_base[1]);
    read_count(FloodAdapter, CtrlOverrunCount, flood_base[2]);
    env.flood_from = env.now;
    env.flood_until = env.now + FloodCycles;
    env.flood_to = FloodAdapter;
    env.injected("control flood");
    while (env.now < env.flood_until) @(posedge clk);
    flood_end = env.now;
    hold_for_recovery(flood_end);
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
    check_recovery(flood_end);
  endtask

  // Every flood cell is either taken, and then all its 14 messages are counted stale,
  // or dropped as a control overrun, and real control cells in the flood may be overrun
  // too. The stale counters also count real messages reordered across planes, so they
  // bound the flood cells taken from above only.
  task automatic flood_check();
    longint grants, reports, overruns, least_taken, floor_cells, sent, others;
    int unsigned reports_per_cell;
    reports_per_cell = MaxMsgs - NumClasses;
    read_count(FloodAdapter, GrantStaleCount, grants);
    read_count(FloodAdapter, ReportStaleCount, reports);
    grants -= flood_base[0];
    reports -= flood_base[1];
    overruns = env.got_cnt[FloodAdapter]["ctrl_overrun"] - flood_base[2];
    sent = env.flood_sent[FloodAdapter];
    others = env.ctrl_during[FloodAdapter];
    least_taken = sent - overruns;
    floor_cells = sent - (FloodCycles / FloodCellCycles + CtrlRxDepth + 1);
    if (floor_cells < 0) floor_cells = 0;
    $display("RESULT ctrl_flood adapter=%0d cycles=%0d flood_cells=%0d other_control_cells=%0d overruns=%0d overrun_floor=%0d stale_grants=%0d stale_reports=%0d",
             FloodAdapter, FloodCycles, sent, others, overruns, floor_cells, grants, reports);
    if (sent <= FloodCycles / FloodCellCycles + CtrlRxDepth + 1)
      env.fail($sformatf("the flood delivered %0d cells, no more than the engine takes", sent));
    if (overruns < floor_cells)
      env.fail($sformatf("%0d control overruns counted, but %0d flood cells exceed the engine rate", overruns,
                         floor_cells));
    if (grants < NumClasses * least_taken || reports < reports_per_cell * least_taken)
      env.fail($sformatf("%0d flood cells not counted as overruns, but only %0d stale grants and %0d stale reports",
                         least_taken, grants, reports));
    if (overruns > sent + others)
      env.fail($sformatf("%0d overruns counted, but only %0d flood and %0d other control cells delivered", overruns,
                         sent, others));
    env.expect_more(FloodAdapter, "ctrl_overrun", floor_cells);
    env.count_floor[FloodAdapter]["ctrl_overrun"] = 1'b1;
  endtask

  // CONTROL BURSTS
  // Every plane delivers burst cells to one adapter in the same slots, first one cell a
  // link every 8 slots, which the engine must take without overrun, then one in every
  // slot. Real control cells to the adapter are held in the planes meanwhile, so that
  // every control cell it receives in a burst is a burst cell.
  longint burst_base[4];

  task automatic read_burst_counts(output longint v[4]);
    read_count(BurstAdapter, MalformedCount, v[0]);
    read_count(BurstAdapter, CtrlOverrunCount, v[1]);
    read_count(BurstAdapter, GrantStaleCount, v[2]);
    read_count(BurstAdapter, ReportStaleCount, v[3]);
  endtask

  task automatic run_burst(int every, bit full, longint cycles);
    env.burst_every = every;
    env.burst_full = full;
    env.burst_good = 0;
    env.burst_bad = 0;
    env.burst_malformed = 0;
    env.burst_at.delete();
    env.burst_to = BurstAdapter;
    repeat (cycles) @(posedge clk);
    env.burst_to = -1;
    repeat (BurstDrain) @(posedge clk);
  endtask

  task automatic test_ctrl_burst();
    longint start[4], after[4], overruns, malformed, ceiling, misaligned, rated_cells, full_taken;
    int held;
    bit more;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    repeat (env.warm + 1000) @(posedge clk);
    env.ctrl_hold_to = BurstAdapter;
    repeat (BurstDrain) @(posedge clk);
    read_burst_counts(burst_base);
    env.injected("control burst");

    // rated bursts, aligned on every link, no overrun
    start = burst_base;
    run_burst(RatedSlots, 1'b0, RatedBursts * RatedSlots * CellBeats);
    read_burst_counts(after);
    misaligned = 0;
    foreach (env.burst_at[t]) if (env.burst_at[t] != NumPlanes) misaligned++;
    rated_cells = env.burst_good;
    malformed = after[0] - start[0];
    overruns = after[1] - start[1];
    $display("RESULT ctrl_burst phase=rated cells=%0d corrupted=%0d slots=%0d slots_short=%0d malformed=%0d expected_malformed=%0d overruns=%0d",
             env.burst_good, env.burst_bad, env.burst_at.num(), misaligned, malformed, env.burst_malformed, overruns);
    if (env.burst_good < RatedBursts * (NumPlanes - 1))
      env.fail($sformatf("only %0d rated burst cells were delivered", env.burst_good));
    if (env.burst_at.num() > RatedBursts + 1 || misaligned != 0)
      env.fail($sformatf("the rated burst cells started in %0d cycles, %0d of them not on every link", env.burst_at.num(),
                         misaligned));
    if (overruns != 0)
      env.fail($sformatf("%0d control overruns in bursts of one cell a link every %0d cycles", overruns,
                         RatedSlots * CellBeats));
    if (malformed != env.burst_malformed)
      env.fail($sformatf("%0d malformed messages counted, %0d sent in the %0d rated burst cells", malformed,
                         env.burst_malformed, env.burst_good));

    // a burst in every slot of every link: each cell taken whole or counted as an overrun
    start = after;
    run_burst(1, 1'b1, FullCycles);
    read_burst_counts(after);
    malformed = after[0] - start[0];
    overruns = after[1] - start[1];
    full_taken = env.burst_good - overruns;
    ceiling = FullCycles / FloodCellCycles + CtrlRxDepth + 2;
    $display("RESULT ctrl_burst phase=full cells=%0d corrupted=%0d malformed=%0d overruns=%0d taken=%0d most_taken=%0d stale_grants=%0d stale_reports=%0d",
             env.burst_good, env.burst_bad, malformed, overruns, full_taken, ceiling, after[2] - burst_base[2],
             after[3] - burst_base[3]);
    if (overruns + malformed != env.burst_good)
      env.fail($sformatf("%0d full burst cells delivered, but %0d overruns and %0d cells taken (one malformed message each)",
                         env.burst_good, overruns, malformed));
    if (full_taken > ceiling)
      env.fail($sformatf("%0d full burst cells taken in %0d cycles, more than the engine's rate allows (%0d)", full_taken,
                         FullCycles, ceiling));
    if (after[2] - burst_base[2] < NumClasses * (rated_cells + malformed))
      env.fail($sformatf("%0d stale grants counted, fewer than the %0d in the burst cells taken",
                         after[2] - burst_base[2], NumClasses * (rated_cells + malformed)));
    if (after[3] - burst_base[3] < (MaxMsgs - NumClasses - 1) * malformed)
      env.fail($sformatf("%0d stale reports counted, fewer than the %0d in the burst cells taken",
                         after[3] - burst_base[3], (MaxMsgs - NumClasses - 1) * malformed));
    env.expect_more(BurstAdapter, "msg_malformed", after[0] - burst_base[0]);
    env.expect_more(BurstAdapter, "ctrl_overrun", after[1] - burst_base[1]);

    // held control cells back one at a time, below the engine's rate
    env.ctrl_hold_to = -1;
    held = 0;
    more = 1'b1;
    while (more) begin
      more = 1'b0;
      for (int p = 0; p < NumPlanes; p++) begin
        if (env.held_q[p][BurstAdapter].size() == 0) continue;
        env.forge_q[p][BurstAdapter].push_back(env.held_q[p][BurstAdapter].pop_front());
        held++;
        more = 1'b1;
        repeat (ReleaseGap) @(posedge clk);
      end
    end
    $display("RESULT ctrl_burst held_cells_released=%0d cycle=%0d", held, env.now);
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  // Sources with 5 to 8 classes, so that the messages of a pair fill a cell, end on its
  // last slot or spill into a second one, with control cells lost and corrupted on two
  // planes.
  task automatic test_ctrl_pack();
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  // FORGED CREDIT
  // A class resync loses cells of its own flow alone, each counted.
  function automatic void tolerate_class(int src, int dst, int cls, longint end_cycle);
    string names[$];
    names = {"report_bad", "release_bad", "unsynced", "grant_drop", "dup_late", "gap_skip", "bad_discard"};
    env.tolerate_stream(src, dst, cls, end_cycle);
    foreach (names[k]) env.count_floor[dst][names[k]] = 1'b1;
  endfunction

  // Losses of the pair are counted, in counters that the model bounds from below only.
  function automatic void tolerate_pair(int x, int y, bit both_ways, longint end_cycle);
    string names[$];
    names = {"report_bad", "release_bad", "unsynced", "ahead_drop", "dup_late", "gap_skip", "bad_discard"};
    for (int c = 0; c < NumClasses; c++) begin
      env.tolerate_stream(x, y, c, end_cycle);
      if (both_ways) env.tolerate_stream(y, x, c, end_cycle);
    end
    foreach (names[k]) begin
      env.count_floor[x][names[k]] = 1'b1;
      env.count_floor[y][names[k]] = 1'b1;
    end
  endfunction

  function automatic longint flow_bytes(int src, int dst, int cls);
    longint sum;
    sum = 0;
    for (int p = 0; p < NumPorts; p++)
      if (env.del_flow_bytes.exists(flow_key(src, dst, p, cls))) sum += env.del_flow_bytes[flow_key(src, dst, p, cls)];
    return sum;
  endfunction

  // Grants that together put the source past the catch-up limit, in one cell so that no
  // report of the source can catch up between them.
  task automatic test_forged_far();
    ctrl_msg_t msgs[$];
    logic [15:0] g;
    longint value, base, limit;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    env.watch_src = FarSrc;
    env.watch_dst = FarDst;
    env.watch_cls = FarCls;
    sources(1'b1);
    repeat (env.warm + 2000) @(posedge clk);
    wait_counts(FarSrc, FarDst, FarCls);
    g = env.last_grant[stream_key(FarSrc, FarDst, FarCls)];
    for (int k = 1; k <= FarGrants; k++) msgs.push_back(grant_msg(FarDst, FarCls, g + 16'(k * FarStep)));
    tolerate_pair(FarSrc, FarDst, 1'b1, env.win_end + env.drain);
    forge(2, FarSrc, control_cell(FarSrc, FarDst, 2, FarGrants, msgs), "grants past the catch-up limit");
    forged_at = env.now;
    env.expect_more(FarDst, "report_bad", 1);
    $display("RESULT forged_far cycle=%0d grant_cum_seen=%0d forged_to=%0d steps=%0d catch_limit=%0d", forged_at, g,
             g + 16'(FarGrants * FarStep), FarGrants, CatchLimit);

    // pair resync, then the flow's packets again
    while (env.now < env.win_end && far_seen < 0) begin
      repeat (64) @(posedge clk);
      read_count(FarDst, FarResyncCount, value);
      if (value != 0) far_seen = env.now;
    end
    base = flow_bytes(FarSrc, FarDst, FarCls);
    limit = env.win_end;
    while (far_seen >= 0 && env.now < limit && far_back < 0) begin
      @(posedge clk);
      if (flow_bytes(FarSrc, FarDst, FarCls) >= base + 8 * 1500) far_back = env.now;
    end
    $display("RESULT forged_far resync_seen_after=%0d flow_back_after=%0d", far_seen < 0 ? -1 : far_seen - forged_at,
             far_back < 0 ? -1 : far_back - forged_at);
    if (far_seen < 0) env.fail("no pair resync was counted for the report past the catch-up limit");
    else if (far_back < 0) env.fail($sformatf("flow %0d>%0d class %0d did not deliver 8 packets after its pair resync",
                                              FarSrc, FarDst, FarCls));
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  // A grant within the catch-up limit for a flow whose egress port is paused. The flow
  // alone feeds its port, above the port rate, so that it has backlog to spend the
  // forged credit on. Its cells may only cost the flow's own packets.
  task automatic test_forged_pause();
    ctrl_msg_t msgs[$];
    logic [15:0] g;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    env.watch_src = HeldSrc;
    env.watch_dst = HeldDst;
    env.watch_cls = HeldCls;
    sources(1'b1);
    repeat (env.warm + 2000) @(posedge clk);
    wait_counts(HeldSrc, HeldDst, HeldCls);
    env.held_port[HeldDst][HeldPort] = 1'b1;
    repeat (500) @(posedge clk);
    // Grants already on their way would cover a grant forged past the last one seen, so
    // the forged count is taken from the newest grant that entered a plane.
    g = (env.sent_grant_seen ? env.sent_grant : env.last_grant[stream_key(HeldSrc, HeldDst, HeldCls)]) +
        16'(HeldAhead);
    msgs = {grant_msg(HeldDst, HeldCls, g)};
    tolerate_pair(HeldSrc, HeldDst, 1'b0, env.win_end + env.drain);
    forge(3, HeldSrc, control_cell(HeldSrc, HeldDst, 3, 1, msgs), "grant behind a paused port");
    forged_at = env.now;
    $display("RESULT forged_pause cycle=%0d port=%0d grant_cum=%0d", forged_at, HeldPort, g);
    repeat (HeldCycles) @(posedge clk);
    env.held_port[HeldDst][HeldPort] = 1'b0;
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  // Only cells beyond every real grant may fail the arrival check.
  task automatic forged_credit_check();
    int unsigned dst;
    longint drops;
    dst = env.watch_dst;
    drops = env.got_cnt[dst]["grant_drop"];
    $display("RESULT forged_credit flow=%0d>%0d.c%0d cells_beyond_real_grants=%0d grant_drops=%0d", env.watch_src,
             dst, env.watch_cls, env.forged_credit_cells, drops);
    if (env.forged_credit_cells == 0) env.fail("no cell of the flow was sent on forged credit");
    if (drops > env.forged_credit_cells)
      env.fail($sformatf("adapter %0d dropped %0d cells on arrival, but only %0d were beyond the grants it sent", dst,
                         drops, env.forged_credit_cells));
    for (int a = 0; a < SysAdapters; a++) begin
      longint want;
      want = (env.test == "forged_far" && a == FarDst) ? 1 : 0;
      $display("RESULT counter adapter=%0d name=far_resync expected=%0d read=%0d", a, want, env.got_cnt[a]["far_resync"]);
      if (env.got_cnt[a]["far_resync"] != want)
        env.fail($sformatf("adapter %0d counted %0d class resyncs for reports too far ahead, expected %0d", a,
                           env.got_cnt[a]["far_resync"], want));
      if (a != dst && env.got_cnt[a]["grant_drop"] != 0)
        env.fail($sformatf("adapter %0d dropped %0d cells on arrival with no forged grant toward it", a,
                           env.got_cnt[a]["grant_drop"]));
    end
  endtask

  // COUNTS OF THE FAULT TESTS
  // A lost data cell is skipped once at its destination, whether a plane faulted it, a
  // pull lost it inside the plane, or it never reached a plane.
  task automatic fault_check();
    longint tx_drops, src_gaps, value;
    if (!is_fault_test()) return;
    tx_drops = 0;
    src_gaps = 0;
    for (int a = 0; a < SysAdapters; a++) begin
      env.expect_more(a, "gap_skip", env.pulled_lost[a] + env.src_gap_cells[a]);
      tx_drops += env.got_cnt[a]["tx_down_drop"];
      src_gaps += env.src_gap_cells[a];
      env.count_floor[a]["tx_down_drop"] = 1'b1;
      // Packets in flight at a pull may be refused at admission too, and each refusal
      // outside the tolerance fails on its own at fabric entry.
      if (!(env.test inside {"forged", "grant_beyond", "ctrl_flood", "forged_far", "forged_pause", "ctrl_burst",
                             "ctrl_pack"})) begin
        env.count_floor[a]["pkts"] = 1'b1;
        env.count_floor[a]["ingress_drop"] = 1'b1;
      end
      $display("RESULT lost_cells adapter=%0d in_planes=%0d pulled=%0d never_sent=%0d", a,
               env.cell_lost_data[a], env.pulled_lost[a], env.src_gap_cells[a]);
    end
    $display("RESULT cut_entering_plane=%0d transmit_drops=%0d", env.partial_in, tx_drops);
    if (src_gaps > tx_drops + env.partial_in + flushes)
      env.fail($sformatf("%0d sequence numbers never reached a plane, but only %0d cells were dropped by links and %0d flushed",
                         src_gaps, tx_drops + env.partial_in, flushes));
    if (env.test == "flush_grant") begin
      env.count_floor[0]["ingress_drop"] = 1'b1;
      env.count_floor[0]["flush_cells"] = 1'b1;
      if (env.got_cnt[0]["flush_cells"] == 0) env.fail("the flush removed no cell");
    end
    if (env.test == "pull_jumbo" && pull_victim != null) begin
      if (pull_victim.delivered)
        env.fail({"packet ", pull_victim.name(), " was delivered although a cell of it was lost in the pulled plane"});
      read_count(pull_victim.dst, GapDiscardCount, value);
      $display("RESULT pull_jumbo gap_discards=%0d", value);
      if (value == 0) env.fail($sformatf("adapter %0d counted no packet discarded by a gap", pull_victim.dst));
    end
    if (env.test == "forged") begin
      for (int a = 0; a < SysAdapters; a++) begin
        read_count(a, GrantStaleCount, value);
        $display("RESULT counter adapter=%0d name=grant_stale forged=%0d read=%0d", a, forged_stale_grants[a], value);
        if (value < forged_stale_grants[a])
          env.fail($sformatf("adapter %0d counted %0d stale grants, %0d forged", a, value, forged_stale_grants[a]));
        read_count(a, ReportStaleCount, value);
        $display("RESULT counter adapter=%0d name=report_stale forged=%0d read=%0d", a, forged_stale_reports[a], value);
        if (value < forged_stale_reports[a])
          env.fail($sformatf("adapter %0d counted %0d stale reports, %0d forged", a, value, forged_stale_reports[a]));
      end
    end
    if (env.test == "ctrl_flood") flood_check();
    if (env.test == "ctrl_pack" && (env.msg_cells[MaxMsgs] == 0 || env.split_cells == 0))
      env.fail($sformatf("%0d full control cells and %0d second cells of a build entered the planes, so packing was not stressed",
                         env.msg_cells[MaxMsgs], env.split_cells));
    if (env.test inside {"forged_far", "forged_pause"}) forged_credit_check();
    check_plane_counts();
  endtask
