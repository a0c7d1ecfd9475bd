module tb_sys;
  import chb_pkg::*;
  import sys_pkg::*;

  localparam int unsigned RecoverCycles = 11500;  // 20 us
  localparam int unsigned RecoverSpan = 4096;  // least span of the rate after recovery
  localparam longint HangCycles = 20000;
  localparam longint TolerateQuiet = 9000;  // past one credit sync interval (8,192 cycles)
  localparam real P99TargetUs = 3.0;

  import "DPI-C" function real sys_wall_seconds();

  logic clk = 1'b0;
  logic [SysAdapters-1:0] rst_n = '1;

  // HOST BUSES
  logic [SysAdapters-1:0] rx_valid, rx_ready, tx_valid, tx_ready;
  logic [HostBits-1:0] rx_data[SysAdapters];
  logic [HostBits-1:0] tx_data[SysAdapters];
  host_rx_seg_t [HostSegs-1:0] rx_seg[SysAdapters];
  host_tx_seg_t [HostSegs-1:0] tx_seg[SysAdapters];
  logic [NumPorts-1:0] pause[SysAdapters];

  // LINKS, BY ADAPTER AND BY PLANE
  logic [NumPlanes-1:0] ltx_valid[SysAdapters], ltx_start[SysAdapters], ltx_ready[SysAdapters];
  logic [NumPlanes-1:0] lrx_valid[SysAdapters], lrx_start[SysAdapters], link_up[SysAdapters];
  logic [NumPlanes-1:0][BeatBits-1:0] ltx_data[SysAdapters], lrx_data[SysAdapters];
  logic [NumPlanes-1:0][NumClasses-1:0] xoff[SysAdapters];
  logic [SysAdapters-1:0] ptx_valid[NumPlanes], ptx_start[NumPlanes], ptx_ready[NumPlanes];
  logic [SysAdapters-1:0] prx_valid[NumPlanes], prx_start[NumPlanes], plink_up[NumPlanes];
  logic [SysAdapters-1:0][BeatBits-1:0] ptx_data[NumPlanes], prx_data[NumPlanes];
  logic [SysAdapters-1:0][NumClasses-1:0] pxoff[NumPlanes];

  // APB
  logic [SysAdapters-1:0] psel, penable, pwrite, pready, pslverr, irq;
  logic [15:0] paddr[SysAdapters];
  logic [31:0] pwdata[SysAdapters], prdata[SysAdapters];
  logic [3:0] pstrb[SysAdapters];
  logic [2:0] pprot[SysAdapters];

  // CLOCK
  initial begin
    forever begin
      #870 clk = 1'b1;
      #869 clk = 1'b0;
    end
  end

  always @(negedge clk) if (env != null) env.now++;

  // ADAPTERS AND HOST MODELS
  for (genvar a = 0; a < SysAdapters; a++) begin : g_adapter
    chb_fabric_adapter u_adapter (
      .clk_i(clk),
      .rst_ni(rst_n[a]),
      .adapter_id_i(8'(a)),
      .host_rx_valid_i(rx_valid[a]),
      .host_rx_ready_o(rx_ready[a]),
      .host_rx_data_i(rx_data[a]),
      .host_rx_seg_i(rx_seg[a]),
      .host_tx_valid_o(tx_valid[a]),
      .host_tx_ready_i(tx_ready[a]),
      .host_tx_data_o(tx_data[a]),
      .host_tx_seg_o(tx_seg[a]),
      .host_tx_pause_i(pause[a]),
      .link_tx_valid_o(ltx_valid[a]),
      .link_tx_start_o(ltx_start[a]),
      .link_tx_data_o(ltx_data[a]),
      .link_tx_ready_i(ltx_ready[a]),
      .link_rx_valid_i(lrx_valid[a]),
      .link_rx_start_i(lrx_start[a]),
      .link_rx_data_i(lrx_data[a]),
      .link_up_i(link_up[a]),
      .link_xoff_i(xoff[a]),
      .psel_i(psel[a]),
      .penable_i(penable[a]),
      .pwrite_i(pwrite[a]),
      .paddr_i(paddr[a]),
      .pwdata_i(pwdata[a]),
      .pstrb_i(pstrb[a]),
      .pprot_i(pprot[a]),
      .pready_o(pready[a]),
      .prdata_o(prdata[a]),
      .pslverr_o(pslverr[a]),
      .irq_o(irq[a])
    );

    sys_host_src #(.Adapter(a)) u_src (
      .clk_i(clk),
      .rst_ni(rst_n[a]),
      .valid_o(rx_valid[a]),
      .ready_i(rx_ready[a]),
      .data_o(rx_data[a]),
      .seg_o(rx_seg[a])
    );

    sys_host_sink #(.Adapter(a)) u_sink (
      .clk_i(clk),
      .rst_ni(rst_n[a]),
      .valid_i(tx_valid[a]),
      .ready_o(tx_ready[a]),
      .data_i(tx_data[a]),
      .seg_i(tx_seg[a]),
      .pause_o(pause[a])
    );

    // A link whose beat has waited 32 cycles for ready is in a long stall and leaves the
    // live set of the plane rounds until a beat moves (link note, Xoff and plane down).
    // Each change of that set may restart the rounds of the adapter's flows, which adds
    // one cell to the spread that the balance check allows.
    int stall_cycles[NumPlanes];
    bit stalled[NumPlanes];
    always @(posedge clk) begin
      for (int p = 0; p < NumPlanes; p++) begin
        bit now_stalled;
        if (!rst_n[a] || !ltx_valid[a][p] || ltx_ready[a][p]) stall_cycles[p] = 0;
        else stall_cycles[p]++;
        now_stalled = stall_cycles[p] >= 30;
        if (env != null && rst_n[a] && now_stalled != stalled[p]) env.live_changed(a);
        stalled[p] = now_stalled;
      end
    end

    // Data cells that a link handed back to the spray, which may then leave on another
    // plane behind later cells of their flow, and cells on offer that the spray left,
    // which later cells of their flow may pass on their own link.
    always @(posedge clk) begin
      if (env != null && rst_n[a]) begin
        for (int l = 0; l < NumPlanes; l++) begin
          if (u_adapter.tx_ret_valid[l] && u_adapter.tx_ret_ready[l])
            env.handed_back(a, u_adapter.tx_ret_cell[l].hdr);
          else if (u_adapter.tx_ret_valid[l])
            env.offered(a, l, u_adapter.tx_ret_cell[l].hdr);
        end
      end
    end

    sys_apb_master #(.Adapter(a)) u_apb (
      .clk_i(clk),
      .rst_ni(rst_n[a]),
      .psel_o(psel[a]),
      .penable_o(penable[a]),
      .pwrite_o(pwrite[a]),
      .paddr_o(paddr[a]),
      .pwdata_o(pwdata[a]),
      .pstrb_o(pstrb[a]),
      .pprot_o(pprot[a]),
      .pready_i(pready[a]),
      .prdata_i(prdata[a]),
      .pslverr_i(pslverr[a])
    );

    for (genvar p = 0; p < NumPlanes; p++) begin : g_link
      assign ptx_valid[p][a] = ltx_valid[a][p];
      assign ptx_start[p][a] = ltx_start[a][p];
      assign ptx_data[p][a] = ltx_data[a][p];
      assign ltx_ready[a][p] = ptx_ready[p][a];
      assign lrx_valid[a][p] = prx_valid[p][a];
      assign lrx_start[a][p] = prx_start[p][a];
      assign lrx_data[a][p] = prx_data[p][a];
      assign link_up[a][p] = plink_up[p][a];
      assign xoff[a][p] = pxoff[p][a];
    end
  end

  // PLANES
  for (genvar p = 0; p < NumPlanes; p++) begin : g_plane
    sys_plane #(.Plane(p)) u_plane (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tx_valid_i(ptx_valid[p]),
      .tx_start_i(ptx_start[p]),
      .tx_data_i(ptx_data[p]),
      .tx_ready_o(ptx_ready[p]),
      .rx_valid_o(prx_valid[p]),
      .rx_start_o(prx_start[p]),
      .rx_data_o(prx_data[p]),
      .link_up_o(plink_up[p]),
      .xoff_o(pxoff[p])
    );
  end

  // SIMULATION RATE
  real started_at;

  function automatic void report_rate();
    real seconds;
    seconds = sys_wall_seconds() - started_at;
    $display("RESULT rate cycles=%0d seconds=%.1f cycles_per_second=%.1f", env.now, seconds,
             real'(env.now) / (seconds > 0.0 ? seconds : 1.0));
  endfunction

  // WATCHDOG AND OUTPUT CHECKS
  always @(posedge clk) begin
    if (env.now >= env.max_cycles) begin
      $display("ERROR at cycle %0d: watchdog, the test did not finish", env.now);
      report_rate();
      $fatal(1, "TEST FAILED: watchdog");
    end
    if (env.errors >= 1000) begin
      report_rate();
      $fatal(1, "TEST FAILED: %0d errors", env.errors);
    end
    if (env.now % 4096 == 0) $fflush();
    for (int a = 0; a < SysAdapters; a++) begin
      if (rst_n[a] && ($isunknown(ltx_valid[a]) || $isunknown(pready[a]) || $isunknown(irq[a])))
        env.fail($sformatf("adapter %0d has an unknown control output", a));
    end
  end

  // REGISTER ACCESS
  task automatic apb(int a, bit write, logic [15:0] addr, logic [31:0] wdata,
                     output logic [31:0] rdata, output bit slverr);
    longint started;
    apb_timed(a, write, addr, wdata, rdata, slverr, started);
  endtask

  task automatic apb_timed(int a, bit write, logic [15:0] addr, logic [31:0] wdata,
                           output logic [31:0] rdata, output bit slverr, output longint started);
    sys_apb_req req;
    req = new();
    req.write = write;
    req.addr = addr;
    req.wdata = wdata;
    env.apb_q[a].push_back(req);
    while (!req.done) @(posedge clk);
    if (req.aborted) env.fail($sformatf("adapter %0d APB access to %04h cut by reset", a, addr));
    rdata = req.rdata;
    slverr = req.slverr;
    started = req.started;
  endtask

  // REGISTER MAP
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegStatus = 16'h0004;
  localparam logic [15:0] RegFlush = 16'h0010;
  localparam logic [15:0] RegGlb = 16'h0100;
  localparam logic [15:0] RegVoqLimit = 16'h010C;
  localparam logic [15:0] RegRsq = 16'h0128;
  localparam logic [15:0] RegCtrl = 16'h0118;
  localparam logic [31:0] ShareCtrl = 32'h00A0_0308;  // reset values with the spacing off
  localparam logic [31:0] PackCtrl = 32'h40A0_0308;  // reset values with a spacing of 1,024 cycles
  localparam logic [15:0] RegPhClean = 16'h013C;
  localparam logic [15:0] RegResync = 16'h014C;
  localparam logic [15:0] RegEcsRate = 16'h0200;
  localparam logic [15:0] RegEgrRate = 16'h0240;
  localparam logic [15:0] RegCounter = 16'h1000;
  localparam logic [15:0] RegUnmapped = 16'h0FF0;
  localparam logic [31:0] IdValue = 32'h4348_4201;
  localparam int unsigned CleanCycles = 256;  // planes join soon after reset
  localparam int unsigned GapTimeoutReset = 2300;
  localparam int unsigned RoundTripStages = 1000;  // both ends' pipelines, hold and slot wait
  localparam int unsigned XoffSlack = 32;  // cells a plane takes after raising xoff
  localparam int unsigned LinkCounters = 128;
  localparam logic [31:0] OverloadVoqLimit = 256;

  task automatic reg_write(int a, logic [15:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    apb(a, 1'b1, addr, data, rdata, slverr);
    if (slverr) env.fail($sformatf("adapter %0d write of %08h to %04h raised pslverr", a, data, addr));
  endtask

  task automatic reg_read(int a, logic [15:0] addr, output logic [31:0] data);
    bit slverr;
    apb(a, 1'b0, addr, '0, data, slverr);
    if (slverr) env.fail($sformatf("adapter %0d read of %04h raised pslverr", a, addr));
  endtask

  function automatic logic [31:0] rate_units(real rate_gbps);
    return 32'($rtoi(bytes_per_cycle(rate_gbps) * 64.0 + 0.5));
  endfunction

  // RESET TIMING
  // A run whose planes have short delays takes a shorter gap timeout, so that the quiet
  // time of pair resync, which must be at least twice the gap timeout and the fabric round
  // trip, ends soon after reset. The gap timeout covers the spread of the plane delays and
  // the longest wait in a plane queue below its xoff mark. Runs that lose cells or reset an
  // adapter keep the reset values, since those set how soon a loss is skipped.
  int unsigned gap_timeout, resync_quiet;  // 0 keeps the reset values

  function automatic void fit_reset_timing();
    int unsigned low, high, bubble, queue_wait, gap;
    low = env.plane_delay[0];
    high = low;
    bubble = 0;
    foreach (env.plane_delay[p]) begin
      if (env.plane_delay[p] < low) low = env.plane_delay[p];
      if (env.plane_delay[p] > high) high = env.plane_delay[p];
      if (env.bubble_permille[p] > bubble) bubble = env.bubble_permille[p];
    end
    if (!$test$plusargs("settle=")) env.settle = env.fabric_interval + high + 128;
    queue_wait = (env.xoff_on + XoffSlack) * CellBeats * 1000 / (1000 - bubble);
    gap = high - low + queue_wait;
    gap_timeout = 0;
    resync_quiet = 0;
    if (gap >= GapTimeoutReset || is_fault_test() || port_reset_timing() || env.test inside {"reset_one", "plane_pull", "flush", "seq_wrap", "mc_pull"} ||
        env.hdr_ppb + env.pay_ppb + env.drop_ppb + env.dup_ppb + env.mis_ppb + env.ctrl_drop_ppb + env.ctrl_bad_ppb != 0)
      return;
    gap_timeout = gap;
    resync_quiet = 2 * gap > 2 * high + RoundTripStages ? 2 * gap : 2 * high + RoundTripStages;
    $display("RESULT reset_timing gap_timeout=%0d resync_quiet=%0d clean=%0d settle=%0d", gap_timeout,
             resync_quiet, CleanCycles, env.settle);
  endfunction

  // Adapters at or above a lowered adapter count keep the full count, and the planes cut
  // them off from the others.
  task automatic configure(int a);
    logic [31:0] glb, back;
    glb = (32'(a < env.adapter_count ? env.adapter_count : SysAdapters) << 16) | 32'h1;
    reg_write(a, RegGlb, glb);
    reg_write(a, RegPhClean, CleanCycles);
    if (gap_timeout != 0) begin
      reg_write(a, RegRsq, gap_timeout);
      reg_write(a, RegResync, resync_quiet);
    end
    // Overload needs its VOQs full within the short window, which the full build's
    // per-VOQ limit of 4,096 cells would take about 37,000 cycles to reach.
    if (env.test == "overload") reg_write(a, RegVoqLimit, OverloadVoqLimit);
    // The share run needs control offered above its share, so its cells are not spaced.
    if (env.test == "share") reg_write(a, RegCtrl, ShareCtrl);
    if (env.test == "ctrl_pack") reg_write(a, RegCtrl, PackCtrl);
    port_configure(a);
    for (int p = 0; p < NumPorts; p++) begin
      reg_write(a, RegEcsRate + 16'(4 * p), rate_units(env.port_gbps[p]));
      reg_write(a, RegEgrRate + 16'(4 * p), rate_units(env.port_gbps[p]));
    end
    port_rates(a);
    reg_read(a, RegGlb, back);
    if (back != glb) env.fail($sformatf("adapter %0d GLB reads %08h after writing %08h", a, back, glb));
  endtask

  // Queued before reset ends, so it is presented in the first cycle after reset.
  task automatic first_access(int a);
    logic [31:0] rdata;
    bit slverr;
    longint started;
    apb_timed(a, 1'b0, RegId, '0, rdata, slverr, started);
    $display("RESULT apb_first_cycle adapter=%0d setup_cycle=%0d released=%0d rdata=%08h slverr=%0d", a,
             started, env.release_at[a], rdata, slverr);
    if (started != env.release_at[a])
      env.fail($sformatf("adapter %0d ID read started in cycle %0d, not in the first cycle after reset (%0d)",
                         a, started, env.release_at[a]));
    if (slverr || rdata != IdValue)
      env.fail($sformatf("adapter %0d ID read in the first cycle after reset gave %08h, pslverr %0d", a,
                         rdata, slverr));
  endtask

  task automatic apb_errors(int a);
    logic [31:0] rdata;
    bit slverr;
    apb(a, 1'b1, RegId, 32'hFFFF_FFFF, rdata, slverr);
    if (!slverr) env.fail($sformatf("adapter %0d write to the read-only ID gave no pslverr", a));
    apb(a, 1'b0, RegUnmapped, '0, rdata, slverr);
    if (!slverr) env.fail($sformatf("adapter %0d read of unmapped %04h gave no pslverr", a, RegUnmapped));
    apb(a, 1'b0, RegId, '0, rdata, slverr);
    if (slverr || rdata != IdValue) env.fail($sformatf("adapter %0d ID reads %08h after a refused write", a, rdata));
  endtask

  // Waits for init done, every plane in the spray mask and receive live on every link.
  task automatic wait_planes();
    logic [31:0] status;
    longint limit;
    limit = env.now + 200000;
    for (int a = 0; a < SysAdapters; a++) begin
      do begin
        repeat (64) @(posedge clk);
        reg_read(a, RegStatus, status);
      end while ((status[0] !== 1'b1 || status[8+:NumPlanes] !== '1 || status[16+:NumPlanes] !== '1) &&
                 env.now < limit);
      // Data moves between two adapters only once their pair has resynced after reset.
      while (status[1] !== 1'b1 && a < env.adapter_count && env.now < limit) begin
        repeat (64) @(posedge clk);
        reg_read(a, RegStatus, status);
      end
      $display("RESULT status adapter=%0d value=%08h cycle=%0d", a, status, env.now);
      if (status[0] !== 1'b1 || status[8+:NumPlanes] !== '1 || status[16+:NumPlanes] !== '1)
        env.fail($sformatf("adapter %0d STATUS %08h: not every plane joined", a, status));
    end
  endtask

  // Counter names follow the expected counts of the reference model.
  task automatic read_counters(int a);
    logic [31:0] c[LinkCounters+NumPlanes*16];
    string link_names[9];
    link_names = '{"framing", "hdr_crc", "pay_crc", "bad_type", "not_self", "bad_src", "bad_plane",
                   "rx_overrun", "tx_down_drop"};
    for (int n = 0; n < $size(c); n++) begin
      if (n < LinkCounters && !(n inside {[0:8], [16:24], [32:37], [43:45], [48:54], [64:67], [80:95]})) continue;
      if (n >= LinkCounters && (n - LinkCounters) % 16 > 8) continue;
      reg_read(a, RegCounter + 16'(4 * n), c[n]);
      if (c[n] != 0) $display("RESULT register adapter=%0d counter=%0d value=%0d", a, n, c[n]);
    end
    env.got_cnt[a]["pkts"] = c[0];
    env.got_cnt[a]["runt"] = c[1];
    env.got_cnt[a]["bad_dest"] = c[2];
    env.got_cnt[a]["len_mismatch"] = c[3];
    env.got_cnt[a]["missing_eop"] = c[4];
    env.got_cnt[a]["host_err"] = c[5];
    env.got_cnt[a]["ingress_drop"] = c[6] + c[7];
    env.got_cnt[a]["flush_cut"] = c[7];
    env.got_cnt[a]["mc_empty"] = c[8];
    env.got_cnt[a]["flush_cells"] = c[24];
    env.got_cnt[a]["msg_malformed"] = c[32];
    env.got_cnt[a]["grant_over_cap"] = c[34];
    env.got_cnt[a]["report_bad"] = c[36];
    env.got_cnt[a]["release_bad"] = c[37];
    env.got_cnt[a]["ctrl_overrun"] = c[43];
    env.got_cnt[a]["grant_drop"] = c[44];
    env.got_cnt[a]["far_resync"] = c[45];
    env.got_cnt[a]["dup_late"] = c[48] + c[49] + c[50];
    env.got_cnt[a]["ahead_drop"] = c[51];
    env.got_cnt[a]["unsynced"] = c[52];
    env.got_cnt[a]["stash_full"] = c[53];
    env.got_cnt[a]["gap_skip"] = c[54];
    env.got_cnt[a]["no_buffer"] = c[64];
    env.got_cnt[a]["no_handle"] = c[65];
    env.got_cnt[a]["bad_discard"] = c[66];
    foreach (link_names[k]) begin
      longint sum;
      sum = 0;
      for (int l = 0; l < NumPlanes; l++) sum += c[LinkCounters+16*l+k];
      env.got_cnt[a][link_names[k]] = sum;
    end
    env.counters_read[a] = 1'b1;
  endtask

  // RESET
  // Reset falls before the first clock edge, so every flop sees its edge even when the
  // run starts from random values.
  task automatic reset_all(int cycles);
    #100 rst_n = '0;
    if (env.first_transfer) first_packets();
    repeat (cycles) @(posedge clk);
    foreach (env.release_at[a]) env.release_at[a] = env.now + 1;
    @(posedge clk);
    rst_n <= '1;
  endtask

  // Queued during reset, so each source presents a start in the first cycle after it.
  function automatic void first_packets();
    for (int a = 0; a < SysAdapters; a++) begin
      sys_pkt p;
      p = new();
      p.id = {8'(a), 8'hF1, 16'd0};
      p.src = a;
      p.dst = (a + 1) % SysAdapters;
      p.port = env.src_ports[a].size() > 0 ? env.src_ports[a][0] : 0;
      p.cls = env.src_classes[a].size() > 0 ? env.src_classes[a][0] : 0;
      p.kind = KindGood;
      p.decl_len = 1500;
      p.wire_len = 1500;
      env.inject[a].push_back(p);
    end
  endfunction

  function automatic void check_first_transfers();
    for (int a = 0; a < SysAdapters; a++) begin
      sys_pkt p;
      p = env.first_after_reset[a];
      if (p == null) begin
        env.fail($sformatf("adapter %0d host start not presented in the first cycle after reset", a));
      end else begin
        $display("RESULT first_transfer adapter=%0d accepted_after=%0d delivered=%0d", a,
                 p.sop_in - env.release_at[a], p.delivered);
        if (p.sop_in < 0) env.fail($sformatf("adapter %0d never took the start presented after reset", a));
      end
    end
  endfunction

  task automatic reset_one(int a, int cycles, longint tolerate_after);
    @(posedge clk);
    rst_n[a] <= 1'b0;
    env.tolerate(a, env.now + cycles + tolerate_after);

    // A cell cut by the reset is dropped by its plane at the next edge.
    @(posedge clk);
    env.source_reset(a);
    repeat (cycles - 1) @(posedge clk);
    env.release_at[a] = env.now + 1;
    env.counters_restart(a, env.now + 1);
    fork
      first_access(a);
    join_none
    @(posedge clk);
    rst_n[a] <= 1'b1;
    $display("RESULT reset adapter=%0d released_cycle=%0d", a, env.now);
  endtask

  task automatic wait_host_ready();
    longint limit;
    bit seen[SysAdapters];
    bit all;
    limit = env.now + 50000;
    foreach (seen[a]) seen[a] = 1'b0;
    while (env.now < limit) begin
      @(posedge clk);
      all = 1'b1;
      foreach (seen[a]) begin
        seen[a] |= (rx_ready[a] === 1'b1);
        all &= seen[a];
      end
      if (all) break;
    end
    foreach (seen[a]) if (!seen[a]) env.fail($sformatf("adapter %0d host receive ready never rose", a));
    $display("RESULT init ready_cycle=%0d", env.now);
  endtask

  // TRAFFIC
  task automatic set_all_to_all(real rate, int ports, int classes);
    for (int a = 0; a < SysAdapters; a++) begin
      env.src_gbps[a] = rate;
      env.src_dests[a].delete();
      env.src_ports[a].delete();
      env.src_classes[a].delete();
      for (int d = 0; d < SysAdapters; d++) env.src_dests[a].push_back(d);
      for (int p = 0; p < ports; p++) env.src_ports[a].push_back(p);
      for (int c = 0; c < classes; c++) env.src_classes[a].push_back(c);
    end
  endtask

  task automatic set_size(string size);
    if (size == "imix") env.size_mode = SizeImix;
    else if (size == "random") env.size_mode = SizeRandom;
    else begin
      env.size_mode = SizeFixed;
      env.fixed_size = size.atoi();
    end
  endtask

  task automatic sources(bit on);
    foreach (env.src_on[a]) env.src_on[a] = on;
  endtask

  task automatic run_window();
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
  endtask

  // Waits for every expected packet, then for tolerated ones to stop arriving. A grant
  // lost around a reset comes back with the next credit sync, so the wait for tolerated
  // packets outlasts its interval. The count walks every packet, so it is taken only
  // every 256 cycles.
  task automatic drain();
    longint limit, last_pkts, quiet_since;
    bit hung;
    limit = env.now + env.drain;
    last_pkts = env.del_pkts;
    quiet_since = env.now;
    while (env.now < limit && env.outstanding(1'b0) > 0) begin
      repeat (256) @(posedge clk);
      if (env.del_pkts != last_pkts) begin
        last_pkts = env.del_pkts;
        quiet_since = env.now;
      end else if (env.now - quiet_since > HangCycles) begin
        // Where refusals are allowed, packets that never entered the fabric are refused or
        // held, and the exact admission drop count tells the two apart.
        if (env.allow_adm_drop && entered_outstanding() == 0) break;
        env.fail($sformatf("no packet delivered for %0d cycles while %0d are expected", HangCycles,
                           env.outstanding(1'b0)));
        hung = 1'b1;
        break;
      end
    end
    last_pkts = env.del_pkts;
    quiet_since = env.now;
    while (!hung && env.now < limit && env.outstanding(1'b1) > 0 && env.now - quiet_since < TolerateQuiet) begin
      repeat (256) @(posedge clk);
      if (env.del_pkts != last_pkts) begin
        last_pkts = env.del_pkts;
        quiet_since = env.now;
      end
    end
    repeat (200) @(posedge clk);
    $display("RESULT drain end_cycle=%0d outstanding=%0d", env.now, env.outstanding(1'b1));
  endtask

  // TESTS
  // LATENCY
  // Credit is held by a 64-byte packet of the same flow ahead of each measured packet.
  // Its grant of 2,048 bytes covers the measured packet, and the source returns the rest
  // in its next report to the destination, so the control spacing is raised to hold that
  // report back while the measured packet passes.
  localparam int unsigned LatencyPackets = 8;
  localparam int unsigned PrimerBytes = 64;
  localparam logic [7:0] LatencySpacing = 8'd255;  // 4,080 cycles
  localparam longint StartTarget = 48;
  localparam longint EndTarget = 64;  // plus the plane skew

  function automatic sys_pkt latency_packet(int src, int dst, int k, logic [7:0] kind, int bytes);
    sys_pkt p;
    p = new();
    p.id = {8'(src), kind, 16'(k)};
    p.src = src;
    p.dst = dst;
    p.port = k % 4;
    p.cls = 0;
    p.kind = KindGood;
    p.decl_len = bytes;
    p.wire_len = bytes;
    return p;
  endfunction

  task automatic wait_delivered(sys_pkt p, output bit ok);
    longint limit;
    limit = env.now + 8000;
    while (!p.delivered && env.now < limit) @(posedge clk);
    ok = p.delivered;
    if (!ok) env.fail({"latency packet ", p.name(), " not delivered"});
  endtask

  // Grant bytes that had reached the source of a flow before a cycle, from the newest
  // count, modulo the 27 bits that a 16-bit grant count spans
  function automatic logic [26:0] granted_before(int src, int dst, longint cycle);
    logic [26:0] bytes, count_bytes, ahead;
    int unsigned k;
    bit any;
    bytes = '0;
    any = 1'b0;
    k = stream_key(src, dst, 0);
    if (!env.grant_seen.exists(k)) return bytes;
    foreach (env.grant_seen[k][i]) begin
      if (env.grant_seen[k][i] >= cycle) continue;
      count_bytes = 27'(env.grant_count_seen[k][i]) * 27'(GrantBytes);
      ahead = count_bytes - bytes;
      if (!any || !ahead[26]) bytes = count_bytes;
      any = 1'b1;
    end
    return bytes;
  endfunction

  task automatic test_latency();
    longint skew, start_min, start_max, end_min, end_max;
    logic [31:0] ctrl;
    start_min = -1;
    start_max = -1;
    end_min = -1;
    end_max = -1;
    skew = 0;
    for (int p = 0; p < NumPlanes; p++) begin
      for (int q = 0; q < NumPlanes; q++) begin
        if (env.plane_delay[p] - env.plane_delay[q] > skew) skew = env.plane_delay[p] - env.plane_delay[q];
      end
    end
    for (int a = 0; a < SysAdapters; a++) begin
      reg_read(a, RegCtrl, ctrl);
      reg_write(a, RegCtrl, {LatencySpacing, ctrl[23:0]});
    end
    env.track_cells = 1'b1;
    for (int k = 0; k < LatencyPackets; k++) begin
      sys_pkt primer, p;
      int src, dst;
      bit ok;
      longint last_in, first, to_eop;
      logic [26:0] granted, shortfall;
      src = k % SysAdapters;
      dst = (k + 1) % SysAdapters;

      // credit held
      primer = latency_packet(src, dst, k, 8'hF2, PrimerBytes);
      env.inject[src].push_back(primer);
      wait_delivered(primer, ok);
      if (!ok) continue;

      // measured packet, each at its own phase to the links' cell slots
      repeat ((5 * k) % CellBeats) @(posedge clk);
      p = latency_packet(src, dst, k, 8'hF0, 1500);
      env.inject[src].push_back(p);
      wait_delivered(p, ok);
      if (!ok) continue;
      last_in = -1;
      foreach (p.cells[i]) begin
        if (!env.cell_arrival.exists(p.cells[i])) env.fail({"latency packet ", p.name(), " has a cell that never arrived"});
        else if (env.cell_arrival[p.cells[i]] > last_in) last_in = env.cell_arrival[p.cells[i]];
      end
      first = p.first_cell - p.sop_in;
      to_eop = p.eop_out - last_in;
      granted = granted_before(src, dst, p.sop_in);
      shortfall = p.first_cum[26:0] - granted;
      $display("RESULT latency packet=%0d src=%0d dst=%0d sop_to_first_cell=%0d granted_before_start=%0d first_cell_credit_cum=%0d last_cell_in_to_eop=%0d skew=%0d",
               k, src, dst, first, granted, p.first_cum, to_eop, skew);

      // A first cell charged beyond the grants that had arrived by the start waited for
      // credit, so the held credit the target assumes was gone. The packet cannot show the
      // target, which is reported as a miss of it.
      if (shortfall != 0 && !shortfall[26])
        env.miss("start_latency", $sformatf("packet %0d: its first cell needed %0d bytes of grant that reached the source after its start",
                           k, shortfall));
      if (first > StartTarget)
        env.miss("start_latency", $sformatf("packet %0d took %0d cycles from start to first cell with credit held, over %0d",
                                            k, first, StartTarget));
      if (to_eop > EndTarget + skew)
        env.miss("end_latency", $sformatf("packet %0d took %0d cycles from last cell in to end of packet out, over %0d",
                                          k, to_eop, EndTarget + skew));
      if (start_min < 0 || first < start_min) start_min = first;
      if (first > start_max) start_max = first;
      if (end_min < 0 || to_eop < end_min) end_min = to_eop;
      if (to_eop > end_max) end_max = to_eop;
      repeat (2000) @(posedge clk);
    end
    $display("RESULT latency_summary packets=%0d sop_to_first_cell_min=%0d max=%0d target=%0d last_cell_in_to_eop_min=%0d max=%0d target=%0d",
             LatencyPackets, start_min, start_max, StartTarget, end_min, end_max, EndTarget + skew);
  endtask

  task automatic test_reset_one();
    longint quiet, released;
    sys_pkt first;
    bit reported;
    quiet = 8 * 575 + 4000;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    repeat (env.warm + 4000) @(posedge clk);
    reset_one(1, 40, quiet);
    released = env.now;
    @(posedge clk);
    first = env.first_after_reset[1];
    if (first == null) env.fail("adapter 1 host transfer not presented in the first cycle after reset");
    fork
      configure(1);
    join_none
    while (env.now < env.win_end) begin
      @(posedge clk);
      if (first != null && first.sop_in >= 0 && !reported) begin
        $display("RESULT reset adapter=1 first_transfer_accepted_after=%0d", first.sop_in - released);
        reported = 1'b1;
      end
    end
    if (first != null && first.sop_in < 0)
      env.fail("adapter 1 never accepted the host transfer presented in the first cycle after reset");
    sources(1'b0);
  endtask

  // The flush meets a jumbo packet in progress to the VOQ and grants still in flight
  // for its backlog. Packets of the flow that start after it must all be delivered.
  sys_pkt flush_victim;

  task automatic test_flush();
    longint flush_at, limit;
    int unsigned voq;
    sys_pkt cut;
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    env.tolerate_stream(0, 1, 0, env.win_end + env.drain);
    sources(1'b1);
    repeat (env.warm + env.measure / 3) @(posedge clk);
    limit = env.now + 20000;
    while (env.now < limit && !(g_adapter[0].u_src.cur != null && g_adapter[0].u_src.cur.dst == 1 &&
                                g_adapter[0].u_src.cur.cls == 0 && g_adapter[0].u_src.cur_sent >= 2048))
      @(posedge clk);
    if (env.now >= limit) env.fail("no packet of the flushed VOQ was in progress at the flush");
    voq = (1 << ClassIdW) | 0;
    flush_at = env.now;
    cut = g_adapter[0].u_src.cur;
    reg_write(0, RegFlush, 32'h8000_0000 | 32'(voq));
    env.tolerate_stream(0, 1, 0, env.now + 64);
    env.src_gbps[0] = 80.0;
    $display("RESULT flush adapter=0 voq=%0d cycle=%0d", voq, flush_at);
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
    flush_victim = cut;
  endtask

  `include "sys_tests_fault.svh"

  // The plane is left out, or with +rejoin=N returned N cycles after the pull.
  task automatic test_plane_pull();
    longint pull_at;
    int rejoin;
    rejoin = 0;
    void'($value$plusargs("rejoin=%d", rejoin));
    env.win_start = env.now + env.warm;
    env.win_end = env.win_start + env.measure;
    sources(1'b1);
    repeat (env.warm + env.measure / 3) @(posedge clk);
    pull_at = env.now;
    env.pulled[5] = 1'b1;
    env.tolerate(-1, env.now + 500);
    $display("RESULT plane_pull plane=5 cycle=%0d", pull_at);
    hold_for_recovery(pull_at);
    if (rejoin > 0) begin
      repeat (rejoin) @(posedge clk);
      env.pulled[5] = 1'b0;
      wait_join(5, RecoverCycles);
      foreach (joined[a]) begin
        $display("RESULT plane_return plane=5 cycle=%0d adapter=%0d joined_cycle=%0d", pull_at + rejoin, a,
                 joined[a]);
        if (joined[a] < 0) env.fail($sformatf("plane 5 did not rejoin adapter %0d after its return", a));
      end
    end
    while (env.now < env.win_end) @(posedge clk);
    sources(1'b0);
    check_recovery(pull_at);
  endtask

  `include "sys_tests_mcast.svh"
  `include "sys_tests_port.svh"
  `include "sys_tests_egress.svh"

  task automatic setup_test(ref string size);
    bit known;
    set_all_to_all(400.0, 4, 1);
    case (env.test)
      "a2a": ;
      "single": begin
        foreach (env.src_dests[a]) env.src_dests[a].delete();
        env.src_dests[0] = {1};
        env.src_ports[0] = {0};
        env.src_classes[0] = {0};
        env.port_gbps[0] = 400.0;
        size = "1500";
      end
      "pack_edge": begin
        set_all_to_all(300.0, 4, 1);
        size = "228";
      end
      "overload": begin
        for (int a = 0; a < SysAdapters; a++) begin
          env.src_dests[a].delete();
          env.src_ports[a] = {0};
          env.src_gbps[a] = 250.0;
          if (a < 3) env.src_dests[a].push_back(3);
        end
        env.port_gbps[0] = 400.0;
        env.allow_adm_drop = 1'b1;
        size = "imix";
      end
      "flush": begin
        set_all_to_all(200.0, 4, 1);
        for (int a = 1; a < SysAdapters; a++) env.src_ports[a] = {1, 2, 3};
        env.src_dests[0] = {1};
        env.src_ports[0] = {0};
        env.src_gbps[0] = 150.0;
        env.port_gbps[0] = 100.0;
        env.allow_src_gap = 1'b1;
        size = "9216";
      end
      "converge": begin
        for (int a = 0; a < SysAdapters; a++) begin
          env.src_dests[a].delete();
          env.src_ports[a] = {0};
          env.src_gbps[a] = 120.0;
          if (a < 3) env.src_dests[a].push_back(3);
        end
        env.port_gbps[0] = 400.0;
        size = "imix";
      end
      "latency": begin
        env.ready_permille = 1000;
        size = "1500";
      end
      "reset_one": begin
        set_all_to_all(300.0, 4, 2);
        env.measure = 30000;
        env.allow_src_gap = 1'b1;
        env.spray_check = 1'b0;
        size = "imix";
      end
      "rand_init": begin
        for (int a = 0; a < SysAdapters; a++) begin
          env.src_gbps[a] = 50.0 + real'($urandom % 50);
          env.src_dests[a].delete();
          env.src_ports[a].delete();
          env.src_classes[a].delete();
          for (int d = 0; d < SysAdapters; d++) if ($urandom % 3 != 0 || d == a) env.src_dests[a].push_back(d);
          for (int p = 0; p < 1 + $urandom % 8; p++) env.src_ports[a].push_back($urandom % NumPorts);
          for (int c = 0; c < 1 + $urandom % 3; c++) env.src_classes[a].push_back($urandom % NumClasses);
        end
        for (int p = 0; p < NumPlanes; p++) begin
          env.plane_delay[p] = $urandom % 200;
          env.bubble_permille[p] = $urandom % 50;
        end
        env.tx_stall_permille = $urandom % 50;
        env.ready_permille = 700 + $urandom % 300;
        env.spray_check = 1'b1;
        env.size_min = 64;
        env.size_max = 2000;
        size = "random";
      end
      "faults": begin
        env.hdr_ppb = 5000;
        env.pay_ppb = 5000;
        env.measure = 40000;
        size = "imix";
      end
      "fault_mix": begin
        set_all_to_all(300.0, 4, 2);
        env.hdr_ppb = 100000;
        env.pay_ppb = 100000;
        env.drop_ppb = 100000;
        env.dup_ppb = 100000;
        env.mis_ppb = 100000;
        env.spray_check = 1'b0;
        size = "imix";
      end
      "ctrl_loss": begin
        env.ctrl_drop_ppb = 1000000;
        env.ctrl_bad_ppb = 1000000;
        size = "1500";
      end
      "plane_pull": begin
        env.allow_src_gap = 1'b1;
        env.spray_check = 1'b0;
        env.measure = 30000;
        size = "imix";
      end
      "load90": begin
        set_all_to_all(360.0, 4, NumClasses);
        foreach (env.port_gbps[p]) env.port_gbps[p] = 100.0;
        env.poisson = 1'b1;
        env.measure = 40000;
        size = "imix";
      end
      "skew": begin
        for (int p = 0; p < NumPlanes; p++) env.plane_delay[p] = p * MaxSkewCycles / (NumPlanes - 1);
        size = "imix";
      end
      "host_errors": begin
        set_all_to_all(300.0, 4, 2);
        for (int k = 1; k < NumKinds; k++) env.err_ppm[k] = 20000;
        size = "imix";
      end
      "xoff": begin
        set_all_to_all(300.0, 4, 2);
        env.bubble_permille[0] = 400;
        env.bubble_permille[1] = 400;
        env.xoff_on = 16;
        env.xoff_off = 8;
        size = "1500";
      end
      "pause": begin
        set_all_to_all(300.0, 4, 2);
        env.pause_ppm = 200;
        env.pause_min = 200;
        env.pause_max = 2000;
        env.allow_adm_drop = 1'b1;
        size = "imix";
      end
      default: begin
        if (is_fault_test()) fault_setup(size);
        else if (is_mcast_test()) mcast_setup(size);
        else if (is_port_test()) port_setup(size);
        else if (is_egress_test()) egress_setup(size);
        else begin
          perf_setup(size, known);
          if (!known) env.fail({"unknown test ", env.test});
        end
      end
    endcase
  endtask

  task automatic plusargs(ref string size);
    int v;
    void'($value$plusargs("size=%s", size));
    if ($value$plusargs("warm=%d", v)) env.warm = v;
    if ($value$plusargs("measure=%d", v)) env.measure = v;
    if ($value$plusargs("drain=%d", v)) env.drain = v;
    if ($value$plusargs("settle=%d", v)) env.settle = v;
    if ($value$plusargs("rate=%d", v)) foreach (env.src_gbps[a]) env.src_gbps[a] = real'(v);
    if ($value$plusargs("ready=%d", v)) env.ready_permille = v;
    if ($value$plusargs("delay=%d", v)) foreach (env.plane_delay[p]) env.plane_delay[p] = v;
    if ($value$plusargs("corrupt_ppb=%d", v)) begin
      env.hdr_ppb = v / 2;
      env.pay_ppb = v - v / 2;
    end
    if ($value$plusargs("drop_ppb=%d", v)) env.drop_ppb = v;
    if ($value$plusargs("dup_ppb=%d", v)) env.dup_ppb = v;
    if ($value$plusargs("misroute_ppb=%d", v)) env.mis_ppb = v;
    if ($value$plusargs("ctrl_drop_ppb=%d", v)) env.ctrl_drop_ppb = v;
    if ($value$plusargs("bubble=%d", v)) foreach (env.bubble_permille[p]) env.bubble_permille[p] = v;
    if ($value$plusargs("tx_stall=%d", v)) env.tx_stall_permille = v;
    if ($value$plusargs("first_transfer=%d", v)) env.first_transfer = v != 0;
    if ($value$plusargs("msg_check=%d", v)) env.msg_check = v != 0;
    if ($value$plusargs("size_min=%d", v)) env.size_min = v;
    if ($value$plusargs("size_max=%d", v)) env.size_max = v;
    perf_plusargs();
  endtask

  `include "sys_tests_perf.svh"

  // MAIN
  initial begin
    string size;
    bit exact;
    env = new();
    started_at = sys_wall_seconds();
    size = "1500";
    void'($value$plusargs("test=%s", env.test));
    void'($value$plusargs("seed=%d", env.seed));
    void'($urandom(env.seed));
    setup_test(size);
    plusargs(size);
    set_size(size);
    fit_reset_timing();
    env.max_cycles = env.warm + env.measure + env.drain + 150000;
    $display("RESULT config test=%s seed=%0d size=%s warm=%0d measure=%0d", env.test, env.seed, size,
             env.warm, env.measure);

    for (int a = 0; a < SysAdapters; a++) begin
      automatic int ad = a;
      fork
        begin
          first_access(ad);
          configure(ad);
        end
      join_none
    end
    if (env.test == "latency") env.first_transfer = 1'b0;
    reset_all(env.test == "rand_init" ? 2 : 20);
    wait_host_ready();
    apb_errors(0);
    wait_planes();

    // Destinations become reachable with the next fabric cell of each plane.
    repeat (env.settle) @(posedge clk);
    env.spray_restart();
    env.msg_from = env.now;
    if (is_egress_test() || $test$plusargs("buffer_idle")) buffer_watch_start();

    case (env.test)
      "latency": test_latency();
      "reset_one": test_reset_one();
      "plane_pull": test_plane_pull();
      "flush": test_flush();
      "seq_wrap": test_seq_wrap();
      "pace": test_pace();
      default:
      if (is_fault_test()) fault_run();
      else if (is_mcast_test()) mcast_run();
      else if (is_port_test()) port_run();
      else if (is_egress_test()) egress_run();
      else run_window();
    endcase
    drain();
    egress_check();
    for (int a = 0; a < SysAdapters; a++) read_counters(a);
    if (env.first_transfer) check_first_transfers();

    env.final_check();
    if (env.test != "latency") begin
      env.report_throughput();
      env.report_p99(env.test == "load90" ? P99TargetUs : 0.0);
    end
    if (env.test == "a2a" || env.test == "converge" || env.test == "faults" ||
        env.test == "ctrl_loss" || env.test == "skew" || env.test == "single")
      env.check_throughput(0.99);
    env.report_losses();
    perf_checks();
    if (env.test == "pack_edge" && env.edge_ends == 0)
      env.fail("no packet ended on the last payload byte of a cell");
    if (env.test == "overload" && env.got_cnt[0]["ingress_drop"] + env.got_cnt[1]["ingress_drop"] +
        env.got_cnt[2]["ingress_drop"] == 0)
      env.fail("no packet was refused at admission");
    if (env.test == "flush") begin
      $display("RESULT flush cells_removed=%0d packets_cut=%0d", env.got_cnt[0]["flush_cells"],
               env.got_cnt[0]["flush_cut"]);
      if (env.got_cnt[0]["flush_cells"] == 0) env.fail("the flush removed no cell");
      if (env.got_cnt[0]["flush_cut"] == 0) env.fail("the flush cut no packet in progress");
      if (flush_victim != null && flush_victim.delivered)
        env.fail({"packet ", flush_victim.name(), " was delivered although the flush met it in progress"});
    end
    if (env.test == "xoff" && env.xoff_rises == 0) env.fail("the planes never raised xoff");
    if (env.test == "host_errors")
      foreach (env.offer_lost[a])
        if (env.offer_lost[a] > 0)
          env.fail($sformatf("source %0d could not offer %0d packets", a, env.offer_lost[a]));
    fault_check();
    mcast_check();
    port_check();
    exact = env.test != "reset_one" && env.test != "plane_pull" && env.test != "flush" && env.test != "reset_answers";
    env.compare_counts(exact);
    report_rate();
    if (env.errors > 0) begin
      $display("TEST FAILED: %0d errors", env.errors);
      $fatal(1, "TEST FAILED");
    end
    if (env.misses > 0) begin
      $display("TEST FAILED: target misses only");
      $fatal(1, "TEST FAILED: target misses only");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
