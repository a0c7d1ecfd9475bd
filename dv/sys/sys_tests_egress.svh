  // EGRESS BUFFER TESTS

  localparam int unsigned BankFreeIdle = 6 * (EgressGranules / 8 - 8);
  // Below this credit count no grant but the focus's is issued (credit note, Grants).
  localparam int unsigned GrantLimit = LowWaterGranules + GrantGranules;
  localparam int unsigned OneCellMax = PayloadBytes - IchBytes;  // longest packet of one cell
  localparam int unsigned EgressDst = 1;
  localparam int unsigned LoneRounds = 16;
  localparam int unsigned LoneEvery = 256;  // cycles between probe packets in a drain
  localparam int unsigned LoneFor = 4096;  // cycles of a drain that get probe packets
  localparam longint FillLimit = 30000;
  localparam longint LimitHold = 1000;  // cycles the buffer stays at its grant limit
  localparam longint ResumeCycles = 1000;  // sources stay on after the release
  localparam longint DrainLimit = 40000;
  localparam longint RateSpan = 2048;
  localparam longint IdleWait = 2000;
  localparam int unsigned PausedPorts = 12;
  localparam int unsigned PausedWeight = 3;  // paused ports get 90 % of the packets

  // BUFFER PROBES
  // The reassembler's free counts and the count the egress credit scheduler grants
  // against are ports of those units. No register shows them.
  bit buffer_watch;
  int unsigned free_now[SysAdapters], bank_now[SysAdapters], credit_now[SysAdapters];
  int unsigned free_least[SysAdapters], bank_least[SysAdapters], credit_least[SysAdapters];

  for (genvar a = 0; a < SysAdapters; a++) begin : g_buffer_probe
    always @(posedge clk) begin
      if (env != null && rst_n[a]) begin
        free_now[a] = g_adapter[a].u_adapter.u_reasm.free_granules_o;
        bank_now[a] = g_adapter[a].u_adapter.u_reasm.bank_free_o;
        credit_now[a] = g_adapter[a].u_adapter.u_egress_credit.free_granules_i;
        if (buffer_watch) begin
          if (free_now[a] < free_least[a]) free_least[a] = free_now[a];
          if (bank_now[a] < bank_least[a]) bank_least[a] = bank_now[a];
          if (credit_now[a] < credit_least[a]) credit_least[a] = credit_now[a];
          if (free_now[a] > EgressGranules || bank_now[a] > BankFreeIdle)
            env.fail($sformatf("adapter %0d egress buffer counts %0d free granules and %0d bank free, above the idle %0d and %0d",
                               a, free_now[a], bank_now[a], EgressGranules, BankFreeIdle));
        end
      end
    end
  end

  function automatic void buffer_watch_start();
    foreach (free_least[a]) begin
      free_least[a] = EgressGranules;
      bank_least[a] = BankFreeIdle;
      credit_least[a] = '1;
    end
    buffer_watch = 1'b1;
  endfunction

  // Once every packet has left, every adapter's buffer must read its idle counts again.
  task automatic check_buffer_idle();
    longint limit;
    bit idle;
    limit = env.now + IdleWait;
    do begin
      @(posedge clk);
      idle = 1'b1;
      foreach (free_now[a]) idle &= free_now[a] == EgressGranules && bank_now[a] == BankFreeIdle;
    end while (!idle && env.now < limit);
    foreach (free_now[a]) begin
      $display("RESULT buffer adapter=%0d free=%0d bank_free=%0d credit_free=%0d least_free=%0d least_bank_free=%0d least_credit_free=%0d",
               a, free_now[a], bank_now[a], credit_now[a], free_least[a], bank_least[a], credit_least[a]);
      if (free_now[a] != EgressGranules || bank_now[a] != BankFreeIdle)
        env.fail($sformatf("adapter %0d egress buffer reads %0d free granules and %0d bank free after the drain, not %0d and %0d",
                           a, free_now[a], bank_now[a], EgressGranules, BankFreeIdle));
    end
  endtask

  function automatic bit is_egress_test();
    return env.test inside {"egress_lone", "egress_stall", "egress_pause", "egress_a2a"};
  endfunction

  // SETUP
  // Three sources converge on one adapter in classes 1 to 7, which leaves class 0, strict
  // at both schedulers, to the one-cell packets sent during a drain.
  function automatic void converge_egress(real rate);
    foreach (env.src_dests[a]) begin
      env.src_dests[a].delete();
      env.src_ports[a].delete();
      env.src_classes[a].delete();
      if (a == EgressDst) continue;
      env.src_dests[a] = {EgressDst};
      env.src_gbps[a] = rate;
      for (int p = 0; p < NumPorts; p++) env.src_ports[a].push_back(p);
      for (int c = 1; c < NumClasses; c++) env.src_classes[a].push_back(c);
    end
  endfunction

  task automatic egress_setup(ref string size);
    env.ready_permille = 1000;
    env.drain = 60000;
    case (env.test)
      "egress_lone": begin
        foreach (env.src_dests[a]) env.src_dests[a].delete();
        env.track_cells = 1'b1;
        env.first_transfer = 1'b0;
      end
      "egress_stall": begin
        converge_egress(160.0);
        env.size_min = 64;
        env.size_max = 300;
        env.measure = 100000;
        size = "random";
      end
      // The unpaused ports keep a share of the packets, and port rates leave the grant
      // pacing above the offered load while most ports are paused.
      "egress_pause": begin
        converge_egress(160.0);
        foreach (env.src_ports[a]) begin
          if (env.src_ports[a].size() == 0) continue;
          env.src_ports[a].delete();
          for (int p = 0; p < NumPorts; p++)
            repeat (p < PausedPorts ? PausedWeight : 1) env.src_ports[a].push_back(p);
        end
        foreach (env.port_gbps[p]) env.port_gbps[p] = 200.0;
        env.size_min = 64;
        env.size_max = 1500;
        env.measure = 100000;
        size = "random";
      end
      "egress_a2a": begin
        set_all_to_all(400.0, NumPorts, NumClasses);
        env.size_min = 64;
        env.size_max = 300;
        env.measure = 6000;
        size = "random";
      end
      default: ;
    endcase
  endtask

  // ONE-CELL PACKETS TO IDLE ADAPTERS
  // Each round every source sends one packet to a different adapter, or one source sends
  // a packet of every class to one adapter, so that up to eight cells are written at once.
  // Nothing else is in the system, so each packet is read out as soon as it is whole.
  task automatic test_egress_lone();
    int rounds;
    longint least, most;
    rounds = LoneRounds;
    void'($value$plusargs("rounds=%d", rounds));
    least = -1;
    most = -1;
    env.win_start = env.now;
    env.win_end = env.now + env.measure;
    for (int r = 0; r < rounds; r++) begin
      sys_pkt sent[$];
      if (r % 2 == 0) begin
        for (int s = 0; s < SysAdapters; s++)
          sent.push_back(lone(s, (s + r / 2) % SysAdapters, $urandom % NumPorts, $urandom % NumClasses,
                              lone_length(r, s)));
      end else begin
        for (int c = 0; c < NumClasses; c++)
          sent.push_back(lone(r / 2 % SysAdapters, (r / 2 + 1) % SysAdapters, $urandom % NumPorts, c,
                              lone_length(r, c)));
      end
      foreach (sent[i]) env.inject[sent[i].src].push_back(sent[i]);
      wait_all_delivered(sent, LoneLimit, "egress_lone");
      foreach (sent[i]) begin
        longint last_in, to_eop;
        if (!sent[i].delivered) continue;
        if (sent[i].cells.size() != 1)
          env.fail($sformatf("packet %s took %0d cells, not one", sent[i].name(), sent[i].cells.size()));
        last_in = -1;
        foreach (sent[i].cells[k])
          if (env.cell_arrival.exists(sent[i].cells[k]) && env.cell_arrival[sent[i].cells[k]] > last_in)
            last_in = env.cell_arrival[sent[i].cells[k]];
        if (last_in < 0) begin
          env.fail({"packet ", sent[i].name(), " has no cell seen at its destination"});
          continue;
        end
        to_eop = sent[i].eop_out - last_in;
        if (least < 0 || to_eop < least) least = to_eop;
        if (to_eop > most) most = to_eop;
      end
      repeat ($urandom % CellBeats) @(posedge clk);
    end
    env.win_end = env.now;
    $display("RESULT egress_lone rounds=%0d cell_in_to_eop_out_min=%0d max=%0d", rounds, least, most);
  endtask

  // The shortest and the longest packet of one cell come first, then random lengths.
  function automatic int lone_length(int r, int k);
    if (r < 2) return k % 2 == 0 ? MinPktBytes : OneCellMax;
    return MinPktBytes + $urandom % (OneCellMax - MinPktBytes + 1);
  endfunction

  // FILL AND DRAIN
  // Fills the buffer of EgressDst with its host transmit side held (ready low, or the
  // ports below PausedPorts paused) until the credit count falls below the grant limit,
  // holds it there, and then releases the host. The sources stay on a while, so cells
  // are still written at the links' rate while the host reads at its full rate, and
  // one-cell packets of class 0 are sent into the drain.
  task automatic fill_and_drain(bit by_pause);
    longint held_at, released_at, out_at, limit, resume, open_bytes;
    int unsigned least;
    sys_pkt probes[$];
    resume = ResumeCycles;
    void'($value$plusargs("resume=%d", resume));
    held_at = env.now;
    least = '1;
    open_bytes = unpaused_bytes();
    if (by_pause) for (int p = 0; p < PausedPorts; p++) env.held_port[EgressDst][p] = 1'b1;
    else env.ready_held[EgressDst] = 1'b1;
    sources(1'b1);
    while (credit_now[EgressDst] > GrantLimit && env.now - held_at < FillLimit) @(posedge clk);
    repeat (LimitHold) begin
      @(posedge clk);
      if (credit_now[EgressDst] < least) least = credit_now[EgressDst];
    end
    $display("RESULT egress_fill cycle=%0d by=%s cycles=%0d credit_free=%0d free=%0d bank_free=%0d least_credit_free_at_limit=%0d",
             env.now, by_pause ? "pause" : "ready", env.now - held_at - LimitHold, credit_now[EgressDst],
             free_now[EgressDst], bank_now[EgressDst], least);
    if (least > GrantLimit)
      env.fail($sformatf("adapter %0d credit count stayed at %0d or more with its host held %0d cycles, so the buffer never reached its grant limit of %0d",
                         EgressDst, least, FillLimit, GrantLimit));

    if (by_pause) begin
      $display("RESULT egress_pause unpaused_port_bytes=%0d", unpaused_bytes() - open_bytes);
      if (unpaused_bytes() == open_bytes)
        env.fail($sformatf("adapter %0d delivered nothing on its unpaused ports while the others were paused", EgressDst));
    end

    // release
    if (by_pause) for (int p = 0; p < PausedPorts; p++) env.held_port[EgressDst][p] = 1'b0;
    else env.ready_held[EgressDst] = 1'b0;
    released_at = env.now;
    out_at = env.out_total[EgressDst];
    limit = released_at + DrainLimit;
    fork
      begin
        repeat (resume) @(posedge clk);
        sources(1'b0);
      end
      begin
        repeat (RateSpan) @(posedge clk);
        $display("RESULT egress_drain cycle=%0d gbps=%.1f over=%0d", env.now,
                 gbps(env.out_total[EgressDst] - out_at, RateSpan), RateSpan);
      end
      while (env.now - released_at < LoneFor) begin
        sys_pkt p;
        repeat (LoneEvery) @(posedge clk);
        p = lone(0, EgressDst, $urandom % NumPorts, 0, lone_length(2, 0));
        probes.push_back(p);
        env.inject[0].push_back(p);
      end
    join
    // The outstanding count walks every packet, so it is taken only every 256 cycles.
    while ((free_now[EgressDst] != EgressGranules || env.outstanding(1'b1) > 0) && env.now < limit)
      repeat (256) @(posedge clk);
    $display("RESULT egress_empty cycle=%0d after_release=%0d free=%0d outstanding=%0d", env.now,
             env.now - released_at, free_now[EgressDst], env.outstanding(1'b1));
    if (env.now >= limit)
      env.fail($sformatf("adapter %0d buffer did not drain within %0d cycles of the release", EgressDst, DrainLimit));
    foreach (probes[i]) begin
      if (!probes[i].delivered) env.fail({"probe packet ", probes[i].name(), " was not delivered in the drain"});
      else $display("RESULT egress_probe packet=%s sop_to_eop_out=%0d", probes[i].name(),
                    probes[i].eop_out - probes[i].sop_in);
    end
  endtask

  function automatic longint unpaused_bytes();
    longint sum;
    sum = 0;
    for (int p = PausedPorts; p < NumPorts; p++) sum += env.port_bytes[EgressDst][p];
    return sum;
  endfunction

  task automatic test_egress_fill(bit by_pause);
    int fills;
    fills = 1;
    void'($value$plusargs("fills=%d", fills));
    env.win_start = env.now;
    env.win_end = env.now + env.measure;
    sources(1'b1);
    repeat (env.warm) @(posedge clk);
    for (int k = 0; k < fills; k++) fill_and_drain(by_pause);
    env.win_end = env.now;
    $display("RESULT egress_fills fills=%0d", fills);
  endtask

  // ALL-TO-ALL WITH HOST STALLS
  // Every host transmit side holds ready low for stretches of 200 to 1,500 cycles, 1,000
  // to 3,000 cycles apart, at full load with small and mixed sizes.
  task automatic test_egress_a2a();
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    for (int a = 0; a < SysAdapters; a++) begin
      automatic int ad = a;
      fork
        while (env.now < env.win_end) begin
          repeat (1000 + $urandom % 2001) @(posedge clk);
          if (env.now >= env.win_end) break;
          env.ready_held[ad] = 1'b1;
          repeat (200 + $urandom % 1301) @(posedge clk);
          env.ready_held[ad] = 1'b0;
        end
      join_none
    end
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
    foreach (env.ready_held[a]) env.ready_held[a] = 1'b0;
  endtask

  // DISPATCH
  task automatic egress_run();
    case (env.test)
      "egress_lone": test_egress_lone();
      "egress_stall": test_egress_fill(1'b0);
      "egress_pause": test_egress_fill(1'b1);
      "egress_a2a": test_egress_a2a();
      default: ;
    endcase
  endtask

  task automatic egress_check();
    if (is_egress_test() || $test$plusargs("buffer_idle")) check_buffer_idle();
  endtask
