  // LINK SLOTS
  // Every cell start on a transmit link is one slot. Idle slots and early control cells
  // are excused for a while after xoff, because a class in xoff may leave the link with
  // no data cell it can send.
  localparam int unsigned CtrlShare = 16;  // reset value of LINK.ctrl_share
  localparam int unsigned XoffExcuse = 2 * CellBeats;
  localparam int unsigned WrapSeq = SeqMod - 1;
  localparam int unsigned LateDupSeq = SeqMod - 14;
  localparam int unsigned LateDupExtra = 2000;  // cycles, so the copy meets a released sequence
  localparam int unsigned WrapPorts = 4;

  longint slots[SysAdapters][NumPlanes][8];
  longint data_run[SysAdapters][NumPlanes];
  longint longest_run[SysAdapters][NumPlanes];
  longint early_ctrl[SysAdapters][NumPlanes];
  longint idle_free[SysAdapters][NumPlanes];
  longint xoff_last[SysAdapters][NumPlanes];
  bit prev_data[SysAdapters][NumPlanes];

  always @(posedge clk) begin
    if (env != null) begin
      for (int a = 0; a < SysAdapters; a++) begin
        for (int p = 0; p < NumPlanes; p++) begin
          cell_hdr_t h;
          bit counted;
          if (xoff[a][p] != '0) xoff_last[a][p] = env.now;
          if (!(rst_n[a] && ltx_valid[a][p] && ltx_ready[a][p] && ltx_start[a][p])) continue;
          h = ltx_data[a][p][127:0];
          counted = env.in_window(env.now);
          if (counted) slots[a][p][h.ctype]++;
          case (h.ctype)
            CellControl: begin
              if (counted && prev_data[a][p] && data_run[a][p] < CtrlShare - 1 &&
                  env.now - xoff_last[a][p] > XoffExcuse)
                early_ctrl[a][p]++;
              data_run[a][p] = 0;
              prev_data[a][p] = 1'b0;
            end
            CellData, CellIdle: begin
              data_run[a][p]++;
              if (counted && data_run[a][p] > longest_run[a][p]) longest_run[a][p] = data_run[a][p];
              prev_data[a][p] = h.ctype == CellData;
              if (counted && h.ctype == CellIdle && env.now - xoff_last[a][p] > XoffExcuse)
                idle_free[a][p]++;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Prints the share of every link. Where control is offered above its share, every
  // link must give it at least one slot in CtrlShare and never a longer data run.
  // Whether a credited data cell waited at a link is not seen at the ports, so idle
  // slots and early control cells are printed and not checked.
  function automatic void report_slots(bit saturated);
    for (int a = 0; a < SysAdapters; a++) begin
      for (int p = 0; p < NumPlanes; p++) begin
        longint total, counted, owed;
        total = 0;
        for (int t = 0; t < 8; t++) total += slots[a][p][t];
        counted = total - slots[a][p][CellKeepalive];
        if (total == 0) begin
          env.fail($sformatf("adapter %0d link %0d sent no cell in the window", a, p));
          continue;
        end
        $display("RESULT slots adapter=%0d link=%0d total=%0d data=%.4f control=%.4f keepalive=%.4f idle=%.4f longest_data_run=%0d early_control=%0d idle_without_xoff=%0d",
                 a, p, total, real'(slots[a][p][CellData]) / real'(total),
                 real'(slots[a][p][CellControl]) / real'(total),
                 real'(slots[a][p][CellKeepalive]) / real'(total),
                 real'(slots[a][p][CellIdle]) / real'(total), longest_run[a][p], early_ctrl[a][p],
                 idle_free[a][p]);
        if (!saturated) continue;
        owed = counted / CtrlShare - 1;
        if (slots[a][p][CellControl] < owed)
          env.fail($sformatf("adapter %0d link %0d sent %0d control cells in %0d slots, fewer than its share of %0d",
                             a, p, slots[a][p][CellControl], counted, owed));
        if (longest_run[a][p] > CtrlShare - 1)
          env.fail($sformatf("adapter %0d link %0d sent %0d data or idle cells between two control cells",
                             a, p, longest_run[a][p]));
      end
    end
  endfunction

  // CREDIT LOOP PROBES
  // The mean outstanding grants of a destination over the window, divided by its grants
  // per cycle, is the mean round trip from grant decision to reservation release (Little's
  // law). The worst case of the credit note's budget is printed beside it. At the sources,
  // a VOQ holding cells without a dequeue token waits for credit, and an idle slot on a link
  // that a tokened flow points at is a link idle with data waiting.
  localparam int unsigned BudgetFixed = 255;  // stages of the budget other than spacing and planes
  localparam int unsigned SpacingCycles = 352;  // reset value of CTRL.spacing, in cycles

  longint loop_out_sum[SysAdapters];
  longint loop_grants[SysAdapters];
  longint loop_at_cap[SysAdapters];
  longint loop_max_out[SysAdapters];
  longint voq_busy[SysAdapters];
  longint voq_wait[SysAdapters];
  longint idle_tokened[SysAdapters][NumPlanes];
  int unsigned voq_cells[SysAdapters][SysAdapters][NumClasses];
  bit voq_waiting[SysAdapters][SysAdapters][NumClasses];  // cells and no dequeue token
  longint ctx_waiting[SysAdapters];
  longint ctx_unwanted[SysAdapters];
  longint gnt_wanted[SysAdapters];
  longint gnt_buffer_low[SysAdapters];
  longint gnt_below_water[SysAdapters];
  longint gnt_paced[SysAdapters];
  longint gnt_busy[SysAdapters];

  for (genvar a = 0; a < SysAdapters; a++) begin : g_loop_probe
    always @(posedge clk) begin
      if (env != null && rst_n[a]) begin
        voq_upd_t upd;
        upd = g_adapter[a].u_adapter.u_spray.voq_upd_i;
        if (g_adapter[a].u_adapter.u_spray.voq_upd_valid_i && (upd.voq >> ClassW) < SysAdapters)
          voq_cells[a][upd.voq>>ClassW][upd.voq[ClassW-1:0]] = upd.cells;
        if (env.in_window(env.now)) begin
          loop_out_sum[a] += g_adapter[a].u_adapter.u_egress_credit.u_reserve.total_out_q;
          loop_grants[a] += g_adapter[a].u_adapter.u_egress_credit.u_reserve.reserve_grants_i;
          for (int s = 0; s < SysAdapters; s++) begin
            longint o;
            o = g_adapter[a].u_adapter.u_egress_credit.u_reserve.src_out_q[s];
            if (o > loop_max_out[a]) loop_max_out[a] = o;
            if (o >= g_adapter[a].u_adapter.u_egress_credit.u_reserve.source_cap_i)
              loop_at_cap[a]++;
          end
          for (int d = 0; d < SysAdapters; d++) begin
            for (int c = 0; c < NumClasses; c++) begin
              if (voq_cells[a][d][c] == 0) continue;
              voq_busy[a]++;
              if (g_adapter[a].u_adapter.u_spray.token_q[c][d] == '0) voq_wait[a]++;
            end
          end

          // Where a waiting source's demand stands at its destination
          for (int d = 0; d < SysAdapters; d++) begin
            for (int c = 0; c < NumClasses; c++) begin
              voq_waiting[a][d][c] = voq_cells[a][d][c] != 0 &&
                  g_adapter[a].u_adapter.u_spray.token_q[c][d] == '0;
            end
          end
          for (int s = 0; s < SysAdapters; s++) begin
            for (int c = 0; c < NumClasses; c++) begin
              if (!voq_waiting[s][a][c]) continue;
              ctx_waiting[a]++;
              if (!g_adapter[a].u_adapter.u_egress_credit.wants_q[s*NumClasses+c]) ctx_unwanted[a]++;
            end
          end
          if (g_adapter[a].u_adapter.u_egress_credit.wants_q != '0) begin
            gnt_wanted[a]++;
            if (!g_adapter[a].u_adapter.u_egress_credit.buffer_ok_q) gnt_buffer_low[a]++;
            else if (!g_adapter[a].u_adapter.u_egress_credit.normal_ok_q) gnt_below_water[a]++;
            if (g_adapter[a].u_adapter.u_egress_credit.u_sched.tokens_q < 0) gnt_paced[a]++;
            if (g_adapter[a].u_adapter.u_egress_credit.u_sched.state_q != 0) gnt_busy[a]++;
          end
          for (int p = 0; p < NumPlanes; p++) begin
            cell_hdr_t h;
            if (!(ltx_valid[a][p] && ltx_ready[a][p] && ltx_start[a][p])) continue;
            h = ltx_data[a][p][127:0];
            if (h.ctype != CellIdle) continue;
            for (int d = 0; d < SysAdapters; d++) begin
              for (int c = 0; c < NumClasses; c++) begin
                if (g_adapter[a].u_adapter.u_spray.token_q[c][d] != '0 &&
                    !g_adapter[a].u_adapter.u_spray.used_q[c][d][p]) begin
                  idle_tokened[a][p]++;
                  break;
                end
              end
            end
          end
        end
      end
    end
  end

  function automatic void report_loop();
    int max_delay;
    max_delay = 0;
    foreach (env.plane_delay[p]) if (env.plane_delay[p] > max_delay) max_delay = env.plane_delay[p];
    for (int a = 0; a < SysAdapters; a++) begin
      longint idle_sum;
      idle_sum = 0;
      for (int p = 0; p < NumPlanes; p++) idle_sum += idle_tokened[a][p];
      $display("RESULT loop dest=%0d grants=%0d mean_outstanding=%.1f mean_round_trip_cycles=%.0f budget_worst_cycles=%0d max_source_outstanding=%0d source_cycles_at_cap=%0d",
               a, loop_grants[a], real'(loop_out_sum[a]) / real'(env.win_end - env.win_start),
               loop_grants[a] == 0 ? 0.0 : real'(loop_out_sum[a]) / real'(loop_grants[a]),
               BudgetFixed + SpacingCycles + 2 * max_delay, loop_max_out[a], loop_at_cap[a]);
      $display("RESULT wait source=%0d voq_cycles_with_cells=%0d without_token=%0d (%.3f) idle_slots_with_tokened_flow=%0d",
               a, voq_busy[a], voq_wait[a],
               voq_busy[a] == 0 ? 0.0 : real'(voq_wait[a]) / real'(voq_busy[a]),
               idle_sum);
      $display("RESULT grant_wait dest=%0d waiting_context_cycles=%0d not_wanted=%0d cycles_wanting=%0d buffer_low=%0d below_water=%0d paced=%0d scheduler_busy=%0d",
               a, ctx_waiting[a], ctx_unwanted[a], gnt_wanted[a], gnt_buffer_low[a],
               gnt_below_water[a], gnt_paced[a], gnt_busy[a]);
    end
  endfunction

  function automatic longint entered_outstanding();
    longint n;
    n = 0;
    foreach (env.deliver_q[f])
      foreach (env.deliver_q[f].q[i])
        if (!env.deliver_q[f].q[i].lost && !env.deliver_q[f].q[i].tolerant && env.deliver_q[f].q[i].seen) n++;
    return n;
  endfunction

  // PACING
  // Sources 0, 2 and 3 send to ports 0 and 2 of adapter 1, together above every paced
  // rate, so the destination holds demand throughout and its grants follow the pacing
  // bucket alone. The other ports carry no traffic. Each phase holds one pattern of paused
  // ports, and the last one new port rates. The packet bytes that enter the planes toward
  // the destination are compared with the grants the bucket allows over the phase.
  //
  // A cell leaves its source at least one control cell and control plane delay after the
  // grant that paid for it was decided, and at most the loop budget's stages up to the
  // grant's last bytes leaving. The bytes sent from the phase start plus the longest lag
  // to its end plus the shortest were all granted in the phase, and every grant of the
  // phase was sent between its start plus the shortest lag and its end plus the longest.
  // The first is checked against the most the bucket allows, the second against the least.
  localparam int unsigned PaceDst = 1;
  localparam int unsigned PaceSources[3] = '{0, 2, 3};
  localparam real PaceSourceGbps = 110.0;
  localparam int unsigned PacePhases = 6;
  localparam logic [NumPorts-1:0] PacePaused[PacePhases] = '{16'hFFFF, 16'h0000, 16'hFF00, 16'hAAAA, 16'h00F0,
                                                             16'h0000};
  localparam longint PaceFirstCycles = 4000;  // every port paused, which builds the backlog
  localparam int unsigned PaceWeights[NumPorts] = '{1, 2, 3, 2, 4, 3, 5, 4, 6, 7, 5, 6, 4, 5, 3, 4};
  localparam real PaceStepGbps = 5.0;  // rate per weight, 320 Gb/s over the ports
  localparam real PaceNewGbps = 12.5;  // every port in the last phase, 200 Gb/s over the ports
  localparam longint PaceBucket = 131072;  // one grant in 1/64 byte
  // The bucket holds at most one grant and gives one more while it is not negative, one
  // grant may be in flight at either end of the phase, and the rate sum may follow a
  // change a few cycles late, so the grants of a phase are within 4 of the bucket's gain.
  localparam int unsigned PaceSlackGrants = 4;
  localparam int unsigned PaceLagFixed = 225;  // budget stages up to the grant's bytes leaving, less spacing and plane
  // A source holds up to one cell payload of credit too small for its head cell, and may
  // return such credit in each report, one control cell a spacing. Every source must keep
  // backlog beyond the grants of one round trip at the highest phase rate (24 grants), so
  // that demand never runs out at the destination.
  localparam longint PaceBacklog = 65536;

  longint pace_start[PacePhases], pace_end[PacePhases];
  longint pace_units[PacePhases];  // rate sum of the ports not paused, 1/64 byte a cycle
  longint pace_backlog[PacePhases];  // least backlog of a source at either end of the phase
  longint pace_grants[PacePhases];
  logic [31:0] pace_rate[NumPorts];

  function automatic string pace_name(int i);
    case (i)
      0: return "all_paused";
      1: return "none_paused";
      2: return "upper_paused";
      3: return "odd_paused";
      4: return "group1_paused";
      default: return "new_rates";
    endcase
  endfunction

  task automatic pace_write_rates(bit changed);
    for (int p = 0; p < NumPorts; p++) begin
      pace_rate[p] = rate_units(changed ? PaceNewGbps : PaceStepGbps * real'(PaceWeights[p]));
      reg_write(PaceDst, RegEcsRate + 16'(4 * p), pace_rate[p]);
    end
  endtask

  function automatic longint pace_sum(logic [NumPorts-1:0] paused);
    longint sum;
    sum = 0;
    for (int p = 0; p < NumPorts; p++) if (!paused[p]) sum += pace_rate[p];
    return sum;
  endfunction

  // Bytes of packets that the source took and that have not entered the fabric
  function automatic longint pace_least_backlog();
    longint bytes[SysAdapters], least;
    foreach (bytes[a]) bytes[a] = 0;
    foreach (env.pkts[id]) begin
      sys_pkt p = env.pkts[id];
      if (p.dst == PaceDst && p.eop_in >= 0 && !p.seen) bytes[p.src] += p.decl_len;
    end
    least = -1;
    foreach (PaceSources[i]) if (least < 0 || bytes[PaceSources[i]] < least) least = bytes[PaceSources[i]];
    return least;
  endfunction

  task automatic test_pace();
    longint len, low;
    len = 12000;
    void'($value$plusargs("phase=%d", len));
    env.win_start = env.now;
    env.win_end = env.now + env.warm + PaceFirstCycles + PacePhases * (len + 1000);
    pace_write_rates(1'b0);
    sources(1'b1);
    repeat (env.warm) @(posedge clk);
    for (int i = 0; i < PacePhases; i++) begin
      if (i == PacePhases - 1) pace_write_rates(1'b1);
      for (int p = 0; p < NumPorts; p++) env.held_port[PaceDst][p] = PacePaused[i][p];
      pace_start[i] = env.now;
      pace_units[i] = pace_sum(PacePaused[i]);
      pace_backlog[i] = pace_least_backlog();
      pace_grants[i] = loop_grants[PaceDst];
      repeat (i == 0 ? PaceFirstCycles : len) @(posedge clk);
      pace_end[i] = env.now;
      pace_grants[i] = loop_grants[PaceDst] - pace_grants[i];
      low = pace_least_backlog();
      if (low < pace_backlog[i]) pace_backlog[i] = low;
    end

    // The backlog drains at the reset rates.
    sources(1'b0);
    for (int p = 0; p < NumPorts; p++) env.held_port[PaceDst][p] = 1'b0;
    for (int p = 0; p < NumPorts; p++) reg_write(PaceDst, RegEcsRate + 16'(4 * p), rate_units(400.0));
    env.win_end = env.now;
  endtask

  function automatic void pace_check();
    longint lag_min, lag_max, narrow, wide, most, least, returned;
    int low_delay, high_delay;
    real grants;
    low_delay = env.plane_delay[0];
    high_delay = env.plane_delay[0];
    foreach (env.plane_delay[p]) begin
      if (env.plane_delay[p] < low_delay) low_delay = env.plane_delay[p];
      if (env.plane_delay[p] > high_delay) high_delay = env.plane_delay[p];
    end
    lag_min = CellBeats + low_delay;
    lag_max = PaceLagFixed + SpacingCycles + high_delay;
    for (int i = 0; i < PacePhases; i++) begin
      grants = real'(pace_units[i]) * real'(pace_end[i] - pace_start[i]) / real'(PaceBucket);
      narrow = env.pace_bytes(pace_start[i] + lag_max, pace_end[i] + lag_min);
      wide = env.pace_bytes(pace_start[i] + lag_min, pace_end[i] + lag_max);
      most = longint'((grants + real'(PaceSlackGrants)) * real'(GrantBytes)) + $size(PaceSources) * PayloadBytes;
      returned = $size(PaceSources) * PayloadBytes * ((pace_end[i] - pace_start[i] + lag_max - lag_min) / SpacingCycles + 2);
      least = longint'((grants - real'(PaceSlackGrants)) * real'(GrantBytes)) - returned;
      $display("RESULT pace phase=%s paused=%04h rate_sum=%0d cycles=%0d expected_gbps=%.2f sent_gbps_late=%.2f sent_gbps_early=%.2f bytes_late=%0d most=%0d bytes_early=%0d least=%0d grants_issued=%0d expected_grants=%.1f least_backlog=%0d",
               pace_name(i), PacePaused[i], pace_units[i], pace_end[i] - pace_start[i],
               gbps(pace_units[i] * (pace_end[i] - pace_start[i]) / 64, pace_end[i] - pace_start[i]),
               gbps(narrow, pace_end[i] + lag_min - pace_start[i] - lag_max),
               gbps(wide, pace_end[i] + lag_max - pace_start[i] - lag_min), narrow, most, wide, least,
               pace_grants[i], grants, pace_backlog[i]);
      if (narrow > most)
        env.fail($sformatf("phase %s sent %0d bytes toward adapter %0d between %0d and %0d, more than the %0d its pacing allows",
                           pace_name(i), narrow, PaceDst, pace_start[i] + lag_max, pace_end[i] + lag_min, most));
      if (pace_units[i] == 0) continue;
      if (pace_backlog[i] < PaceBacklog)
        env.fail($sformatf("phase %s: a source held %0d bytes of backlog, under %0d, so its rate does not show the pacing alone",
                           pace_name(i), pace_backlog[i], PaceBacklog));
      else if (wide < least)
        env.fail($sformatf("phase %s sent %0d bytes toward adapter %0d between %0d and %0d, fewer than the %0d its pacing gives",
                           pace_name(i), wide, PaceDst, pace_start[i] + lag_min, pace_end[i] + lag_max, least));
    end
  endfunction

  // PERFORMANCE TESTS
  task automatic perf_setup(ref string size, output bit known);
    known = 1'b1;
    case (env.test)
      "share": begin
        set_all_to_all(580.0, NumPorts, NumClasses);
        foreach (env.port_gbps[p]) env.port_gbps[p] = 150.0;
        env.ready_permille = 1000;
        env.allow_adm_drop = 1'b1;
        size = "imix";
      end
      // One flow offered above the cell rate of the links, so its sequence advances as
      // fast as the adapter allows, with the gap over the wrap and a late copy before it.
      "seq_wrap": begin
        foreach (env.src_dests[a]) env.src_dests[a].delete();
        env.src_dests[0] = {1};
        env.src_ports[0].delete();
        for (int p = 0; p < WrapPorts; p++) begin
          env.src_ports[0].push_back(p);
          env.port_gbps[p] = 150.0;
        end
        env.src_classes[0] = {0};
        env.src_gbps[0] = 560.0;
        env.ready_permille = 1000;
        env.allow_adm_drop = 1'b1;
        foreach (env.plane_delay[p]) env.plane_delay[p] = 20;
        env.target_src = 0;
        env.target_dst = 1;
        env.target_cls = 0;
        env.drop_seqs = {WrapSeq, 0};
        env.drop_arm_seq = SeqMod - 1024;
        env.late_dup_seq = LateDupSeq;
        env.late_dup_extra = LateDupExtra;
        env.measure = 60000;
        size = "9216";
      end
      "pace": begin
        foreach (env.src_dests[a]) env.src_dests[a].delete();
        foreach (PaceSources[i]) begin
          env.src_dests[PaceSources[i]] = {PaceDst};
          env.src_ports[PaceSources[i]] = {0, 2};
          env.src_gbps[PaceSources[i]] = PaceSourceGbps;
        end
        env.port_gbps[0] = 400.0;
        env.port_gbps[2] = 400.0;
        env.pace_dst = PaceDst;
        size = "1500";
      end
      default: known = 1'b0;
    endcase
  endtask

  task automatic perf_plusargs();
    int v;
    if ($value$plusargs("skew=%d", v))
      for (int p = 0; p < NumPlanes; p++) env.plane_delay[p] = p * v / (NumPlanes - 1);
  endtask

  // The window closes once the late copy has met its released sequence, or at the
  // measure limit.
  task automatic test_seq_wrap();
    longint limit;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    limit = env.win_end;
    sources(1'b1);
    while (env.now < limit && !(env.faults_injected.exists("late_duplicate") && env.drop_seqs.size() == 0))
      @(posedge clk);
    repeat (LateDupExtra + 1000) if (env.now < limit) @(posedge clk);
    $display("RESULT seq_wrap window_end=%0d", env.now);
    env.win_end = env.now;
    sources(1'b0);
  endtask

  function automatic void perf_checks();
    if (env.test == "a2a" || env.test == "skew" || env.test == "share" || env.test == "load90")
      report_slots(env.test == "share");
    if (env.test == "a2a" || env.test == "skew" || env.test == "share" || env.test == "load90" ||
        env.test == "single" || env.test == "pace")
      report_loop();
    if (env.test == "pace") pace_check();
    if (env.test == "seq_wrap") begin
      $display("RESULT seq_wrap dropped=%0d late_duplicates=%0d gap_skip=%0d duplicate_counts=%0d",
               env.faults_injected.exists("targeted_drop") ? env.faults_injected["targeted_drop"] : 0,
               env.faults_injected.exists("late_duplicate") ? env.faults_injected["late_duplicate"] : 0,
               env.got_cnt[1]["gap_skip"], env.got_cnt[1]["dup_late"]);
      if (env.drop_seqs.size() > 0)
        env.fail($sformatf("the flow never reached sequence %0d, so the gap over the wrap was not made",
                           env.drop_seqs[0]));
      if (!env.faults_injected.exists("late_duplicate"))
        env.fail($sformatf("the flow never reached sequence %0d, so no late duplicate was sent", LateDupSeq));
    end
  endfunction
