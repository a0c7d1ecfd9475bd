// Resequencer unit test against the transaction-level model in tb_reseq_pkg.
module tb_reseq;
  import chb_pkg::*;
  import tb_reseq_pkg::*;

  typedef struct {
    int ctx;
    int seq;
    logic [31:0] cum;
    int plane;
    bit no_evidence;
    longint due;
  } fabric_cell_t;

  typedef struct {
    int ctx;
    int seq;
    longint t;
  } op_t;

  // DUT
  // The reset also disables the assertions, which lint reports as a reset used both ways.
  /* verilator lint_off SYNCASYNCNET */
  logic clk;
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  rsq_cfg_t cfg;
  logic [NumPlanes-1:0] rx_live;
  logic arr_valid;
  logic arr_ready;
  rsq_arrival_t arr;
  logic flush_valid;
  logic flush_ready;
  rsq_flush_t flush;
  logic rpt_valid;
  logic rpt_ready;
  logic rpt_room;
  rsq_report_t rpt;
  logic out_valid;
  logic out_ready;
  rsq_out_t out;
  logic done_valid;
  seq_done_t done;
  logic init_done;
  rsq_ev_t ev;

  chb_reseq dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cfg_i        (cfg),
    .rx_live_i    (rx_live),
    .arr_valid_i  (arr_valid),
    .arr_ready_o  (arr_ready),
    .arr_i        (arr),
    .flush_valid_i(flush_valid),
    .flush_ready_o(flush_ready),
    .flush_i      (flush),
    .rpt_valid_i  (rpt_valid),
    .rpt_ready_o  (rpt_ready),
    .rpt_room_o   (rpt_room),
    .rpt_i        (rpt),
    .out_valid_o  (out_valid),
    .out_ready_i  (out_ready),
    .out_o        (out),
    .done_valid_o (done_valid),
    .done_o       (done),
    .init_done_o  (init_done),
    .ev_o         (ev)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  reseq_model model;

  // TEST SETTINGS
  string test_name;
  int seed;
  int num_ctx;
  int ctx_base;
  int pct_send;
  int loss_pm;  // per mille
  int dup_pct;
  int stray_pm;
  int oow_pm;
  int skew_max;
  int jitter;
  int send_window;
  int pct_ready;
  bit ready_bursts;
  int arrivals_target;
  int resets_planned;
  longint max_cycles;
  int progress_every;
  bit trace;
  logic [NumPlanes-1:0] tx_mask;

  // SOURCES AND PLANES
  int send_seq[NumContexts];
  int last_lost[NumContexts];
  longint inferred_before_drop;
  bit lost_any[NumContexts];
  logic [31:0] send_cum[NumContexts];
  int spray[NumContexts];
  fabric_cell_t plane_q[NumPlanes][$];
  longint plane_due[NumPlanes];
  int skew[NumPlanes];
  fabric_cell_t direct_q[$];
  op_t flush_q[$];
  op_t rpt_q[$];
  op_t flush_pipe[$];
  op_t rpt_pipe[$];
  int free_handles[$];
  int plane_rr;
  bit generating;
  bit in_reset;
  bit started;
  bit armed;  // assertions start with the first reset
  longint cycle;
  longint last_progress;
  longint no_handle_losses;
  longint lost_cells;
  int straddle_lost;  // cells lost on purpose around the wrap
  bit wrap_sent;
  int resets_done;
  int waited_init;  // arrivals taken in the first cycle after init
  logic [31:0] driven_cum;
  int driven_plane;

  // Report engine and arrival waits of the flood test
  localparam int LinkBurst = 8;
  localparam int CellTime = 16;
  localparam int FloodCells = 8;
  localparam int EngineDelay = 2;
  localparam int WaitBound = 1;  // cycles an arrival waits for other work
  localparam int BurstBound = LinkBurst + LinkBurst / 2;  // two arrivals for each other operation
  op_t engine_q[$];
  bit engine_check;  // the engine checks the next cell in this cycle
  int engine_sent;
  longint room_low;
  longint refused;
  longint arr_wait;
  longint arr_wait_max;
  longint arr_due;
  longint burst_latency_max;

  // Arrival timestamps for the throughput figures
  longint first_take;
  longint last_take;
  longint takes;
  longint first_rel;
  longint last_rel;
  longint rels;

  function automatic int rnd(int hi);
    return int'($urandom_range(hi, 0));
  endfunction

  task automatic fail(string msg);
    $error("[%0d] %s", cycle, msg);
    $fatal(1, "tb_reseq failed");
  endtask

  // HANDLES
  function automatic void handles_reset();
    free_handles.delete();
    for (int h = 0; h < CellHandles; h++) free_handles.push_back(h);
  endfunction

  function automatic int take_handle();
    int i;
    int h;
    if (free_handles.size() == 0) return -1;
    i = rnd(free_handles.size() - 1);
    h = free_handles[i];
    free_handles.delete(i);
    return h;
  endfunction

  // SENDING
  function automatic void enqueue(int p, fabric_cell_t fabric_cell, int extra);
    longint due;
    due = cycle + skew[p] + rnd(jitter) + extra;
    if (due < plane_due[p]) due = plane_due[p];
    plane_due[p] = due;
    fabric_cell.plane = p;
    fabric_cell.due = due;
    plane_q[p].push_back(fabric_cell);
  endfunction

  function automatic int next_plane(int c);
    for (int i = 0; i < NumPlanes; i++) begin
      spray[c] = (spray[c] + 1) % NumPlanes;
      if (tx_mask[spray[c]]) return spray[c];
    end
    return 0;
  endfunction

  function automatic void send_one(int c);
    fabric_cell_t fabric_cell;
    int p;
    fabric_cell.ctx = c;
    fabric_cell.seq = send_seq[c];
    fabric_cell.no_evidence = 1'b0;
    send_cum[c] += 32'(1 + rnd(2047));
    fabric_cell.cum = send_cum[c];
    send_seq[c] = seq_add(send_seq[c], 1);
    p = next_plane(c);
    // The wrap run loses the last sequence number before the wrap and the first after it.
    if (test_name == "wrap" && (fabric_cell.seq == SeqMod - 1 || (fabric_cell.seq == 0 && wrap_sent))) begin
      wrap_sent = 1'b1;
      straddle_lost++;
      lost_cells++;
      last_lost[c] = fabric_cell.seq;
      lost_any[c] = 1'b1;
      return;
    end
    if (rnd(999) < loss_pm) begin
      lost_cells++;
      last_lost[c] = fabric_cell.seq;
      lost_any[c] = 1'b1;
      return;
    end
    enqueue(p, fabric_cell, 0);
    if (rnd(99) < dup_pct) enqueue(p, fabric_cell, rnd(3));
  endfunction

  function automatic void generate_traffic();
    int c;
    if (rnd(99) >= pct_send) return;
    c = ctx_base + rnd(num_ctx - 1);
    if (seq_dist(send_seq[c], model.next[c]) >= send_window) return;
    send_one(c);
  endfunction

  // Copies of released cells and cells far outside the window, straight to the input
  function automatic void stray_traffic();
    fabric_cell_t fabric_cell;
    int c;
    c = ctx_base + rnd(num_ctx - 1);
    fabric_cell.ctx = c;
    fabric_cell.cum = 32'hdead_0000 | 32'(rnd(65535));
    fabric_cell.no_evidence = 1'b0;
    fabric_cell.plane = rnd(NumPlanes - 1);
    fabric_cell.due = cycle;
    if (rnd(999) < stray_pm) begin
      case (rnd(3))
        0: fabric_cell.seq = seq_add(model.next[c], SeqMod - 1);
        1: fabric_cell.seq = seq_add(model.next[c], SeqMod - Win);
        default: fabric_cell.seq = seq_add(model.next[c], SeqMod - 1 - rnd(Win - 1));
      endcase
      direct_q.push_back(fabric_cell);
    end
    if (rnd(999) < oow_pm) begin
      case (rnd(3))
        0: fabric_cell.seq = seq_add(model.next[c], Win + 2 * OutDepth);
        1: fabric_cell.seq = seq_add(model.next[c], SeqMod - Win - 1);
        default: fabric_cell.seq = seq_add(model.next[c], Win + 2 * OutDepth + rnd(SeqMod - 2 * Win - 4 * OutDepth));
      endcase
      direct_q.push_back(fabric_cell);
    end
  endfunction

  function automatic bit pick_cell(output fabric_cell_t fabric_cell);
    if (direct_q.size() > 0 && direct_q[0].due <= cycle) begin
      fabric_cell = direct_q.pop_front();
      return 1'b1;
    end
    for (int i = 0; i < NumPlanes; i++) begin
      int p;
      p = (plane_rr + i) % NumPlanes;
      if (plane_q[p].size() > 0 && plane_q[p][0].due <= cycle) begin
        fabric_cell = plane_q[p].pop_front();
        plane_rr = (p + 1) % NumPlanes;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit traffic_left();
    if (direct_q.size() > 0 || arr_valid) return 1'b1;
    for (int p = 0; p < NumPlanes; p++) if (plane_q[p].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  // MAIN CLOCKED PROCESS
  // Model state is updated with blocking assignments inside the clocked process.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      if (armed && (arr_ready || flush_ready || rpt_ready || out_valid || done_valid)) begin
        fail("a port is active during reset");
      end
    end else if (started) begin
      model.now = cycle;
      if (!init_done && (arr_ready || flush_ready || rpt_ready || out_valid || done_valid)) begin
        fail("a port is active before init has ended");
      end
      if (test_name == "flood" && rpt_valid && !rpt_ready) refused++;

      if (trace) begin
        if (arr_valid && arr_ready) $display("[%0d] take ctx %0d seq %0d handle %0d plane %0d", cycle, arr.ctx, arr.seq, arr.handle, arr.plane);
        if (out_valid && out_ready) $display("[%0d] item kind %0d ctx %0d handle %0d done %0d", cycle, out.kind, out.ctx, out.handle, done_valid);
        if (ev != '0) $display("[%0d] ev %b", cycle, ev);
        if (flush_valid && flush_ready) $display("[%0d] flush ctx %0d seq %0d", cycle, flush.ctx, flush.seq);
        if (rpt_valid && rpt_ready) $display("[%0d] report ctx %0d next_seq %0d", cycle, rpt.ctx, rpt.next_seq);
      end

      // CLASSIFY STAGE
      // A flush waits a cycle in its holding register before it takes the arrival slot.
      if (flush_pipe.size() > 0 && flush_pipe[0].t + 3 == cycle) begin
        op_t f;
        f = flush_pipe.pop_front();
        model.flush(f.ctx, f.seq);
      end
      // A report waits a cycle in its queue before it takes the arrival slot, or longer
      // while arrivals have their turns, so the model sees it no later than the design.
      if (rpt_pipe.size() > 0 && rpt_pipe[0].t + 3 == cycle) begin
        op_t r;
        r = rpt_pipe.pop_front();
        model.report(r.ctx, r.seq);
      end
      model.cycle(cycle, ev, rx_live, out_ready);

      // OUTPUT
      if (out_valid && out_ready) begin
        model.item(out, done_valid, done, cycle);
        if (out.kind != RsqGap) free_handles.push_back(int'(out.handle));
        if (out.kind == RsqRelease) begin
          if (rels == 0) first_rel = cycle;
          last_rel = cycle;
          rels++;
        end
        last_progress = cycle;
      end else if (done_valid) begin
        fail("done pulse with no item taken");
      end

      // INPUTS TAKEN
      if (arr_valid && arr_ready) begin
        if (waited_init < 0) waited_init = 0;
        model.accept(int'(arr.ctx), int'(arr.seq), int'(arr.handle), int'(arr.plane), arr.no_evidence,
                     arr.credit_cum, cycle);
        if (takes == 0) first_take = cycle;
        last_take = cycle;
        takes++;
        last_progress = cycle;
        if (arr_wait > arr_wait_max) arr_wait_max = arr_wait;
        if (cycle - arr_due > burst_latency_max) burst_latency_max = cycle - arr_due;
        arr_wait = 0;
      end else if (arr_valid && init_done) begin
        arr_wait++;
      end
      if (flush_valid && flush_ready) flush_pipe.push_back('{ctx: int'(flush.ctx), seq: int'(flush.seq), t: cycle});
      if (rpt_valid && rpt_ready) rpt_pipe.push_back('{ctx: int'(rpt.ctx), seq: int'(rpt.next_seq), t: cycle});

      // DRIVE ARRIVALS
      if (arr_valid && arr_ready) arr_valid <= 1'b0;
      if (!arr_valid || arr_ready) begin
        fabric_cell_t fabric_cell;
        if (generating) begin
          generate_traffic();
          stray_traffic();
        end
        if (pick_cell(fabric_cell)) begin
          int h;
          h = take_handle();
          if (h < 0) begin
            no_handle_losses++;
          end else begin
            arr.ctx <= CtxW'(fabric_cell.ctx);
            arr.seq <= SeqW'(fabric_cell.seq);
            arr.handle <= HandleW'(h);
            arr.plane <= PlaneW'(fabric_cell.plane);
            arr.no_evidence <= fabric_cell.no_evidence;
            arr.credit_cum <= fabric_cell.cum;
            arr_valid <= 1'b1;
            arr_due = fabric_cell.due;
          end
        end
      end else if (generating) begin
        generate_traffic();
      end

      // REPORT ENGINE
      // Full cells of MaxMsgs reports, one report a cycle and a check cycle before each cell.
      // A report is sent only while the room output is high, and reaches the report input
      // EngineDelay cycles later, as through the egress credit scheduler.
      if (engine_q.size() > 0) begin
        if (engine_check) begin
          engine_check = 1'b0;
        end else if (rpt_room) begin
          op_t r;
          r = engine_q.pop_front();
          r.t = cycle + EngineDelay;
          rpt_q.push_back(r);
          engine_sent++;
          if (engine_sent % MaxMsgs == 0) engine_check = 1'b1;
        end else begin
          room_low++;
        end
      end

      // DRIVE FLUSHES AND REPORTS
      if (flush_valid && flush_ready) flush_valid <= 1'b0;
      if ((!flush_valid || flush_ready) && flush_q.size() > 0 && flush_q[0].t <= cycle) begin
        op_t f;
        f = flush_q.pop_front();
        flush.ctx <= CtxW'(f.ctx);
        flush.seq <= SeqW'(f.seq);
        flush_valid <= 1'b1;
      end
      if (rpt_valid && rpt_ready) rpt_valid <= 1'b0;
      if ((!rpt_valid || rpt_ready) && rpt_q.size() > 0 && rpt_q[0].t <= cycle) begin
        op_t r;
        r = rpt_q.pop_front();
        rpt.ctx <= CtxW'(r.ctx);
        rpt.next_seq <= SeqW'(r.seq);
        rpt_valid <= 1'b1;
      end

      // OUTPUT READY
      if (ready_bursts) begin
        if (rnd(15) == 0) out_ready <= ~out_ready;
      end else begin
        out_ready <= rnd(99) < pct_ready;
      end

      if (progress_every > 0 && cycle % progress_every == 0) begin
        $display("[%0d] taken %0d released %0d skipped %0d held %0d", cycle, model.accepted,
                 model.released, model.skipped, model.by_handle.size());
      end

      // WATCHDOG
      if (model.by_handle.size() > 0 && cycle - last_progress > 3 * model.timeout + 4 * Win) begin
        fail("watchdog: cells held with no progress");
      end
    end
    if (cycle > max_cycles) fail("watchdog: cycle limit");
  end
  /* verilator lint_on BLKSEQ */

  always @(posedge clk) begin
    if (trace && started) $display("[%0d] rst_n %0d init_done %0d arr_valid %0d arr_ready %0d", cycle, rst_n, init_done, arr_valid, arr_ready);
  end

  // The first arrival after init must be taken in the first cycle that init has ended.
  always @(posedge clk) begin
    if (rst_n && started && init_done && waited_init == -1 && arr_valid && !arr_ready) begin
      fail("arrival not taken in the first cycle after init");
    end
  end

  // HANDSHAKE ASSERTIONS
  ap_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) out_valid && !out_ready |=> out_valid && $stable(out))
  else $error("output item changed or withdrawn before it was taken");

  ap_arr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) arr_valid && !arr_ready |=> arr_valid && $stable(arr))
  else $error("arrival changed before it was taken");

  ap_flush_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) flush_valid && !flush_ready |=> flush_valid && $stable(flush))
  else $error("flush changed before it was taken");

  ap_rpt_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) rpt_valid && !rpt_ready |=> rpt_valid && $stable(rpt))
  else $error("report changed before it was taken");

  ap_done_item :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    done_valid == (out_valid && out_ready && out.kind != RsqDrop))
  else $error("done pulse not in the cycle a release or gap item is taken");

  ap_done_match :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    done_valid |-> done.ctx == out.ctx && done.skipped == (out.kind == RsqGap))
  else $error("done pulse does not match its item");

  ap_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    !init_done |-> !arr_ready && !flush_ready && !rpt_ready && !out_valid && !done_valid)
  else $error("a port is active before init has ended");

  ap_init_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) init_done |=> init_done)
  else $error("init_done fell without a reset");

  ap_known :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    !$isunknown({arr_ready, flush_ready, rpt_ready, out_valid, done_valid, init_done, ev}))
  else $error("control output unknown");

  ap_out_known :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) out_valid |-> !$isunknown(out))
  else $error("output item unknown");

  // credit_cum is defined for released sequences only.
  logic done_defined;
  assign done_defined = !$isunknown({done.ctx, done.skipped})
                        && (done.skipped || !$isunknown(done.credit_cum));

  ap_done_known :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) done_valid |-> done_defined)
  else $error("done unknown");

  ap_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    out_valid |-> out.kind inside {RsqRelease, RsqDrop, RsqGap})
  else $error("output item of an unknown kind");

  ap_one_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    $onehot0({ev.duplicate, ev.late, ev.out_of_window, ev.stash_full}) && !ev.ahead_drop && !ev.unsynced)
  else $error("drop counters");

  // RESET AND INIT
  task automatic clear_traffic();
    for (int p = 0; p < NumPlanes; p++) begin
      plane_q[p].delete();
      plane_due[p] = 0;
    end
    direct_q.delete();
    flush_q.delete();
    rpt_q.delete();
    flush_pipe.delete();
    rpt_pipe.delete();
    for (int c = 0; c < NumContexts; c++) begin
      send_seq[c] = 0;
      send_cum[c] = 32'(rnd(65535));
      lost_any[c] = 1'b0;
      spray[c] = rnd(NumPlanes - 1);
    end
  endtask

  // The init walk writes one context a cycle.
  task automatic check_init(longint released_at);
    wait (init_done);
    @(negedge clk);
    $display("init walk took %0d cycles", cycle - released_at);
    if (cycle - released_at > NumContexts + 8) fail("init walk longer than one cycle per context");
  endtask

  // An arrival waits through the reset and the init walk.
  task automatic do_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (length) @(negedge clk);
    clear_traffic();
    handles_reset();
    model.reset(cycle, rx_live);
    arr_valid = 1'b1;
    arr.ctx = CtxW'(ctx_base);
    arr.seq = '0;
    arr.handle = HandleW'(take_handle());
    arr.plane = '0;
    arr.no_evidence = 1'b0;
    arr.credit_cum = 32'h1234_5678;
    send_seq[ctx_base] = 1;
    waited_init = -1;
    rst_n = 1'b1;
    in_reset = 1'b0;
    resets_done++;
    check_init(cycle);
    @(negedge clk);
    if (waited_init != 0) fail("arrival waiting through init not taken in the first cycle");
  endtask

  task automatic wait_idle(longint limit);
    longint t0;
    t0 = cycle;
    while (traffic_left() || flush_q.size() > 0 || rpt_q.size() > 0 || flush_valid || rpt_valid
           || model.by_handle.size() > 0) begin
      @(negedge clk);
      if (cycle - t0 > limit) fail("cells still held after the drain limit");
    end
    repeat (12) @(negedge clk);
  endtask

  task automatic run_random();
    int next_reset;
    next_reset = arrivals_target / (resets_planned + 1);
    generating = 1'b1;
    while (model.accepted < arrivals_target) begin
      @(negedge clk);
      if (resets_done < resets_planned && model.accepted >= next_reset) begin
        do_reset(1 + rnd(5));
        next_reset = model.accepted + arrivals_target / (resets_planned + 1);
      end
    end
    generating = 1'b0;
  endtask

  // DIRECTED SEQUENCES
  function automatic void put(int c, int s, int p, longint at, bit no_evidence = 1'b0);
    fabric_cell_t fabric_cell;
    fabric_cell.ctx = c;
    fabric_cell.seq = s & (SeqMod - 1);
    fabric_cell.cum = 32'h5000_0000 | 32'(c << 16) | 32'(fabric_cell.seq);
    fabric_cell.plane = p;
    fabric_cell.no_evidence = no_evidence;
    fabric_cell.due = at;
    direct_q.push_back(fabric_cell);
  endfunction

  // The plan's R1 case: m + 1 and m back to back, then an arrival that meets the
  // cascade at its head, swept over chain length, spacing and output stalls.
  task automatic test_r1();
    for (int k = 1; k <= 4; k++) begin
      for (int gap = 0; gap <= 6; gap++) begin
        for (int stall = 0; stall < 2; stall++) begin
          int c;
          int m;
          c = ctx_base + rnd(num_ctx - 1);
          m = model.next[c];
          pct_ready = stall ? 50 : 100;
          for (int i = k; i >= 1; i--) put(c, m + i, rnd(NumPlanes - 1), cycle);
          put(c, m, rnd(NumPlanes - 1), cycle);
          put(c, m + k + 1, rnd(NumPlanes - 1), cycle + 2 + k + gap);
          put(c, m + k + 2, rnd(NumPlanes - 1), cycle + 2 + k + gap);
          wait_idle(2000);
          if (model.next[c] != seq_add(m, k + 3)) begin
            fail($sformatf("R1 case k %0d gap %0d: next %0d, expected %0d", k, gap, model.next[c],
                           seq_add(m, k + 3)));
          end
        end
      end
    end
    pct_ready = 100;
    if (model.skipped != 0 || model.dropped != 0) fail("R1 sweep skipped or dropped a fabric_cell");
  endtask

  // A copy of a stored cell that arrives when next expected has reached it while its
  // context waits for the lookup lane: one of the two must be dropped as a duplicate.
  task automatic test_dup_next();
    for (int r = 0; r < 8; r++) begin
      int a;
      int b;
      int ma;
      int mb;
      int n;
      a = ctx_base + (2 * r) % num_ctx;
      b = ctx_base + (2 * r + 1) % num_ctx;
      ma = model.next[a];
      mb = model.next[b];
      n = CellHandles / 2;
      for (int i = n; i >= 1; i--) put(a, ma + i, i % (NumPlanes - 1), cycle);
      put(b, mb + 1, 0, cycle);
      put(a, ma, 0, cycle + n + 4);
      put(b, mb, 1, cycle + n + 5 + r);
      put(b, mb + 1, 2, cycle + n + 6 + r);
      wait_idle(3 * model.timeout + 4 * Win);
    end
    if (model.cause_count[CauseDuplicate] != 8) fail("copies at next expected not dropped as duplicates");
  endtask

  // Window edges on an idle context, where next expected is known exactly
  task automatic test_edges();
    int c;
    int m;
    c = ctx_base;
    m = model.next[c];
    put(c, m + Win - 1, 0, cycle);  // stored
    put(c, m + Win, 1, cycle);  // out of window
    put(c, m + SeqMod - Win - 1, 2, cycle);  // out of window
    put(c, m + SeqMod - Win, 3 % NumPlanes, cycle);  // late (C5)
    put(c, m + SeqMod - 1, 0, cycle);  // late
    put(c, m + Win - 1, 1, cycle);  // duplicate
    wait_idle(3 * model.timeout + 4 * Win);
    if (model.cause_count[CauseOutOfWindow] != 2 || model.cause_count[CauseLate] != 2
        || model.cause_count[CauseDuplicate] != 1) begin
      fail("window edges not classified as expected");
    end
  endtask

  // Many gaps expiring together: every context loses its next cell and stores three
  // above it on planes that leave loss inference short of one plane.
  task automatic test_timeouts(int rounds);
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < num_ctx; i++) begin
        int c;
        int m;
        c = ctx_base + i;
        m = model.next[c];
        for (int j = 1; j <= 3; j++) put(c, m + j, j % (NumPlanes - 1), cycle);
      end
      wait_idle(3 * model.timeout + 4 * Win);
    end
    if (model.skip_kind_count[SkipTimeout] < rounds * num_ctx) fail("not every gap was skipped by its timer");
  endtask

  // Loss inference only: the timeout is out of reach, and a plane leaves the
  // receive-live mask half way.
  task automatic test_inference();
    generating = 1'b1;
    while (model.accepted < arrivals_target / 2) @(negedge clk);
    tx_mask[NumPlanes-1] = 1'b0;
    repeat (skew_max + jitter + 4) @(negedge clk);
    for (int i = 0; i < plane_q[NumPlanes-1].size(); i++) begin
      last_lost[plane_q[NumPlanes-1][i].ctx] = plane_q[NumPlanes-1][i].seq;
      lost_any[plane_q[NumPlanes-1][i].ctx] = 1'b1;
      lost_cells++;
    end
    plane_q[NumPlanes-1].delete();
    rx_live[NumPlanes-1] = 1'b0;
    inferred_before_drop = model.skip_kind_count[SkipInference];
    while (model.accepted < arrivals_target) @(negedge clk);
    // Lossless tail until every lost cell is passed, so each gap sees a later cell
    // on every live plane
    loss_pm = 0;
    dup_pct = 0;
    for (int i = 0; i < 100000; i++) begin
      bit open;
      open = 1'b0;
      for (int c = 0; c < NumContexts; c++) begin
        if (lost_any[c] && seq_dist(last_lost[c], model.next[c]) < Win) open = 1'b1;
      end
      if (!open) break;
      @(negedge clk);
    end
    generating = 1'b0;
  endtask

  // A cell handed back from plane L to plane M arrives last, behind later cells of its
  // context on every plane. The later cells on L carry no evidence, so the cell must not be
  // inferred lost, whatever order the others come in. In every other round the cells on L
  // carry evidence and the cell itself is lost, so inference must skip it.
  task automatic test_handback();
    int lost_rounds;
    lost_rounds = 0;
    for (int r = 0; r < 32; r++) begin
      int c;
      int m;
      int l;
      int mp;
      int order[$];
      bit lost;
      c = ctx_base + r % num_ctx;
      m = model.next[c];
      l = rnd(NumPlanes - 1);
      mp = (l + 1 + rnd(NumPlanes - 2)) % NumPlanes;
      lost = (r % 2 == 1);
      for (int k = 1; k <= NumPlanes + 1; k++) order.push_back(k);
      order.shuffle();
      // m + 1 to m + 7 on the planes other than L, m + 8 and m + 9 on L
      foreach (order[i]) begin
        int k;
        k = order[i];
        if (k < NumPlanes) put(c, m + k, (l + k) % NumPlanes, cycle + i, 1'b0);
        else put(c, m + k, l, cycle + i, !lost);
      end
      if (!lost) put(c, m, mp, cycle + NumPlanes + 1 + 20 + rnd(40), 1'b0);
      else lost_rounds++;
      wait_idle(2000);
      if (model.next[c] != seq_add(m, NumPlanes + 2)) begin
        fail($sformatf("handed-back case round %0d: next %0d, expected %0d", r, model.next[c],
                       seq_add(m, NumPlanes + 2)));
      end
    end
    if (model.skipped != lost_rounds || model.skip_kind_count[SkipInference] != lost_rounds
        || model.dropped != 0) begin
      fail($sformatf("handed-back case: %0d skipped, %0d by inference, %0d dropped, %0d cells lost",
                     model.skipped, model.skip_kind_count[SkipInference], model.dropped, lost_rounds));
    end
  endtask

  // Flushes: in the middle of a release cascade, during a timeout skip, to a target
  // out of range, and to a target behind stored cells.
  task automatic test_flush();
    for (int r = 0; r < 40; r++) begin
      int c;
      int m;
      int k;
      c = ctx_base + rnd(num_ctx - 1);
      m = model.next[c];
      k = 2 + rnd(12);
      for (int i = k; i >= 1; i--) if (rnd(3) != 0) put(c, m + i, rnd(NumPlanes - 1), cycle);
      pct_ready = rnd(1) ? 100 : 40;
      case (r % 4)
        0: begin
          put(c, m, 0, cycle + k + 2);
          flush_q.push_back('{ctx: c, seq: seq_add(m, k + 1 + rnd(20)), t: cycle + k + 4 + rnd(4)});
        end
        1: flush_q.push_back('{ctx: c, seq: seq_add(m, 1 + rnd(k)), t: cycle + k + rnd(8)});
        2: flush_q.push_back('{ctx: c, seq: seq_add(m, Win + 1 + rnd(100)), t: cycle + k});
        default: begin
          flush_q.push_back('{ctx: c, seq: m, t: cycle + k});
          flush_q.push_back('{ctx: c, seq: seq_add(m, Win), t: cycle + k + 1});
        end
      endcase
      wait_idle(3 * model.timeout + 4 * Win);
    end
    pct_ready = 100;
    if (model.skip_kind_count[SkipFlush] == 0) fail("no sequence skipped by a flush");
  endtask

  // A flow's last cells lost: its report's next send sequence forms the gap.
  task automatic test_report();
    for (int r = 0; r < 16; r++) begin
      int c;
      int m;
      int n;
      c = ctx_base + rnd(num_ctx - 1);
      m = model.next[c];
      n = 1 + rnd(4);
      put(c, m, rnd(NumPlanes - 1), cycle);
      rpt_q.push_back('{ctx: c, seq: seq_add(m, 1 + n), t: cycle + 4 + rnd(6)});
      if (r % 4 == 3) rpt_q.push_back('{ctx: c, seq: seq_add(m, 1 + Win + 1), t: cycle + 12});
      wait_idle(3 * model.timeout + 4 * Win);
      for (int i = 0; i < 3 * model.timeout && model.next[c] != seq_add(m, 1 + n); i++) @(negedge clk);
      if (model.next[c] != seq_add(m, 1 + n)) begin
        fail($sformatf("ctx %0d: lost tail not skipped, next %0d expected %0d", c, model.next[c],
                       seq_add(m, 1 + n)));
      end
    end
  endtask

  // Reports on consecutive cycles beside arrivals and a blocked output: every report is
  // taken at once and every lost tail is skipped.
  task automatic test_report_burst();
    for (int r = 0; r < 12; r++) begin
      int m[NumContexts];
      int n[NumContexts];
      for (int k = 0; k < num_ctx; k++) begin
        int c;
        c = ctx_base + k;
        m[k] = model.next[c];
        n[k] = 1 + rnd(4);
        put(c, m[k], rnd(NumPlanes - 1), cycle + rnd(8));
      end
      for (int k = 0; k < MaxMsgs; k++) begin
        int j;
        j = k % num_ctx;
        rpt_q.push_back('{ctx: ctx_base + j, seq: seq_add(m[j], 1 + n[j]), t: cycle + 2});
      end
      wait_idle(3 * model.timeout + 4 * Win);
      for (int k = 0; k < num_ctx; k++) begin
        int c;
        c = ctx_base + k;
        for (int i = 0; i < 3 * model.timeout && model.next[c] != seq_add(m[k], 1 + n[k]); i++) begin
          @(negedge clk);
        end
        if (model.next[c] != seq_add(m[k], 1 + n[k])) begin
          fail($sformatf("ctx %0d: lost tail not skipped, next %0d expected %0d", c, model.next[c],
                         seq_add(m[k], 1 + n[k])));
        end
      end
    end
  endtask

  // One-step moves of a context with nothing stored: a flush across up to a whole window,
  // as pair resync moves a fresh context, or the gap timer after a report one window
  // ahead. Another context completes a cascade meanwhile, which must not wait behind it.
  localparam int MoveBound = 12;  // flush presented to its target taken
  localparam int CascadeCells = 8;
  localparam int CascadeBound = 2 * CascadeCells + 16;

  task automatic test_move(bit by_timer);
    for (int r = 0; r < 4; r++) begin
      int a;
      int b;
      int ma;
      int mb;
      int target;
      longint t0;
      longint t_first;
      longint t_move;
      longint t_b;
      longint t_cascade;
      t_move = 0;
      t_cascade = 0;
      a = ctx_base + (2 * r + 1) % num_ctx;
      b = ctx_base + (2 * r) % num_ctx;
      ma = model.next[a];
      mb = model.next[b];
      target = seq_add(ma, (by_timer || r < 2) ? Win : 1 + rnd(Win - 1));
      if (model.held_n[a] != 0 || model.held_n[b] != 0) fail("move test starts with cells stored");
      t0 = cycle;
      if (by_timer) begin
        rpt_q.push_back('{ctx: a, seq: target, t: cycle});
        while (cycle < t0 + model.timeout - 40) @(negedge clk);
      end
      for (int i = CascadeCells; i >= 1; i--) put(b, mb + i, i % (NumPlanes - 1), cycle);
      while (traffic_left()) @(negedge clk);
      repeat (4) @(negedge clk);
      if (!by_timer) begin
        t0 = cycle;
        flush_q.push_back('{ctx: a, seq: target, t: cycle});
        put(b, mb, 0, cycle);
        t_b = cycle;
      end

      // the move
      while (model.next[a] == ma && cycle < t0 + model.timeout + model.expiry_slack + 4 * Win) begin
        @(negedge clk);
      end
      t_first = cycle;
      if (model.next[a] == target) t_move = cycle;
      if (by_timer) begin
        put(b, mb, 0, cycle);
        t_b = cycle;
      end
      while ((model.next[a] != target || model.next[b] != seq_add(mb, CascadeCells + 1))
             && cycle < t_first + 2 * Win) begin
        @(negedge clk);
        if (model.next[a] == target && t_move == 0) t_move = cycle;
        if (model.next[b] == seq_add(mb, CascadeCells + 1) && t_cascade == 0) t_cascade = cycle;
      end
      $display("move %0d of ctx %0d by %s across %0d: first gap %0d cycles after the start, target after %0d more; cascade of ctx %0d took %0d cycles",
               r, a, by_timer ? "timer" : "flush", seq_dist(target, ma), t_first - t0, t_move - t_first,
               b, t_cascade - t_b);
      if (model.next[a] != target) begin
        fail($sformatf("ctx %0d: move to %0d stopped at %0d", a, target, model.next[a]));
      end
      if (!by_timer && t_move - t0 > MoveBound) begin
        fail($sformatf("ctx %0d: flush across %0d took %0d cycles, bound %0d", a, seq_dist(target, ma),
                       t_move - t0, MoveBound));
      end
      if (by_timer && t_move - t_first > 4) begin
        fail($sformatf("ctx %0d: timeout skip across %0d took %0d cycles after its first gap item, bound 4",
                       a, seq_dist(target, ma), t_move - t_first));
      end
      if (t_cascade == 0 || t_cascade - t_b > CascadeBound) begin
        fail($sformatf("ctx %0d: cascade of %0d cells took %0d cycles beside the move of ctx %0d, bound %0d",
                       b, CascadeCells + 1, (t_cascade == 0 ? cycle : t_cascade) - t_b, a, CascadeBound));
      end
      wait_idle(3 * model.timeout + 4 * Win);
    end
    if (model.dropped != 0) fail("a cell was dropped in the move test");
  endtask

  // Throughput: in-order cells, swapped pairs, and a long cascade
  task automatic measure(string what, longint n, longint t0, longint t1, real target);
    real rate;
    rate = real'(n) / real'(t1 - t0 + 1);
    $display("throughput %s: %0d in %0d cycles, %0.3f per cycle", what, n, t1 - t0 + 1, rate);
    if (rate < target) fail($sformatf("%s below %0.2f per cycle", what, target));
  endtask

  task automatic test_tput();
    int c;
    int m;
    int n;
    pct_ready = 100;
    n = 2000;
    c = ctx_base;
    for (int i = 0; i < n; i++) begin
      int cc;
      cc = ctx_base + (i % num_ctx);
      put(cc, model.next[cc] + i / num_ctx, i % NumPlanes, 0);
    end
    takes = 0;
    rels = 0;
    wait_idle(4 * n);
    measure("in order, arrivals", takes, first_take, last_take, 0.99);
    measure("in order, releases", rels, first_rel, last_rel, 0.99);

    m = model.next[c];
    for (int i = 0; i < n; i += 2) begin
      put(c, m + i + 1, 0, 0);
      put(c, m + i, 1, 0);
    end
    takes = 0;
    rels = 0;
    wait_idle(4 * n);
    measure("swapped pairs, arrivals", takes, first_take, last_take, 0.99);
    measure("swapped pairs, releases", rels, first_rel, last_rel, 0.99);

    n = CellHandles - 4 < 512 ? CellHandles - 4 : 512;
    m = model.next[c];
    // Three planes only, so loss inference cannot skip the head
    for (int i = n - 1; i >= 1; i--) put(c, m + i, i % (NumPlanes - 1), 0);
    while (traffic_left()) @(negedge clk);
    repeat (4) @(negedge clk);
    put(c, m, 0, 0);
    rels = 0;
    wait_idle(4 * n);
    measure("cascade, releases", rels, first_rel, last_rel, 0.95);
  endtask

  // Stash overflow: contexts whose next cell is missing each store one cell in set 0
  // of bank 0 until every way and the stash are full.
  task automatic test_stash();
    int placed;
    model.exact_stash = 1'b1;
    placed = 0;
    // The context whose set of sequence 0 is r stores sequence 2r in set 0 of bank 0, so
    // the skips that later clear the contexts stay short.
    for (int r = 1; r < Sets && 2 * r < Win && placed < Ways + StashEntries + 8; r++) begin
      int c;
      c = -1;
      for (int k = 0; k < NumContexts && c < 0; k++) begin
        if (set_of(k, 0) == r && model.next[k] == 0) c = k;
      end
      if (c < 0 || set_of(c, 2 * r) != 0) continue;
      put(c, 2 * r, 0, cycle);
      placed++;
    end
    while (traffic_left()) @(negedge clk);
    repeat (8) @(negedge clk);
    model.exact_stash = 1'b0;
    $display("stash test: %0d cells aimed at one set, %0d dropped as stash full", placed,
             model.cause_count[CauseStashFull]);
    if (placed < Ways + StashEntries + 1) fail("not enough contexts to fill the stash");
    if (model.cause_count[CauseStashFull] != placed - Ways - StashEntries) fail("stash overflow count");
    wait_idle(3 * model.timeout + 4 * Win);
  endtask

  // Store bound: one context per way, each missing its next cell and holding every
  // number up to the stated reach, all windows at the same sequence numbers. This is
  // the pattern of four sources at skew after a common start, taken to the limit.
  task automatic test_skew_fill();
    int reach;
    int contexts[Ways];
    int first[Ways];
    reach = 2 * Sets - 4;
    model.exact_stash = 1'b1;
    for (int w = 0; w < Ways; w++) begin
      contexts[w] = (w % NumAdapters) << ClassW | (w / NumAdapters);
      first[w] = model.next[contexts[w]];
    end
    for (int d = 1; d <= reach; d++) begin
      for (int w = 0; w < Ways; w++) put(contexts[w], first[w] + d, 0, cycle);
    end
    while (traffic_left()) @(negedge clk);
    repeat (8) @(negedge clk);
    $display("skew fill: %0d contexts hold %0d cells each, stash holds %0d, %0d dropped as stash full",
             Ways, reach, model.stash_count, model.cause_count[CauseStashFull]);
    for (int w = 0; w < Ways; w++) begin
      if (model.held_n[contexts[w]] != reach) fail($sformatf("context %0d holds %0d cells",
                                                             contexts[w], model.held_n[contexts[w]]));
    end
    if (model.stash_count != 0) fail("the stash is used within the bound");
    if (model.cause_count[CauseStashFull] != 0) fail("a cell within the bound was dropped as stash full");
    model.exact_stash = 1'b0;

    // Release
    for (int w = 0; w < Ways; w++) put(contexts[w], first[w], 0, cycle);
    wait_idle(4 * Ways * reach);
    for (int w = 0; w < Ways; w++) begin
      if (model.next[contexts[w]] != ((first[w] + reach + 1) & (SeqMod - 1))) begin
        fail($sformatf("context %0d ended at %0d", contexts[w], model.next[contexts[w]]));
      end
    end
  endtask

  // Arrivals at the rate of eight links, a burst of one cell from every link each cell time,
  // beside a flood of full report cells and the burst of due timers that their gaps start.
  // Every report names a context of its own with a lost tail, so a lost report leaves a
  // context short of its target.
  task automatic test_flood();
    int rpt_ctx[$];
    int rpt_target[$];
    int data_ctx;
    int bursts;
    longint t0;
    data_ctx = 64;
    bursts = (int'(model.timeout) + 4 * FloodCells * MaxMsgs + 400) / CellTime;
    t0 = cycle + 8;
    for (int b = 0; b < bursts; b++) begin
      for (int l = 0; l < LinkBurst; l++) begin
        int c;
        c = ctx_base + (b * LinkBurst + l) % data_ctx;
        put(c, send_seq[c], l % NumPlanes, t0 + longint'(b * CellTime));
        send_seq[c] = seq_add(send_seq[c], 1);
      end
    end
    for (int k = 0; k < FloodCells * MaxMsgs; k++) begin
      int c;
      c = ctx_base + NumContexts / 2 + k;
      rpt_ctx.push_back(c);
      rpt_target.push_back(seq_add(model.next[c], 2 + rnd(3)));
      engine_q.push_back('{ctx: c, seq: rpt_target[k], t: 0});
    end
    arr_wait_max = 0;
    burst_latency_max = 0;
    engine_check = 1'b1;
    engine_sent = 0;
    wait_idle(3 * model.timeout + 4 * Win);
    for (int k = 0; k < rpt_ctx.size(); k++) begin
      int c;
      c = rpt_ctx[k];
      for (int i = 0; i < 3 * model.timeout && model.next[c] != rpt_target[k]; i++) @(negedge clk);
      if (model.next[c] != rpt_target[k]) begin
        fail($sformatf("ctx %0d: report to %0d lost, next %0d", c, rpt_target[k], model.next[c]));
      end
    end
    $display("flood: %0d reports in %0d cells beside %0d link bursts, room low %0d cycles, %0d reports refused",
             engine_sent, FloodCells, bursts, room_low, refused);
    $display("flood: longest wait of an arrival %0d cycles (bound %0d), last of a link burst taken %0d cycles after it was ready (bound %0d)",
             arr_wait_max, WaitBound, burst_latency_max, BurstBound);
    if (refused != 0) fail("a report sent while the room output was high was not taken at once");
    if (arr_wait_max > WaitBound) fail("an arrival waited longer than its bound");
    if (burst_latency_max > BurstBound) fail("a link burst was taken later than its bound");
    if (model.skip_kind_count[SkipTimeout] < rpt_ctx.size()) fail("not every report gap was skipped by its timer");
  endtask

  // A cascade of stored cells runs beside link bursts at the rate of eight links. Each burst
  // must be taken within the select's bound, so the cascade's items may not take the output
  // space that arrivals need. The stored cells avoid plane 0, which carries the missing one,
  // so the gap is not inferred lost.
  task automatic test_cascade();
    localparam int Run = 48;
    int lone;
    int first;
    int data_ctx;
    int bursts;
    longint t0;
    longint t_start;
    lone = ctx_base;
    data_ctx = 64;
    bursts = 8;
    first = send_seq[lone];
    t0 = cycle + 8;
    for (int i = 1; i < Run; i++) put(lone, first + i, 1 + i % (NumPlanes - 1), t0 + longint'(i));
    t_start = t0 + longint'(Run + 8);
    put(lone, first, 0, t_start);
    send_seq[lone] = seq_add(first, Run);
    for (int b = 0; b < bursts; b++) begin
      for (int l = 0; l < LinkBurst; l++) begin
        int c;
        c = ctx_base + 1 + (b * LinkBurst + l) % data_ctx;
        put(c, send_seq[c], l, t_start + 2 + longint'(b * CellTime));
        send_seq[c] = seq_add(send_seq[c], 1);
      end
    end
    arr_wait_max = 0;
    burst_latency_max = 0;
    wait_idle(4 * Win + 400);
    if (model.next[lone] != seq_add(first, Run)) fail("the cascade did not reach its end");
    $display("cascade: %0d stored cells released beside %0d link bursts", Run, bursts);
    $display("cascade: longest wait of an arrival %0d cycles (bound %0d), last of a link burst taken %0d cycles after it was ready (bound %0d)",
             arr_wait_max, WaitBound, burst_latency_max, BurstBound);
    if (arr_wait_max > WaitBound) fail("an arrival waited longer than its bound");
    if (burst_latency_max > BurstBound) fail("a link burst was taken later than its bound");
  endtask

  // SETUP
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("progress=%d", progress_every)) progress_every = 0;
    trace = $test$plusargs("trace");
    model = new();
    model.verbose = trace;
    if (!$value$plusargs("due_bound=%d", model.due_bound)) model.due_bound = 64;
    cfg = '0;
    cfg.gap_timeout = 16'd400;
    rx_live = '1;
    tx_mask = '1;
    started = 1'b0;
    armed = 1'b0;
    out_ready = 1'b1;
    arr_valid = 1'b0;
    arr = '0;
    flush_valid = 1'b0;
    flush = '0;
    rpt_valid = 1'b0;
    rpt = '0;
    cycle = 0;
    last_progress = 0;
    generating = 1'b0;
    in_reset = 1'b1;
    waited_init = 0;
    resets_done = 0;
    no_handle_losses = 0;
    lost_cells = 0;
    straddle_lost = 0;
    wrap_sent = 1'b0;
    takes = 0;
    rels = 0;
    plane_rr = 0;
    engine_check = 1'b0;
    engine_sent = 0;
    room_low = 0;
    refused = 0;
    arr_wait = 0;
    arr_wait_max = 0;
    arr_due = 0;
    burst_latency_max = 0;

    num_ctx = NumContexts;
    ctx_base = 0;
    pct_send = 60;
    loss_pm = 20;
    dup_pct = 3;
    stray_pm = 10;
    oow_pm = 5;
    skew_max = 40;
    jitter = 3;
    send_window = NumContexts <= 8 ? 12 : 48;
    pct_ready = 70;
    ready_bursts = 1'b0;
    arrivals_target = 20000;
    resets_planned = 0;
    max_cycles = 400000;

    case (test_name)
      "random": ;
      "bursts": begin
        ready_bursts = 1'b1;
        pct_send = 90;
      end
      "wrap": begin
        // One context with a wider send window, so its sequence wraps in about 17,000
        // arrivals, with a gap of one number each side of the wrap.
        num_ctx = 1;
        send_window = 32;
        skew_max = 10;
        pct_send = 95;
        loss_pm = 5;
        arrivals_target = SeqMod + 2000;
        max_cycles = 100000;
      end
      "dup": begin
        dup_pct = 25;
        stray_pm = 60;
        oow_pm = 20;
        loss_pm = 5;
      end
      "reset": begin
        resets_planned = 4;
        arrivals_target = 16000;
      end
      "handback": begin
        cfg.gap_timeout = 16'd60000;
        pct_send = 0;
        pct_ready = 100;
      end
      "inference": begin
        cfg.gap_timeout = 16'd60000;
        num_ctx = 4;
        send_window = 16;
        loss_pm = 30;
        dup_pct = 0;
        stray_pm = 0;
        oow_pm = 0;
        arrivals_target = 12000;
      end
      "planes": begin
        num_ctx = NumContexts < 64 ? NumContexts : 64;
        skew_max = 400;
        jitter = 8;
        cfg.gap_timeout = 16'd2300;
        send_window = 256;
        pct_send = 80;
        arrivals_target = 30000;
      end
      "timeouts", "timeouts_default": begin
        num_ctx = NumContexts < 512 ? NumContexts : 512;
        if (test_name == "timeouts_default") cfg.gap_timeout = 16'd2300;
      end
      "r1", "dup_next", "edges", "flush", "report", "tput", "stash", "report_burst", "move_flush",
          "move_timer", "skew_fill", "flood", "cascade": begin
        pct_send = 0;
        pct_ready = 100;
        // The long cascade of the throughput test is stored within one timeout.
        if (test_name == "tput") cfg.gap_timeout = 16'd2300;
        if (test_name == "report_burst") pct_ready = 40;
        // The fill takes longer than the default timeout, and no gap may be skipped in it.
        if (test_name == "skew_fill") cfg.gap_timeout = 16'd60000;
      end
      default: fail({"unknown test ", test_name});
    endcase
    model.timeout = longint'(cfg.gap_timeout);
    // One long skip cascade and every other context's window can be ahead in the lane.
    model.starve_bound = 64 + num_ctx * (send_window + 16) + 2 * Win;
    // Due timers leave the queue one every other cycle, so a turn waits for those ahead of it.
    model.expiry_slack = 16 + 2 * (test_name inside {"timeouts", "timeouts_default"} || num_ctx < 64 ? num_ctx : 64);
    for (int p = 0; p < NumPlanes; p++) skew[p] = rnd(skew_max);
    $display("tb_reseq: test %s seed %0d, %0d contexts, %0d planes, gap timeout %0d", test_name,
             seed, num_ctx, NumPlanes, cfg.gap_timeout);

    clear_traffic();
    handles_reset();
    // The flops take the reset at the first edge, and the checks start after it.
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    armed = 1'b1;
    @(negedge clk);
    model.reset(cycle, rx_live);

    // The first arrival waits through the init walk.
    rst_n = 1'b1;
    in_reset = 1'b0;
    started = 1'b1;
    put(ctx_base, 0, 0, 0);
    send_seq[ctx_base] = 1;
    waited_init = -1;
    check_init(cycle);
    @(negedge clk);
    if (waited_init != 0) fail("arrival waiting through init not taken in the first cycle");
    wait_idle(1000);

    case (test_name)
      "r1": test_r1();
      "dup_next": test_dup_next();
      "edges": test_edges();
      "timeouts", "timeouts_default": test_timeouts(3);
      "inference": test_inference();
      "handback": test_handback();
      "flush": test_flush();
      "report": test_report();
      "report_burst": test_report_burst();
      "tput": test_tput();
      "move_flush": test_move(1'b0);
      "move_timer": test_move(1'b1);
      "stash": test_stash();
      "skew_fill": test_skew_fill();
      "flood": test_flood();
      "cascade": test_cascade();
      default: run_random();
    endcase

    // DRAIN
    generating = 1'b0;
    ready_bursts = 1'b0;
    pct_ready = 100;
    wait_idle(2 * model.timeout + model.expiry_slack + 4 * Win);
    begin
      int still;
      still = 0;
      for (int i = 0; i < 3 * model.timeout + 8 * Win && still < 2 * model.timeout; i++) begin
        @(negedge clk);
        still = out_valid ? 0 : still + 1;
      end
      if (out_valid) fail("output items still coming after the drain");
    end
    model.final_check();

    model.report_counts();
    $display("cells lost on planes %0d, for want of a handle %0d, resets %0d", lost_cells,
             no_handle_losses, resets_done);
    if (model.errors != 0) fail("model reported errors");
    if (test_name inside {"random", "bursts", "dup", "planes", "wrap"}) begin
      if (model.cause_count[CauseLate] == 0 || model.cause_count[CauseOutOfWindow] == 0
          || model.cause_count[CauseDuplicate] == 0 || model.skipped == 0) begin
        fail("a drop cause or skips never exercised");
      end
    end
    if (test_name == "wrap" && (model.wraps < 1 || straddle_lost != 2)) begin
      fail("sequence wrap or the gap straddling it not exercised");
    end
    // A gap whose later cells all arrived before next expected reached it still needs
    // its timer, so timeouts are not ruled out here.
    if (test_name == "inference" && model.skip_kind_count[SkipInference] == inferred_before_drop) begin
      fail("no skip by loss inference after a plane left the receive-live mask");
    end
    if (resets_done != resets_planned) fail("resets not all done");
    $display("TEST PASSED");
    $finish;
  end

endmodule
