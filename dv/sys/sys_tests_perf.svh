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

  function automatic longint entered_outstanding();
    longint n;
    n = 0;
    foreach (env.deliver_q[f])
      foreach (env.deliver_q[f].q[i])
        if (!env.deliver_q[f].q[i].lost && !env.deliver_q[f].q[i].tolerant && env.deliver_q[f].q[i].seen) n++;
    return n;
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
    if (env.test == "a2a" || env.test == "skew" || env.test == "share")
      report_slots(env.test == "share");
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
