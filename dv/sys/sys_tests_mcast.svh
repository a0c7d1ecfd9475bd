  // MULTICAST TESTS

  localparam logic [15:0] RegMcgAddr = 16'h0020;
  localparam logic [15:0] RegMcgWdata = 16'h0024;
  localparam logic [15:0] RegMcgCmd = 16'h0028;
  localparam logic [15:0] RegMcgRdata = 16'h002C;
  localparam logic [31:0] McgRead = 32'h1;
  localparam logic [31:0] McgWrite = 32'h2;
  localparam int unsigned McgWords = McGroupBits / 32;
  localparam int unsigned GroupAll = 0;  // every adapter, and destinations above the count
  localparam int unsigned GroupSelf = 1;  // the source alone
  localparam int unsigned GroupOne = 4095;  // one other adapter
  localparam int unsigned GroupPair = 2048;
  localparam int unsigned GroupMasked = 777;  // destinations above the adapter count only
  localparam int unsigned GroupUnwritten = 3000;
  localparam int unsigned GroupMoving = 20;  // rewritten while its packets are in flight
  localparam int unsigned GroupRefuse = 9;  // adapters 1 to 3
  localparam int unsigned LookupCycles = 1;  // a multicast start behind copies waits for its group
  localparam int unsigned ReplayWaitCycles = 1;  // before the first replayed copy
  localparam int unsigned OneBeatCycles = 2;  // more for a packet that lies in one beat
  localparam int unsigned RewritePeriod = 400;
  localparam int unsigned RefuseDest = 3;
  localparam int unsigned RefuseClass = 1;
  // The limit holds for every VOQ. The copy VOQs to adapters 1 and 2 wait for credit over
  // a report spacing and a loop round trip, about 1,100 cycles, which at their rate is some
  // 60 cells, so the limit stays well above that and only the paced VOQ fills.
  localparam logic [31:0] RefuseVoqLimit = 256;
  localparam real RefuseGrantGbps = 2.0;  // per port, so grants of the destination crawl
  localparam real McRateFraction = 0.9;

  longint groups_read;
  int rewrites;
  longint rewrite_in_flight;

  function automatic bit is_mcast_test();
    return env.test inside {"mc_mix", "mc_r5", "mc_rewrite", "mc_refuse", "mc_pull", "mc_rate"};
  endfunction

  // GROUP TABLE WINDOW
  // A word written here also goes into the model's own copy of the table.
  task automatic group_write(int a, int group, int word, logic [31:0] data);
    reg_write(a, RegMcgAddr, (32'(group) << 3) | 32'(word));
    reg_write(a, RegMcgWdata, data);
    reg_write(a, RegMcgCmd, McgWrite);
    rewrite_in_flight += in_flight(a, group);
    env.mc_write(a, group, word, data);
  endtask

  // Packets of the group taken so far with a copy not yet delivered.
  function automatic longint in_flight(int a, int group);
    longint n;
    n = 0;
    if (!env.mc_recent[a].exists(group)) return 0;
    for (int i = 0; i < env.mc_recent[a][group].size(); i++) begin
      sys_pkt p = env.mc_recent[a][group][i];
      bit open;
      open = 1'b0;
      foreach (p.copies[d]) if (p.copies[d] != null && p.copies[d].required() && !p.copies[d].delivered) open = 1'b1;
      if (open) n++;
    end
    return n;
  endfunction

  task automatic group_check(int a, int group, int word);
    logic [31:0] cmd, data, want;
    logic [McGroupBits-1:0] bits;
    longint limit;
    reg_write(a, RegMcgAddr, (32'(group) << 3) | 32'(word));
    reg_write(a, RegMcgCmd, McgRead);
    limit = env.now + 64;
    do reg_read(a, RegMcgCmd, cmd); while (cmd[0] && env.now < limit);
    reg_read(a, RegMcgRdata, data);
    bits = env.mc_groups[a].exists(group) ? env.mc_groups[a][group] : '0;
    want = Multicast ? bits[32*word+:32] : '0;
    groups_read++;
    if (cmd[0]) env.fail($sformatf("adapter %0d group table read of %0d word %0d still busy", a, group, word));
    else if (data != want)
      env.fail($sformatf("adapter %0d group %0d word %0d reads %08h, expected %08h", a, group, word, data, want));
  endtask

  task automatic program_groups(int a);
    group_write(a, GroupAll, 0, 32'h0000_001F);
    group_write(a, GroupAll, 1, 32'h0000_0020);
    group_write(a, GroupAll, 7, 32'h8000_0000);
    group_write(a, GroupSelf, 0, 32'(1) << a);
    group_write(a, GroupOne, 0, 32'(1) << ((a + 2) % SysAdapters));
    group_write(a, GroupPair, 0, (32'(1) << ((a + 1) % SysAdapters)) | (32'(1) << ((a + 3) % SysAdapters)));
    group_write(a, GroupMasked, 0, 32'h0000_0010);
    group_write(a, GroupMasked, 3, 32'h0000_0010);
    group_write(a, GroupMoving, 0, 32'h0000_0006);
    group_write(a, GroupRefuse, 0, 32'h0000_000E);
    // A group's first write clears its other words, and a group never written reads zero.
    for (int w = 0; w < McgWords; w++) group_check(a, GroupAll, w);
    group_check(a, GroupSelf, 0);
    group_check(a, GroupSelf, 5);
    group_check(a, GroupMasked, 3);
    group_check(a, GroupUnwritten, 0);
  endtask

  // SETUP
  task automatic mcast_setup(ref string size);
    case (env.test)
      "mc_mix": begin
        set_all_to_all(200.0, 4, 2);
        foreach (env.mc_permille[a]) begin
          env.mc_permille[a] = 350;
          env.mc_src_groups[a] = {GroupAll, GroupAll, GroupSelf, GroupOne, GroupPair, GroupMasked,
                                  GroupUnwritten};
        end
        env.mc_wild_dest = 1'b1;
        size = "imix";
      end
      "mc_r5": begin
        set_all_to_all(150.0, 4, 1);
        env.src_dests[0].delete();
        size = "1500";
      end
      "mc_rewrite": begin
        set_all_to_all(200.0, 4, 1);
        env.mc_permille[0] = 600;
        env.mc_src_groups[0] = {GroupMoving};
        env.size_min = 64;
        env.size_max = 1500;
        size = "random";
      end
      "mc_refuse": begin
        set_all_to_all(150.0, 4, 1);
        for (int a = 1; a < SysAdapters; a++) env.src_dests[a] = {0, 1, 2};
        env.src_dests[0] = {RefuseDest};
        env.src_classes[0] = {RefuseClass};
        env.src_ports[0] = {0, 1};
        env.src_gbps[0] = 250.0;
        env.mc_permille[0] = 400;
        env.mc_src_groups[0] = {GroupRefuse};
        env.allow_adm_drop = 1'b1;
        size = "imix";
      end
      "mc_pull": begin
        set_all_to_all(250.0, 4, 1);
        foreach (env.mc_permille[a]) begin
          env.mc_permille[a] = 300;
          env.mc_src_groups[a] = {GroupAll, GroupPair, GroupOne, GroupSelf};
        end
        env.allow_src_gap = 1'b1;
        env.spray_check = 1'b0;
        size = "1500";
      end
      // One source offers more multicast than it can replay, so the host is held off.
      "mc_rate": begin
        set_all_to_all(400.0, 4, 1);
        for (int a = 1; a < SysAdapters; a++) env.src_dests[a].delete();
        foreach (env.port_gbps[p]) env.port_gbps[p] = 150.0;
        env.mc_permille[0] = 1000;
        env.mc_src_groups[0] = {GroupAll};
        env.ready_permille = 1000;
        size = "64";
      end
      default: ;
    endcase
  endtask

  // RUN
  task automatic mcast_run();
    for (int a = 0; a < SysAdapters; a++) program_groups(a);
    if (env.test == "mc_refuse") begin
      reg_write(0, RegVoqLimit, RefuseVoqLimit);
      for (int p = 0; p < NumPorts; p++)
        reg_write(RefuseDest, RegEcsRate + 16'(4 * p), rate_units(RefuseGrantGbps));
    end
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    case (env.test)
      "mc_r5": begin
        repeat (env.warm) @(posedge clk);
        inject_r5(0);
        wait_source_idle();
        inject_r5(1);
        wait_source_idle();
      end
      "mc_rewrite": begin
        repeat (env.warm) @(posedge clk);
        rewrite_group();
      end
      "mc_pull": begin
        repeat (env.warm + env.measure / 3) @(posedge clk);
        pull_plane(PulledPlane);
      end
      default: ;
    endcase
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  function automatic sys_pkt mc_packet(int src, int group, int port, int len, int k);
    sys_pkt p;
    p = new();
    p.id = {8'(src), 8'hE5, 16'(k)};
    p.src = src;
    p.dst = -1;
    p.wire_dest = src;
    p.port = port;
    p.cls = 0;
    p.kind = KindGood;
    p.decl_len = len;
    p.wire_len = len;
    p.mcast = 1'b1;
    p.group = group;
    return p;
  endfunction

  // Jumbo and short multicast packets back to back, so that each short packet starts in
  // the beat that ends a jumbo packet. The sizes walk the lanes through every pairing,
  // the third pair ends a jumbo at lane 1 and starts the next packet at lane 2.
  task automatic inject_r5(int round);
    int short_len[6];
    short_len = '{64, 65, 64, 100, 64, 128};
    if (round > 0) begin
      sys_pkt u;
      u = mc_packet(0, 0, 2, 200, 100 * round);
      u.mcast = 1'b0;
      u.dst = 1;
      env.inject[0].push_back(u);
    end
    for (int k = 0; k < 6; k++) begin
      env.inject[0].push_back(mc_packet(0, GroupAll, 0, MaxPktBytes, 100 * round + 2 * k + 1));
      env.inject[0].push_back(mc_packet(0, (k % 2 == 0) ? GroupPair : GroupSelf, 1, short_len[k],
                                        100 * round + 2 * k + 2));
    end
  endtask

  task automatic wait_source_idle();
    longint limit;
    limit = env.now + 20000;
    do @(posedge clk);
    while ((env.inject[0].size() > 0 || g_adapter[0].u_src.pending.size() > 0 ||
            g_adapter[0].u_src.cur != null) && env.now < limit);
    if (env.now >= limit) env.fail("source 0 did not take its injected packets");
  endtask

  task automatic rewrite_group();
    logic [31:0] sets[4];
    sets = '{32'h9, 32'hF, 32'h4, 32'h6};
    while (env.now + RewritePeriod < env.win_end) begin
      repeat (RewritePeriod) @(posedge clk);
      group_write(0, GroupMoving, 0, sets[rewrites%4]);
      group_check(0, GroupMoving, 0);
      rewrites++;
    end
  endtask

  // CHECKS
  task automatic mcast_check();
    longint by_group[int];
    longint refused, partial, delivered, empty_read;
    if (!is_mcast_test()) return;
    refused = 0;
    partial = 0;
    delivered = 0;
    foreach (env.pkts[id]) begin
      sys_pkt p = env.pkts[id];
      bit got, lost;
      if (!p.mcast || p.copies[0] == null) continue;
      got = 1'b0;
      lost = 1'b0;
      foreach (p.copies[d]) begin
        sys_pkt c = p.copies[d];
        if (c.delivered) begin
          got = 1'b1;
          delivered++;
          if (!by_group.exists(p.group)) by_group[p.group] = 0;
          by_group[p.group]++;
        end
        if (c.lost && c.why == "it was dropped at ingress") begin
          lost = 1'b1;
          refused++;
          if (env.test == "mc_refuse" && (d != RefuseDest || c.cls != RefuseClass))
            env.fail({"multicast copy ", c.name(), " was refused, but only its congested VOQ fills"});
        end
      end
      if (got && lost) partial++;
    end
    empty_read = 0;
    for (int a = 0; a < SysAdapters; a++) empty_read += env.got_cnt[a]["mc_empty"];
    $display("RESULT multicast packets=%0d copies_delivered=%0d copies_refused=%0d partly_refused=%0d empty_counted=%0d group_reads=%0d build_multicast=%0d build_packing=%0d",
             env.mc_packets, delivered, refused, partial, empty_read, groups_read, Multicast, Packing);
    foreach (by_group[g]) $display("RESULT multicast group=%0d copies_delivered=%0d", g, by_group[g]);
    $display("RESULT cells data_cells_parsed=%0d", env.data_cells);
    if (env.mc_packets == 0) env.fail("no multicast packet was sent");
    if (!Multicast && delivered > 0) env.fail("a multicast copy was delivered in the build without multicast");
    if (env.data_cells == 0) env.fail("no data cell was parsed at fabric entry");
    case (env.test)
      "mc_mix": begin
        if (Multicast) begin
          for (int i = 0; i < env.mc_src_groups[0].size(); i++) begin
            int g;
            g = env.mc_src_groups[0][i];
            if (g != GroupMasked && g != GroupUnwritten && !by_group.exists(g))
              env.fail($sformatf("no copy of group %0d was delivered", g));
          end
        end
        if (empty_read == 0) env.fail("no multicast packet was counted as an empty group");
      end
      "mc_r5": begin
        $display("RESULT mc_r5 jumbo_end_and_start_in_one_segment=%0d at_lanes_1_and_2=%0d",
                 env.mc_shared_segments, env.mc_r5_segments);
        if (env.mc_r5_segments == 0)
          env.fail("no multicast packet started at lane 2 of a segment whose jumbo multicast packet ended at lane 1");
      end
      "mc_rewrite": begin
        $display("RESULT mc_rewrite rewrites=%0d packets_in_flight_at_writes=%0d packets_either_contents=%0d",
                 rewrites, rewrite_in_flight, env.mc_ambiguous);
        if (rewrites < 3) env.fail($sformatf("only %0d rewrites of the group", rewrites));
        if (rewrite_in_flight == 0) env.fail("no packet of the group was in flight at a rewrite");
      end
      "mc_refuse": begin
        if (refused == 0) env.fail("no multicast copy was refused at admission");
        if (partial == 0) env.fail("no multicast packet had a copy refused and another delivered");
      end
      "mc_pull": begin
        for (int a = 0; a < SysAdapters; a++) begin
          env.expect_more(a, "gap_skip", env.pulled_lost[a] + env.src_gap_cells[a]);
          env.count_floor[a]["tx_down_drop"] = 1'b1;
          env.count_floor[a]["pkts"] = 1'b1;
          env.count_floor[a]["ingress_drop"] = 1'b1;
          $display("RESULT lost_cells adapter=%0d in_planes=%0d pulled=%0d never_sent=%0d", a,
                   env.cell_lost_data[a], env.pulled_lost[a], env.src_gap_cells[a]);
        end
      end
      "mc_rate": mc_rate_check();
      default: ;
    endcase
  endtask

  // Behind the copies of the packet before it, a multicast packet of b beats with n
  // copies holds the bus for the lookup, its own b beats, a wait of a cycle and b cycles
  // for each further copy, and two cycles more when it lies in one beat. Packets that
  // share a beat count it once each, since the next lookup waits until the copies are
  // done. The ingress cell rate of one cell every 2 cycles caps the copies too.
  function automatic void mc_rate_check();
    longint cycles, shift, taken, stated_bytes, stated_cycles, beats;
    int cells;
    real accepted, delivered, held, stated, cell_cap, bound, per_packet, stated_per_packet;
    cycles = env.win_end - env.win_start;
    shift = (env.lat_count > 0) ? env.lat_sum / env.lat_count : 0;

    // Stated hold of each packet taken
    taken = 0;
    beats = 0;
    stated_bytes = 0;
    stated_cycles = 0;
    foreach (env.pkts[id]) begin
      sys_pkt p = env.pkts[id];
      int copies;
      if (!p.mcast || !env.in_window(p.sop_in)) continue;
      copies = $countones(env.mc_dests(p.src, p.group));
      taken++;
      beats += p.beats;
      stated_bytes += longint'(copies) * p.wire_len;
      stated_cycles += LookupCycles + ReplayWaitCycles + (p.beats == 1 ? OneBeatCycles : 0) +
          p.beats + (copies - 1) * p.beats;
    end

    // Measured and stated rates
    accepted = gbps(env.acc_bytes[0], cycles);
    delivered = gbps(env.bytes_between(env.win_start + shift, env.win_end + shift), cycles);
    held = (env.src_valid_cycles[0] > 0) ? real'(env.src_held_cycles[0]) / real'(env.src_valid_cycles[0]) : 0.0;
    stated = gbps(stated_bytes, stated_cycles);
    if (Packing) cell_cap = 0.5 * real'(PayloadBytes) * real'(env.fixed_size) / real'(env.fixed_size + IchBytes);
    else begin
      cells = (env.fixed_size + IchBytes + PayloadBytes - 1) / PayloadBytes;
      cell_cap = 0.5 * real'(env.fixed_size) / real'(cells);
    end
    cell_cap = gbps(longint'(cell_cap * 1000.0), 1000);
    bound = (stated < cell_cap) ? stated : cell_cap;
    per_packet = (taken > 0) ? real'(cycles) / real'(taken) : 0.0;
    stated_per_packet = (taken > 0) ? real'(stated_cycles) / real'(taken) : 0.0;
    $display("RESULT mc_rate size=%0d copies=%0d packets=%0d beats_per_packet=%.3f host_accepted_gbps=%.2f copies_delivered_gbps=%.2f cycles_per_packet=%.2f stated_cycles_per_packet=%.2f stated_replay_gbps=%.2f cell_rate_gbps=%.2f host_held_off=%.3f",
             env.fixed_size, $countones(env.mc_dests(0, GroupAll)), taken,
             (taken > 0) ? real'(beats) / real'(taken) : 0.0, accepted, delivered, per_packet,
             stated_per_packet, stated, cell_cap, held);

    // Checks
    if (taken == 0) env.fail("no multicast packet was taken in the window");
    if (delivered < McRateFraction * bound)
      env.miss("mc_rate", $sformatf("multicast copies delivered at %.2f Gb/s, below %.0f %% of the %.2f Gb/s the stated replay and cell rates give",
                                    delivered, 100.0 * McRateFraction, bound));
    if (env.src_held_cycles[0] == 0) env.fail("the host was never held off while copies were replayed");
  endfunction
