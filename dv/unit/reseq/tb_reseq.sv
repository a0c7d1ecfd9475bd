module tb_reseq;
  import chb_pkg::*;

  localparam int unsigned SeqMod = 1 << SeqW;
  localparam int unsigned Win = SeqWindow;
  localparam longint Latency = 2;
  localparam longint MaxCycles = 400000;
  localparam longint IdleLimit = 5000;

  typedef enum int {
    KindRelease,
    KindLate,
    KindAhead,
    KindOutside
  } class_e;

  typedef struct {
    rsq_kind_e kind;
    logic [CtxW-1:0] ctx;
    logic [HandleW-1:0] handle;
    longint accepted;
  } exp_out_t;

  typedef struct {
    logic [CtxW-1:0] ctx;
    logic [31:0] credit_cum;
    longint accepted;
  } exp_done_t;

  typedef struct {
    class_e kind;
    longint due;
  } exp_ev_t;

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
  logic out_valid;
  logic out_ready;
  rsq_out_t out;
  logic done_valid;
  seq_done_t done;
  logic init_done;
  rsq_ev_t ev;

  chb_reseq dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cfg_i       (cfg),
    .rx_live_i   (rx_live),
    .arr_valid_i (arr_valid),
    .arr_ready_o (arr_ready),
    .arr_i       (arr),
    .out_valid_o (out_valid),
    .out_ready_i (out_ready),
    .out_o       (out),
    .done_valid_o(done_valid),
    .done_o      (done),
    .init_done_o (init_done),
    .ev_o        (ev)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // TEST SETTINGS
  string test_name;
  int seed;
  int arrivals_target;
  int pct_valid;
  int pct_same_ctx;
  int pct_ready;
  int pct_release;
  int pct_late;
  int pct_ahead;
  int num_ctx;
  int resets_planned;
  bit check_latency;
  bit stall_bursts;

  // REFERENCE MODEL
  int model_next[NumContexts];
  exp_out_t exp_out[$];
  exp_done_t exp_done[$];
  exp_ev_t exp_ev[$];
  longint cycle;
  longint last_progress;
  int accepted_total;
  int count_class[4];
  int seen_class[4];
  int same_ctx_pairs;
  int stall_cycles;
  int straddles;
  int wraps;
  int resets_done;
  int late_dup_one;
  logic [CtxW-1:0] last_ctx;
  bit last_ctx_valid;

  function automatic class_e classify(int next, int seq);
    int d;
    d = (seq - next + SeqMod) % SeqMod;
    if (d == 0) return KindRelease;
    if (d >= SeqMod - Win) return KindLate;
    if (d >= Win) return KindOutside;
    return KindAhead;
  endfunction

  // One generator for every process, so a seed gives the same run in each simulator
  logic [31:0] rng_state;

  function automatic logic [31:0] rand32();
    logic [31:0] x;
    x = rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    rng_state = x;
    return x;
  endfunction

  function automatic int rnd(int hi);
    return int'(rand32() % (hi + 1));
  endfunction

  function automatic int pick_range(int lo, int hi);
    return lo + rnd(hi - lo);
  endfunction

  // New arrival, aimed at one class from the model's view of its context
  task automatic make_arrival();
    int r;
    logic [CtxW-1:0] ctx;
    int seq;
    int next;
    if (last_ctx_valid && rnd(99) < pct_same_ctx) ctx = last_ctx;
    else ctx = CtxW'(rnd(num_ctx - 1));
    next = model_next[ctx];
    r = rnd(99);
    // Each drop class takes its edge values often, the rest of its range at random.
    if (r < pct_release) seq = next;
    else if (r < pct_release + pct_late) begin
      case (rnd(3))
        0: seq = next - 1;
        1: seq = next - Win;
        default: seq = next - pick_range(1, Win);
      endcase
    end else if (r < pct_release + pct_late + pct_ahead) begin
      case (rnd(3))
        0: seq = next + 1;
        1: seq = next + Win - 1;
        default: seq = next + pick_range(1, Win - 1);
      endcase
    end else begin
      case (rnd(3))
        0: seq = next + Win;
        1: seq = next + SeqMod - Win - 1;
        default: seq = next + pick_range(Win, SeqMod - Win - 1);
      endcase
    end
    arr.ctx <= ctx;
    arr.seq <= SeqW'((seq + SeqMod) % SeqMod);
    arr.handle <= HandleW'(rand32());
    arr.plane <= PlaneW'(rand32());
    arr.credit_cum <= rand32();
    arr_valid <= 1'b1;
  endtask

  task automatic model_accept();
    logic [CtxW-1:0] ctx;
    int seq;
    class_e kind;
    exp_out_t item;
    ctx = arr.ctx;
    seq = int'(arr.seq);
    kind = classify(model_next[ctx], seq);
    if ((seq < Win && model_next[ctx] >= SeqMod - Win)
        || (model_next[ctx] < Win && seq >= SeqMod - Win)) begin
      straddles++;
    end
    if (kind == KindLate && seq == (model_next[ctx] + SeqMod - 1) % SeqMod) late_dup_one++;
    if (last_ctx_valid && arr.ctx == last_ctx) same_ctx_pairs++;
    last_ctx = arr.ctx;
    last_ctx_valid = 1'b1;
    item.kind = (kind == KindRelease) ? RsqRelease : RsqDrop;
    item.ctx = arr.ctx;
    item.handle = arr.handle;
    item.accepted = cycle;
    exp_out.push_back(item);
    if (kind == KindRelease) begin
      exp_done.push_back('{ctx: arr.ctx, credit_cum: arr.credit_cum, accepted: cycle});
      model_next[ctx] = (model_next[ctx] + 1) % SeqMod;
      if (model_next[ctx] == 0) wraps++;
    end else begin
      exp_ev.push_back('{kind: kind, due: cycle + Latency});
    end
    count_class[kind]++;
    accepted_total++;
  endtask

  task automatic model_reset();
    for (int c = 0; c < NumContexts; c++) model_next[c] = 0;
    exp_out.delete();
    exp_done.delete();
    exp_ev.delete();
    last_ctx_valid = 1'b0;
  endtask

  // CHECKS
  task automatic fail(string msg);
    $display("[%0d] ERROR: %s", cycle, msg);
    $fatal(1, "tb_reseq failed");
  endtask

  task automatic check_outputs();
    rsq_ev_t ev_expected;
    if (out_valid && out_ready) begin
      exp_out_t e;
      if (exp_out.size() == 0) fail("output with nothing expected");
      e = exp_out.pop_front();
      if (out.kind != e.kind || out.ctx != e.ctx || out.handle != e.handle) begin
        fail($sformatf("output kind %0d ctx %0d handle %0d, expected kind %0d ctx %0d handle %0d",
                       out.kind, out.ctx, out.handle, e.kind, e.ctx, e.handle));
      end
      if (cycle < e.accepted + Latency) fail("output earlier than the pipeline allows");
      if (check_latency && cycle != e.accepted + Latency) begin
        fail($sformatf("output latency %0d, expected %0d", cycle - e.accepted, Latency));
      end
      last_progress = cycle;
    end
    if (done_valid) begin
      exp_done_t d;
      if (exp_done.size() == 0) fail("release notice with no release expected");
      d = exp_done.pop_front();
      if (done.ctx != d.ctx || done.skipped || done.credit_cum != d.credit_cum) begin
        fail($sformatf("release notice ctx %0d cum %0h, expected ctx %0d cum %0h",
                       done.ctx, done.credit_cum, d.ctx, d.credit_cum));
      end
      if (cycle != d.accepted + Latency) fail("release notice latency");
    end
    ev_expected = '0;
    while (exp_ev.size() > 0 && exp_ev[0].due == cycle) begin
      exp_ev_t x;
      x = exp_ev.pop_front();
      case (x.kind)
        KindLate: ev_expected.late = 1'b1;
        KindAhead: ev_expected.ahead_drop = 1'b1;
        KindOutside: ev_expected.out_of_window = 1'b1;
        default: ;
      endcase
    end
    if (exp_ev.size() > 0 && exp_ev[0].due < cycle) fail("counter event missed");
    if (ev !== ev_expected) fail($sformatf("counter events %b, expected %b", ev, ev_expected));
    if (ev.late) seen_class[KindLate]++;
    if (ev.ahead_drop) seen_class[KindAhead]++;
    if (ev.out_of_window) seen_class[KindOutside]++;
  endtask

  // MAIN CLOCKED PROCESS
  bit generating;
  bit in_reset;
  int next_reset_at;
  bit init_seen;
  bit started;

  // Model state is updated with blocking assignments inside the clocked process.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!started) begin
      arr <= '0;
      arr_valid <= 1'b0;
    end else if (in_reset) begin
      if (arr_ready || out_valid || done_valid || ev != '0) fail("activity while in reset");
    end else begin
      if (!init_done && (arr_ready || out_valid || done_valid)) begin
        fail("activity before init is done");
      end
      if (init_done && !init_seen) begin
        init_seen = 1'b1;
        if (arr_valid && !arr_ready) fail("arrival not taken in the first cycle after init");
      end
      check_outputs();
      if (!out_ready && out_valid) stall_cycles++;

      // ARRIVAL HANDSHAKE
      if (arr_valid && arr_ready) begin
        model_accept();
        last_progress = cycle;
        arr_valid <= 1'b0;
        if (generating && rnd(99) < pct_valid) make_arrival();
      end else if (!arr_valid && generating && rnd(99) < pct_valid) begin
        make_arrival();
      end

      // OUTPUT READY
      if (stall_bursts && rnd(15) == 0) out_ready <= ~out_ready;
      else if (!stall_bursts) out_ready <= (rnd(99) < pct_ready);
    end
    if (cycle - last_progress > IdleLimit) fail("watchdog: no progress");
    if (cycle > MaxCycles) fail("watchdog: cycle limit");
  end
  /* verilator lint_on BLKSEQ */

  // RESET IN MID-TRAFFIC
  task automatic do_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    model_reset();
    init_seen = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    resets_done++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    rng_state = 32'(seed) * 32'h9E37_79B9 + 32'h1234_5679;
    cfg = '0;
    cfg.gap_timeout = 16'd2300;
    rx_live = '1;
    started = 1'b0;
    out_ready = 1'b1;
    cycle = 0;
    last_progress = 0;
    generating = 1'b0;
    in_reset = 1'b1;
    init_seen = 1'b0;
    model_reset();

    arrivals_target = 20000;
    pct_valid = 90;
    pct_same_ctx = 30;
    pct_ready = 80;
    pct_release = 70;
    pct_late = 10;
    pct_ahead = 10;
    num_ctx = NumContexts;
    resets_planned = 0;
    check_latency = 1'b0;
    stall_bursts = 1'b0;
    case (test_name)
      "basic": begin
        pct_release = 100;
        pct_ready = 100;
        pct_valid = 100;
        check_latency = 1'b1;
        arrivals_target = 5000;
      end
      "mixed": ;
      "b2b": begin
        pct_same_ctx = 90;
        pct_valid = 100;
        stall_bursts = 1'b1;
      end
      "wrap": begin
        num_ctx = 2;
        pct_release = 90;
        pct_late = 4;
        pct_ahead = 3;
        pct_valid = 100;
        pct_ready = 100;
        pct_same_ctx = 50;
        arrivals_target = 42000;
      end
      "reset": begin
        resets_planned = 4;
        arrivals_target = 24000;
      end
      default: fail({"unknown test ", test_name});
    endcase
    $display("tb_reseq: test %s seed %0d", test_name, seed);

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    // The first arrival waits through the init walk and must go in its first cycle.
    @(negedge clk);
    started = 1'b1;
    generating = 1'b1;

    next_reset_at = arrivals_target / (resets_planned + 1);
    while (accepted_total < arrivals_target) begin
      @(negedge clk);
      if (resets_done < resets_planned && accepted_total >= next_reset_at) begin
        do_reset(pick_range(1, 6));
        next_reset_at = accepted_total + arrivals_target / (resets_planned + 1);
      end
    end

    // DRAIN
    generating = 1'b0;
    stall_bursts = 1'b0;
    pct_ready = 100;
    wait (!arr_valid);
    repeat (20) @(negedge clk);
    if (exp_out.size() != 0 || exp_done.size() != 0 || exp_ev.size() != 0) begin
      fail($sformatf("left over: %0d outputs, %0d notices, %0d events", exp_out.size(),
                     exp_done.size(), exp_ev.size()));
    end

    // EXERCISE
    $display("accepted %0d: release %0d late %0d ahead %0d outside %0d", accepted_total,
             count_class[KindRelease], count_class[KindLate], count_class[KindAhead],
             count_class[KindOutside]);
    $display("same-context pairs %0d, stall cycles %0d, wraps %0d, straddles %0d, resets %0d",
             same_ctx_pairs, stall_cycles, wraps, straddles, resets_done);
    if (count_class[KindRelease] == 0) fail("no releases");
    if (test_name != "basic") begin
      if (count_class[KindLate] == 0 || count_class[KindAhead] == 0
          || count_class[KindOutside] == 0) begin
        fail("a drop class was never exercised");
      end
      if (late_dup_one == 0) fail("no copy of the cell just released");
    end
    if (test_name == "b2b" && (same_ctx_pairs < arrivals_target / 2 || stall_cycles == 0)) begin
      fail("back-to-back or stalls not exercised");
    end
    if (test_name == "wrap" && (wraps == 0 || straddles == 0)) fail("sequence wrap not exercised");
    if (resets_done != resets_planned) fail("resets not all done");
    if (test_name == "mixed" && stall_cycles == 0) fail("no output stalls");
    $display("TEST PASSED");
    $finish;
  end

endmodule
