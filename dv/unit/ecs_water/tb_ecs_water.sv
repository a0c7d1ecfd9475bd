// Egress credit scheduler below the low-buffer watermark, directed cases.
module tb_ecs_water;
  import chb_pkg::*;
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned Backlog = 1000000;  // bytes reported by every context
  localparam int unsigned ReleaseDelay = 24;
  localparam int unsigned GrantCap = 16;
  localparam int unsigned HoldCycles = 12;  // writer held off while a round is checked
  localparam int unsigned CatchDemand = 60;  // grants asked by each busy source
  localparam int unsigned CatchReports = 40;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  glb_cfg_t glb;
  ecs_cfg_t cfg;
  logic [GranuleW:0] free_granules;
  logic open_valid = 1'b0;
  open_upd_t open_upd = '0;
  logic done_valid = 1'b0;
  seq_done_t done = '0;
  logic report_valid = 1'b0;
  ctrl_msg_t report_msg = '0;
  logic pend_valid;
  logic [AdapterW-1:0] pend_src;
  logic pend_urgent;
  logic rd_valid = 1'b0;
  logic [AdapterW-1:0] rd_src = '0;
  logic msg_valid;
  logic msg_last;
  ctrl_msg_t msg;
  logic kept_valid;
  rsq_report_t kept;
  logic report_stale;
  logic report_bad;
  logic release_bad;
  logic focus_grant;
  logic [NumAdapters-1:0] src_busy;
  logic [NumPorts-1:0] pause = '0;
  logic issued_wr;
  logic [CtxW-1:0] issued_ctx;
  logic [chb_ecs_pkg::IssuedW-1:0] issued_count;
  logic [NumVoqs-1:0] issued_known;
  logic far_valid;
  logic [AdapterW-1:0] far_src;
  logic [NumPlanes-1:0] cell_valid = '0;
  logic [NumPlanes-1:0] cell_ready;
  logic [NumPlanes-1:0] cell_beyond = '0;
  logic [NumPlanes-1:0] check_valid = '0;
  rx_check_t [NumPlanes-1:0] check = '0;
  logic [NumPlanes-1:0] verdict_valid;
  rx_verdict_t verdict;
  logic [NumPlanes-1:0] writer_valid;
  logic [NumPlanes-1:0] writer_ready = '0;
  logic grant_drop;

  int errors = 0;
  longint cycle = 0;

  always #1 clk_i = ~clk_i;
  always @(posedge clk_i) cycle++;

  // WATCHDOG
  initial begin
    wait (cycle == 200000);
    $fatal(1, "watchdog: test hung");
  end

  chb_egress_credit u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .glb_i           (glb),
    .cfg_i           (cfg),
    .self_id_i       ('0),
    .grant_cap_i     (8'(GrantCap)),
    .pause_i         (pause),
    .free_granules_i (free_granules),
    .open_valid_i    (open_valid),
    .open_i          (open_upd),
    .done_valid_i    (done_valid),
    .done_i          (done),
    .kept_valid_o    (kept_valid),
    .kept_o          (kept),
    .report_valid_i  (report_valid),
    .report_msg_i    (report_msg),
    .gnt_pend_valid_o(pend_valid),
    .gnt_pend_src_o  (pend_src),
    .gnt_pend_urgent_o(pend_urgent),
    .gnt_rd_valid_i  (rd_valid),
    .gnt_rd_src_i    (rd_src),
    .gnt_msg_valid_o (msg_valid),
    .gnt_msg_last_o  (msg_last),
    .gnt_msg_o       (msg),
    .rsy_op_valid_i  (1'b0),
    .rsy_op_i        ('0),
    .rsy_rel_valid_i (1'b0),
    .rsy_rel_i       ('0),
    .report_stale_o  (report_stale),
    .report_bad_o    (report_bad),
    .release_bad_o   (release_bad),
    .focus_grant_o   (focus_grant),
    .src_busy_o      (src_busy),
    .issued_wr_o     (issued_wr),
    .issued_ctx_o    (issued_ctx),
    .issued_o        (issued_count),
    .issued_known_o  (issued_known),
    .far_valid_o     (far_valid),
    .far_src_o       (far_src)
  );

  chb_egress_check u_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .issued_wr_i   (issued_wr),
    .issued_ctx_i  (issued_ctx),
    .issued_i      (issued_count),
    .issued_known_i(issued_known),
    .check_valid_i (check_valid),
    .check_i       (check),
    .verdict_valid_o(verdict_valid),
    .verdict_o     (verdict),
    .cell_valid_i  (cell_valid),
    .cell_beyond_i (cell_beyond),
    .cell_ready_o  (cell_ready),
    .cell_valid_o  (writer_valid),
    .cell_ready_i  (writer_ready),
    .drop_o        (grant_drop)
  );

  // GRANTS SEEN AND RELEASES
  // Grant messages are read for every source flagged pending, and each grant comes back as
  // one cell of 2,048 bytes after a delay, which releases it.
  int unsigned issued[NumVoqs];
  int unsigned released[NumVoqs];
  longint last_release[NumVoqs];
  bit pending[NumAdapters];
  bit reading = 1'b0;
  int unsigned focus_count = 0;
  int unsigned rr = 0;

  always @(posedge clk_i) begin
    rd_valid <= 1'b0;
    done_valid <= 1'b0;
    if (!rst_ni) begin
      reading <= 1'b0;
      foreach (pending[s]) pending[s] = 1'b0;
    end else begin
      if (pend_valid) pending[pend_src] = 1'b1;
      if (msg_valid) begin
        if (msg.mtype == MsgGrant) begin
          grant_body_t body;
          int unsigned ctx;
          body = grant_body_t'(msg.body);
          ctx = int'(rd_src) * NumClasses + int'(msg.cls);
          if (int'(body.grant_cum) < issued[ctx]) begin
            $error("ctx %0d: grant count went back to %0d", ctx, body.grant_cum);
            errors++;
          end
          issued[ctx] = body.grant_cum;
        end
        if (msg_last) reading <= 1'b0;
      end
      if (!reading && !rd_valid) begin
        for (int s = 0; s < NumAdapters; s++) begin
          if (pending[s] && !rd_valid) begin
            pending[s] = 1'b0;
            rd_valid <= 1'b1;
            rd_src <= AdapterW'(s);
            reading <= 1'b1;
            break;
          end
        end
      end
      if (focus_grant) focus_count++;
      for (int k = 0; k < NumVoqs; k++) begin
        int unsigned c;
        c = (rr + k) % NumVoqs;
        if (released[c] < issued[c] && cycle - last_release[c] > ReleaseDelay) begin
          released[c]++;
          last_release[c] = cycle;
          done_valid <= 1'b1;
          done <= '{ctx: CtxW'(c), skipped: 1'b0, credit_cum: 32'(released[c] * GrantBytes)};
          rr = c + 1;
          break;
        end
      end
    end
  end

  // STIMULUS
  function automatic int unsigned ctx_of(input int unsigned src, input int unsigned cls);
    return src * NumClasses + cls;
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic report(input int unsigned ctx);
    report_body_t body;
    body = '0;
    body.backlog = 24'(Backlog);
    body.report_seq = 16'd1;
    @(negedge clk_i);
    report_msg = '0;
    report_msg.mtype = MsgReport;
    report_msg.sender = AdapterIdW'(ctx / NumClasses);
    report_msg.cls = ClassIdW'(ctx % NumClasses);
    report_msg.body = body;
    report_valid = 1'b1;
    @(negedge clk_i);
    report_valid = 1'b0;
  endtask

  // A report with every field given, for the catch-up cases
  task automatic report_full(input int unsigned ctx, input int unsigned seq,
                             input int unsigned grant_cum, input int unsigned credit_cum,
                             input int unsigned backlog);
    report_body_t body;
    body = '0;
    body.backlog = 24'(backlog);
    body.report_seq = 16'(seq);
    body.grant_cum = 16'(grant_cum);
    body.credit_cum = 32'(credit_cum);
    @(negedge clk_i);
    report_msg = '0;
    report_msg.mtype = MsgReport;
    report_msg.sender = AdapterIdW'(ctx / NumClasses);
    report_msg.cls = ClassIdW'(ctx % NumClasses);
    report_msg.body = body;
    report_valid = 1'b1;
    @(negedge clk_i);
    report_valid = 1'b0;
  endtask

  task automatic open_packet(input int unsigned ctx, input bit open, input int unsigned cum,
                             input int unsigned remaining);
    @(negedge clk_i);
    open_upd = '{ctx: CtxW'(ctx), open: open, credit_cum: 32'(cum), remaining: LenW'(remaining)};
    open_valid = 1'b1;
    @(negedge clk_i);
    open_valid = 1'b0;
  endtask

  // Grants that bring a packet's end plus one cell payload within the grant bytes
  function automatic int unsigned grants_for(input int unsigned cum, input int unsigned remaining);
    return (cum + remaining + PayloadBytes + GrantBytes - 1) / GrantBytes;
  endfunction

  task automatic expect_issued(input int unsigned ctx, input int unsigned grants, input string what);
    if (issued[ctx] != grants) begin
      $error("%s: ctx %0d has %0d grants, expected %0d", what, ctx, issued[ctx], grants);
      errors++;
    end
  endtask

  int unsigned ctx_a;
  int unsigned ctx_b;
  int unsigned ctx_c;
  int unsigned ctx_d;
  int unsigned grants_a;
  int unsigned earlier[NumVoqs];
  string test;
  int unsigned stale_seen = 0;
  int unsigned bad_seen = 0;
  int unsigned relbad_seen = 0;
  int unsigned kept_seen = 0;
  int unsigned far_seen = 0;
  int unsigned far_last = 0;
  int unsigned drop_seen = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      kept_seen += int'(kept_valid);
      stale_seen += int'(report_stale);
      bad_seen += int'(report_bad);
      relbad_seen += int'(release_bad);
      drop_seen += int'(grant_drop);
      if (far_valid) begin
        far_seen++;
        far_last = int'(far_src);
      end
    end
  end

  task automatic expect_counts(input int unsigned stale, input int unsigned bad, input string what);
    if (stale_seen != stale || bad_seen != bad) begin
      $error("%s: %0d stale and %0d bad reports counted, expected %0d and %0d", what, stale_seen,
             bad_seen, stale, bad);
      errors++;
    end
  endtask

  // Reservations of a source, read from the scheduler and compared with the model's
  // grants issued less grants released.
  task automatic expect_reserved(input int unsigned src, input int unsigned grants,
                                 input string what);
    if (int'(u_dut.u_reserve.src_out_q[src]) != grants) begin
      $error("%s: source %0d holds %0d grants, expected %0d", what, src, u_dut.u_reserve.src_out_q[src],
             grants);
      errors++;
    end
  endtask

  // A source applied grants this side never issued (a forged grant within the cap). Its
  // reports then count ahead, and the scheduler must move its grants issued up to them,
  // reserve the difference and keep working with that context.
  task automatic run_catch_up();
    int unsigned x;
    int unsigned src;
    int unsigned step;
    x = ctx_of(3, 1);
    src = 3;
    cfg.low_water = 16'd0;
    // Three grants asked for, issued and released
    report_full(x, 1, 0, 0, 3 * GrantBytes);
    wait_cycles(400);
    expect_issued(x, 3, "first demand");
    expect_reserved(src, 0, "first demand");
    expect_counts(0, 0, "first demand");

    // Ahead by the cap plus one: dropped, counted, nothing moves
    report_full(x, 2, 3 + GrantCap + 1, 3 * GrantBytes, 0);
    wait_cycles(20);
    expect_counts(0, 1, "ahead past the cap");
    expect_reserved(src, 0, "ahead past the cap");

    // Ahead within the cap, but bytes beyond its own count: dropped, counted
    report_full(x, 3, 8, 8 * GrantBytes + 1, 0);
    wait_cycles(20);
    expect_counts(0, 2, "bytes past the count");
    expect_reserved(src, 0, "bytes past the count");

    // Ahead within the cap, with an old report sequence: stale
    report_full(x, 1, 8, 3 * GrantBytes, 0);
    wait_cycles(20);
    expect_counts(1, 2, "stale");
    expect_reserved(src, 0, "stale");

    // Ahead by 5 within the cap: counted as bad, kept, and 5 grants reserved
    step = 5;
    report_full(x, 4, 3 + step, 3 * GrantBytes, 0);
    wait_cycles(20);
    expect_counts(1, 3, "caught up");
    expect_reserved(src, step, "caught up");
    expect_issued(x, 3, "no grant message for a catch-up");

    // The source sends cells with the credit it holds: each releases, none is bad.
    issued[x] = 3 + step;
    wait_cycles(30 * step + 100);
    expect_reserved(src, 0, "forged credit spent");
    if (relbad_seen != 0) begin
      $error("%0d cells counted beyond the grants after the catch-up", relbad_seen);
      errors++;
    end

    // The next reports count from the new grants issued and are kept, and demand is
    // granted on top of them.
    report_full(x, 5, 3 + step, (3 + step) * GrantBytes, 2 * GrantBytes);
    wait_cycles(400);
    expect_counts(1, 3, "after the catch-up");
    expect_issued(x, 3 + step + 2, "after the catch-up");
    wait_cycles(200);
    expect_reserved(src, 0, "after the catch-up");

    // A source with no grant reserved is busy for the silent source sweep exactly while a
    // packet of it is open.
    if (src_busy[src]) begin
      $error("source %0d busy with nothing reserved and no open packet", src);
      errors++;
    end
    open_packet(x, 1'b1, (3 + step + 2) * GrantBytes, 5000);
    wait_cycles(4);
    if (!src_busy[src] || src_busy != NumAdapters'(1 << src)) begin
      $error("open packet of source %0d: busy flags %b", src, src_busy);
      errors++;
    end
    open_packet(x, 1'b0, 0, 0);
    wait_cycles(4);
    if (src_busy != '0) begin
      $error("packet of source %0d closed: busy flags %b", src, src_busy);
      errors++;
    end
  endtask

  task automatic expect_kept(input int unsigned kept, input string what);
    if (kept_seen != kept) begin
      $error("%s: %0d reports passed on, expected %0d", what, kept_seen, kept);
      errors++;
    end
  endtask

  // adapter_count is lowered while a source above it still reports. Its reports are bad
  // whatever they count, change nothing and are not passed on, and it is not granted.
  task automatic run_past_count();
    int unsigned x;
    int unsigned y;
    int unsigned top;
    top = NumAdapters - 1;
    x = ctx_of(top, 1);
    y = ctx_of(top - 1, 1);
    cfg.low_water = 16'd0;

    // Two grants asked for by the top source and released
    report_full(x, 1, 0, 0, 2 * GrantBytes);
    wait_cycles(400);
    expect_issued(x, 2, "below the count");
    expect_counts(0, 0, "below the count");
    expect_kept(1, "below the count");
    expect_reserved(top, 0, "below the count");

    glb.adapter_count = 9'(top);
    wait_cycles(4);

    // Newer and consistent, with demand: bad, not kept, not granted
    report_full(x, 2, 2, 2 * GrantBytes, 4 * GrantBytes);
    wait_cycles(400);
    expect_counts(0, 1, "newer report past the count");
    expect_kept(1, "newer report past the count");
    expect_issued(x, 2, "newer report past the count");

    // Stale: still bad, not stale
    report_full(x, 1, 2, 2 * GrantBytes, 0);
    wait_cycles(20);
    expect_counts(0, 2, "stale report past the count");

    // Ahead within the cap: bad and not caught up
    report_full(x, 3, 5, 2 * GrantBytes, 0);
    wait_cycles(20);
    expect_counts(0, 3, "catch-up past the count");
    expect_reserved(top, 0, "catch-up past the count");
    expect_kept(1, "catch-up past the count");

    // A source below the count is kept and granted as before
    report_full(y, 1, 0, 0, GrantBytes);
    wait_cycles(400);
    expect_counts(0, 3, "source below the count");
    expect_kept(2, "source below the count");
    expect_issued(y, 1, "source below the count");
    expect_issued(x, 2, "source below the count");

    // Raised again, the top source's next report is kept and granted. The state was
    // left as it was, so the report sequence counts from the last kept report.
    glb.adapter_count = 9'(NumAdapters);
    wait_cycles(4);
    report_full(x, 2, 2, 2 * GrantBytes, GrantBytes);
    wait_cycles(400);
    expect_counts(0, 3, "count raised");
    expect_kept(3, "count raised");
    expect_issued(x, 3, "count raised");
    wait_cycles(200);
    expect_reserved(top, 0, "count raised");
    if (relbad_seen != 0) begin
      $error("%0d cells counted beyond the grants", relbad_seen);
      errors++;
    end
  endtask


  // A data cell on link l. Its header goes to the check first, as link receive sends it,
  // and the cell is then offered with the verdict until the check drops it or the writer,
  // ready half the time, takes it. Whether it passes is the model's: within the grants
  // issued to its context as counted from the grant messages and the catch-ups of the test.
  task automatic send_cell(input int unsigned l, input int unsigned ctx, input int unsigned cum,
                           input bit pass, input string what);
    int waited;
    bit taken;
    bit dropped;
    bit judged;
    @(negedge clk_i);
    check[l].tag = check[l].tag + 1'b1;
    check[l].ctx = CtxW'(ctx);
    check[l].credit_cum = 32'(cum);
    check_valid[l] = 1'b1;
    @(negedge clk_i);
    check_valid[l] = 1'b0;
    judged = 1'b0;
    waited = 0;
    while (!judged && waited < 12) begin
      @(posedge clk_i);
      judged = verdict_valid[l] && (verdict.tag == check[l].tag);
      if (judged) cell_beyond[l] = !verdict.ok;
      @(negedge clk_i);
      waited++;
    end
    if (!judged) begin
      $error("%s: no verdict for the header of ctx %0d within %0d cycles", what, ctx, waited);
      errors++;
    end
    cell_valid[l] = 1'b1;
    taken = 1'b0;
    dropped = 1'b0;
    waited = 0;
    while (!taken && !dropped && waited < 40) begin
      writer_ready[l] = $urandom_range(1);
      @(posedge clk_i);
      taken = writer_valid[l] && writer_ready[l];
      dropped = cell_ready[l] && !taken;
      @(negedge clk_i);
      waited++;
    end
    cell_valid[l] = 1'b0;
    cell_beyond[l] = 1'b0;
    writer_ready[l] = 1'b0;
    if (taken != pass || (!taken && !dropped)) begin
      $error("%s: cell of ctx %0d with credit_cum %0d %s, expected %s", what, ctx, cum,
             taken ? "passed" : dropped ? "dropped" : "left waiting", pass ? "pass" : "drop");
      errors++;
    end
  endtask

  task automatic expect_far(input int unsigned n, input int unsigned src, input string what);
    if (far_seen != n || (n != 0 && far_last != src)) begin
      $error("%s: %0d resync requests (last source %0d), expected %0d for source %0d", what,
             far_seen, far_last, n, src);
      errors++;
    end
  endtask

  // Several forged grants put a source further ahead than the cap. Each of its newer
  // reports is bad, moves nothing and asks for a pair resync of the source. Cells spent
  // from the forged credit are dropped on arrival and counted, cells within the grants
  // pass, and a catch-up within the cap on another context asks for no resync.
  task automatic run_forged_far();
    int unsigned x;
    int unsigned y;
    int unsigned z;
    x = ctx_of(2, 1);
    y = ctx_of(1, 0);
    z = ctx_of(3, 1);
    cfg.low_water = 16'd0;
    report_full(x, 1, 0, 0, 3 * GrantBytes);
    wait_cycles(400);
    expect_issued(x, 3, "first demand");
    expect_reserved(2, 0, "first demand");

    // Two forged grants, each within the cap, together past it
    report_full(x, 2, 3 + GrantCap + 3, 3 * GrantBytes, 0);
    wait_cycles(20);
    expect_counts(0, 1, "first report past the cap");
    expect_far(1, 2, "first report past the cap");
    expect_reserved(2, 0, "first report past the cap");
    report_full(x, 3, 3 + GrantCap + 9, 3 * GrantBytes, 0);
    wait_cycles(20);
    expect_counts(0, 2, "second report past the cap");
    expect_far(2, 2, "second report past the cap");
    report_full(x, 1, 3 + GrantCap + 9, 3 * GrantBytes, 0);
    wait_cycles(20);
    expect_counts(1, 2, "stale report");
    expect_far(2, 2, "stale report");
    expect_reserved(2, 0, "reports past the cap");
    expect_issued(x, 3, "reports past the cap");

    // Within the cap on another context: caught up, no resync
    report_full(y, 1, 4, 0, 0);
    wait_cycles(20);
    expect_counts(1, 3, "catch-up");
    expect_far(2, 2, "catch-up");
    expect_reserved(1, 4, "catch-up");

    // Cells on every link against the grants issued
    send_cell(0, x, 3 * GrantBytes, 1'b1, "last byte granted");
    send_cell(1, x, 3 * GrantBytes + 1, 1'b0, "one byte past");
    send_cell(2, x, (3 + GrantCap + 9) * GrantBytes, 1'b0, "forged credit");
    send_cell(3 % NumPlanes, y, 4 * GrantBytes, 1'b1, "caught-up credit");
    send_cell(0, z, 0, 1'b1, "context never granted, no credit spent");
    send_cell(1, z, 100, 1'b0, "context never granted");
    wait_cycles(4);
    if (drop_seen != 3) begin
      $error("%0d cells dropped, expected 3", drop_seen);
      errors++;
    end
    expect_reserved(2, 0, "after the cells");
  endtask

  // A report far ahead of the grants issued starts a class resync of its context, whose
  // adoption sets issued to the source's applied count at its serve. A grant issued after
  // the report could count beyond that and still be in flight at the serve, so from the
  // report on the context is granted nothing, while other contexts go on.
  task automatic run_far_hold();
    int unsigned x;
    int unsigned y;
    int unsigned ahead_count;
    int unsigned x_at_far;
    int unsigned y_at_far;
    x = ctx_of(2, 1);
    y = ctx_of(1, 0);
    cfg.low_water = 16'd0;
    report_full(x, 1, 0, 0, 200 * GrantBytes);
    report_full(y, 1, 0, 0, 200 * GrantBytes);
    wait_cycles(300);
    if (issued[x] == 0 || issued[y] == 0) begin
      $error("far_hold: no grants before the far report (%0d and %0d)", issued[x], issued[y]);
      errors++;
    end

    // The source applied forged grants further ahead than a catch-up reaches.
    ahead_count = issued[x] + GrantCap + 8;
    report_full(x, 2, ahead_count, issued[x] * GrantBytes, 100 * GrantBytes);
    wait_cycles(30);
    expect_far(1, 2, "far report");
    expect_counts(0, 1, "far report");
    x_at_far = issued[x];
    y_at_far = issued[y];
    wait_cycles(1500);
    $display("RESULT far_hold: ctx %0d granted %0d -> %0d (source at %0d), ctx %0d %0d -> %0d", x,
             x_at_far, issued[x], ahead_count, y, y_at_far, issued[y]);
    expect_issued(x, x_at_far, "after the far report");
    if (issued[x] >= ahead_count) begin
      $error("far_hold: grant %0d issued at or past the source's applied count %0d", issued[x],
             ahead_count);
      errors++;
    end
    if (issued[y] <= y_at_far) begin
      $error("far_hold: ctx %0d not granted after the far report of ctx %0d", y, x);
      errors++;
    end
  endtask

  // A forged grant within the cap is spent while every port is paused, so nothing leaves
  // the buffer. Its cells are dropped on arrival while the cells of another source's real
  // grants all pass. After the catch-up the forged grants are reserved and their cells
  // pass, and the other source's demand is granted exactly.
  task automatic run_forged_pause();
    int unsigned a;
    int unsigned b;
    int unsigned granted_before;
    a = ctx_of(1, 1);
    b = ctx_of(3, 0);
    cfg.low_water = 16'd0;
    report_full(a, 1, 0, 0, 4 * GrantBytes);
    report_full(b, 1, 0, 0, 2 * GrantBytes);
    wait_cycles(400);
    expect_issued(a, 4, "first demand");
    expect_issued(b, 2, "first demand");
    pause = '1;
    granted_before = issued[a];
    report_full(a, 2, 4, 4 * GrantBytes, 3 * GrantBytes);
    wait_cycles(20);
    for (int k = 0; k < 6; k++) begin
      send_cell(k % NumPlanes, b, 2 * GrantBytes + 1 + k * 300, 1'b0, "forged credit, paused");
      send_cell((k + 1) % NumPlanes, a, (k + 1) * 600, 1'b1, "real credit, paused");
    end
    wait_cycles(200);
    if (drop_seen != 6) begin
      $error("%0d forged cells dropped behind the pause, expected 6", drop_seen);
      errors++;
    end

    // The source reports the two forged grants: caught up and reserved
    report_full(b, 2, 4, 2 * GrantBytes, 0);
    wait_cycles(20);
    expect_counts(0, 1, "catch-up behind the pause");
    expect_far(0, 0, "catch-up behind the pause");
    expect_reserved(3, 2, "catch-up behind the pause");
    send_cell(2 % NumPlanes, b, 3 * GrantBytes, 1'b1, "caught-up credit");
    send_cell(3 % NumPlanes, b, 4 * GrantBytes, 1'b1, "caught-up credit");
    send_cell(0, b, 4 * GrantBytes + 1, 1'b0, "past the caught-up credit");
    pause = '0;
    wait_cycles(400);
    if (issued[a] != granted_before + 3) begin
      $error("ctx %0d: %0d grants after the pause, expected %0d", a, issued[a], granted_before + 3);
      errors++;
    end
    if (drop_seen != 7) begin
      $error("%0d cells dropped in all, expected 7", drop_seen);
      errors++;
    end
  endtask

  // Cells on every link at once, held back by the writer. The headers are checked first
  // while the cells fill, and each verdict must match the testbench's grant count. A cell
  // within the grants issued to its context must then wait as passed, a cell beyond them
  // must be dropped, and the passed cells are taken exactly once.
  task automatic offer_all(input int unsigned ctx[NumPlanes], input int unsigned cum[NumPlanes],
                           input bit pass[NumPlanes], input string what);
    bit taken[NumPlanes];
    bit dropped[NumPlanes];
    bit waiting[NumPlanes];
    bit judged[NumPlanes];
    int unsigned judged_count;
    int waited;
    @(negedge clk_i);
    for (int l = 0; l < NumPlanes; l++) begin
      check[l].tag = check[l].tag + 1'b1;
      check[l].ctx = CtxW'(ctx[l]);
      check[l].credit_cum = 32'(cum[l]);
      check_valid[l] = 1'b1;
      judged[l] = 1'b0;
    end
    @(negedge clk_i);
    check_valid = '0;
    judged_count = 0;
    waited = 0;
    while (judged_count < NumPlanes && waited < 4 * NumPlanes) begin
      @(posedge clk_i);
      for (int l = 0; l < NumPlanes; l++) begin
        if (verdict_valid[l] && (verdict.tag == check[l].tag) && !judged[l]) begin
          judged[l] = 1'b1;
          judged_count++;
          cell_beyond[l] = !verdict.ok;
          if (verdict.ok != pass[l]) begin
            $error("%s: link %0d header judged %s, expected %s", what, l,
                   verdict.ok ? "within" : "beyond", pass[l] ? "within" : "beyond");
            errors++;
          end
        end
      end
      @(negedge clk_i);
      waited++;
    end
    for (int l = 0; l < NumPlanes; l++) begin
      if (!judged[l]) begin
        $error("%s: no verdict for the header on link %0d", what, l);
        errors++;
      end
      cell_valid[l] = 1'b1;
      writer_ready[l] = 1'b0;
      taken[l] = 1'b0;
      dropped[l] = 1'b0;
    end
    waited = 0;
    do begin
      @(posedge clk_i);
      for (int l = 0; l < NumPlanes; l++) begin
        if (cell_valid[l]) begin
          taken[l] = writer_valid[l] && writer_ready[l];
          dropped[l] = cell_ready[l] && !taken[l];
          waiting[l] = writer_valid[l] && !writer_ready[l];
        end
      end
      @(negedge clk_i);
      waited++;
      for (int l = 0; l < NumPlanes; l++) begin
        if (taken[l] || dropped[l]) cell_valid[l] = 1'b0;
        // The writer stays away until every cell has been checked.
        if (waited > HoldCycles && cell_valid[l]) writer_ready[l] = $urandom_range(1);
        else writer_ready[l] = 1'b0;
      end
      if (waited == HoldCycles) begin
        for (int l = 0; l < NumPlanes; l++) begin
          if (waiting[l] != pass[l] || dropped[l] == pass[l]) begin
            $error("%s: link %0d %s after %0d cycles, expected %s", what, l,
                   waiting[l] ? "waiting as passed" : dropped[l] ? "dropped" : "unchecked",
                   HoldCycles, pass[l] ? "pass" : "drop");
            errors++;
          end
        end
      end
    end while (cell_valid != '0 && waited < HoldCycles + 60);
    for (int l = 0; l < NumPlanes; l++) begin
      if (cell_valid[l] || taken[l] != pass[l]) begin
        $error("%s: link %0d cell %s, expected %s", what, l,
               cell_valid[l] ? "left waiting" : taken[l] ? "taken" : "dropped",
               pass[l] ? "taken" : "dropped");
        errors++;
      end
      cell_valid[l] = 1'b0;
      cell_beyond[l] = 1'b0;
      writer_ready[l] = 1'b0;
    end
  endtask

  // Rounds of cells on every link, some all within the grants issued and some with one
  // cell past them.
  task automatic run_pass_all();
    int unsigned ctx[NumPlanes];
    int unsigned cum[NumPlanes];
    bit pass[NumPlanes];
    int unsigned granted;
    int unsigned drops;
    cfg.low_water = 16'd0;
    for (int l = 0; l < NumPlanes; l++) begin
      ctx[l] = ctx_of(l % NumAdapters, l % NumClasses);
      report_full(ctx[l], 1, 0, 0, 4 * GrantBytes);
    end
    wait_cycles(600);
    for (int l = 0; l < NumPlanes; l++) expect_issued(ctx[l], 4, "demand on every link");
    drops = 0;
    for (int r = 0; r < 24; r++) begin
      int unsigned odd;
      odd = (r % 3 == 2) ? $urandom_range(0, NumPlanes - 1) : NumPlanes;
      for (int l = 0; l < NumPlanes; l++) begin
        granted = issued[ctx[l]] * GrantBytes;
        if (l == odd) begin
          cum[l] = granted + 1 + $urandom_range(0, 3 * GrantBytes);
          pass[l] = 1'b0;
          drops++;
        end else begin
          cum[l] = $urandom_range(0, granted);
          pass[l] = 1'b1;
        end
      end
      offer_all(ctx, cum, pass, $sformatf("round %0d", r));
      wait_cycles($urandom_range(0, 4));
    end
    wait_cycles(4);
    if (drop_seen != drops) begin
      $error("%0d cells dropped, expected %0d", drop_seen, drops);
      errors++;
    end
  endtask

  // Catch-ups of one source land while the other sources are granted without a break. A
  // grant that meets a catch-up in the lane is asked again, so every context ends with
  // exactly the grants it asked for, every catch-up is counted and reserved, and every
  // reservation comes back.
  task automatic run_catch_issue();
    int unsigned z;
    int unsigned seq;
    int unsigned busy[3];
    z = ctx_of(3, 1);
    cfg.low_water = 16'd0;
    for (int s = 0; s < 3; s++) begin
      busy[s] = ctx_of(s, s % NumClasses);
      report_full(busy[s], 1, 0, 0, CatchDemand * GrantBytes);
    end
    seq = 1;
    wait_cycles(40);
    for (int k = 0; k < CatchReports; k++) begin
      while (issued[z] - released[z] >= 4) wait_cycles(1);
      wait_cycles($urandom_range(0, 30));
      seq++;
      report_full(z, seq, issued[z] + 1, issued[z] * GrantBytes, 0);
      // The source spends the caught-up grant only after its report has landed.
      wait_cycles(4);
      issued[z]++;
    end
    wait_cycles(CatchDemand * (ReleaseDelay + 2) + 400);
    expect_counts(0, CatchReports, "catch-ups beside grants");
    for (int s = 0; s < 3; s++) expect_issued(busy[s], CatchDemand, "grants beside catch-ups");
    for (int s = 0; s < NumAdapters; s++) expect_reserved(s, 0, "after the catch-ups");
    if (relbad_seen != 0 || far_seen != 0) begin
      $error("%0d releases beyond the grants and %0d resync requests", relbad_seen, far_seen);
      errors++;
    end
  endtask

  // A watermark above the whole buffer. With no packet open and no grant reserved the
  // watermark is left aside for one grant, so demand is granted one grant at a time, and an
  // open packet brings back the focus alone.
  int unsigned most_reserved = 0;
  bit watch_reserved = 1'b0;

  always @(posedge clk_i) begin
    if (watch_reserved && u_dut.u_reserve.total_out_q > most_reserved) begin
      most_reserved = u_dut.u_reserve.total_out_q;
    end
  end

  task automatic run_high_water();
    int unsigned start;
    int unsigned first_a;
    cfg.low_water = 16'hFFFF;
    report(ctx_a);
    report(ctx_c);
    watch_reserved = 1'b1;
    wait_cycles(3000);
    watch_reserved = 1'b0;
    if (issued[ctx_a] < 10 || issued[ctx_c] < 10) begin
      $error("no packet open: %0d and %0d grants in 3,000 cycles", issued[ctx_a], issued[ctx_c]);
      errors++;
    end
    if (most_reserved != 1) begin
      $error("no packet open: %0d grants reserved at once, expected 1", most_reserved);
      errors++;
    end
    if (focus_count != 0) begin
      $error("%0d grants with no packet open counted as focus grants", focus_count);
      errors++;
    end

    // A jumbo packet of C opens in its last grant. C alone is granted up to its end and
    // one cell, beside one grant of A at most that was reserved before the packet opened.
    start = issued[ctx_c] * GrantBytes - 100;
    first_a = issued[ctx_a];
    open_packet(ctx_c, 1'b1, start, 9000);
    wait_cycles(1000);
    expect_issued(ctx_c, grants_for(start, 9000), "focus on C");
    if (issued[ctx_a] > first_a + 1) begin
      $error("focus on C: A went from %0d to %0d grants", first_a, issued[ctx_a]);
      errors++;
    end

    // C's packet ends, and both are granted again.
    first_a = issued[ctx_a];
    open_packet(ctx_c, 1'b0, 0, 0);
    wait_cycles(1000);
    if (issued[ctx_a] < first_a + 5) begin
      $error("after the focus: A went from %0d to %0d grants", first_a, issued[ctx_a]);
      errors++;
    end
    $display("grants: A %0d, C %0d", issued[ctx_a], issued[ctx_c]);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "directed";
    glb = '{enable: 1'b1, adapter_count: 9'(NumAdapters)};
    cfg = '0;
    for (int c = 0; c < NumClasses; c++) cfg.class_weight[c] = 8'd1;
    for (int p = 0; p < NumPorts; p++) cfg.port_rate[p] = 14'h3FFF;
    cfg.source_cap = 8'd8;
    cfg.low_water = 16'((1 << (GranuleW + 1)) - 1);  // always below the watermark
    free_granules = (GranuleW + 1)'((1 << (GranuleW + 1)) - 1);
    for (int c = 0; c < NumVoqs; c++) begin
      issued[c] = 0;
      released[c] = 0;
      last_release[c] = 0;
    end
    ctx_a = ctx_of(1, 0);
    ctx_b = ctx_of(2, 1);
    ctx_c = ctx_of(3, 0);
    ctx_d = ctx_of(0, 1);
    wait_cycles(4);
    @(negedge clk_i);
    rst_ni = 1'b1;
    wait_cycles(4);

    if (test inside {"catch_up", "past_count", "forged_far", "forged_pause", "pass_all",
                     "catch_issue", "high_water", "far_hold"}) begin
      if (test == "catch_up") run_catch_up();
      else if (test == "far_hold") run_far_hold();
      else if (test == "high_water") run_high_water();
      else if (test == "pass_all") run_pass_all();
      else if (test == "catch_issue") run_catch_issue();
      else if (test == "forged_far") run_forged_far();
      else if (test == "forged_pause") run_forged_pause();
      else run_past_count();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end

    // Below the watermark only the focus is granted, here a context with no demand.
    open_packet(ctx_d, 1'b1, 0, 3000);
    report(ctx_a);
    report(ctx_b);
    report(ctx_c);
    wait_cycles(400);
    for (int c = 0; c < NumVoqs; c++) expect_issued(c, 0, "focus with no demand");

    // A jumbo packet opens on B and the focus moves to it when the packet before ends: B
    // alone is granted, exactly up to its end and one cell.
    open_packet(ctx_b, 1'b1, 0, 9000);
    wait_cycles(20);
    open_packet(ctx_d, 1'b0, 0, 0);
    wait_cycles(1500);
    expect_issued(ctx_b, grants_for(0, 9000), "focus on B");
    expect_issued(ctx_a, 0, "focus on B");
    expect_issued(ctx_c, 0, "focus on B");

    // A and then C open while B is still open, so nothing moves.
    open_packet(ctx_a, 1'b1, 0, 3000);
    wait_cycles(20);
    open_packet(ctx_c, 1'b1, 0, 1000);
    wait_cycles(600);
    expect_issued(ctx_a, 0, "B still open");
    expect_issued(ctx_c, 0, "B still open");

    // B ends, so A, the next oldest, is served.
    open_packet(ctx_b, 1'b0, 0, 0);
    wait_cycles(1000);
    expect_issued(ctx_a, grants_for(0, 3000), "focus on A");
    expect_issued(ctx_c, 0, "focus on A");
    expect_issued(ctx_b, grants_for(0, 9000), "focus on A");

    // A's packet ends and the next opens in the same cell: A goes behind C.
    grants_a = issued[ctx_a];
    open_packet(ctx_a, 1'b1, grants_a * GrantBytes - 100, 5000);
    wait_cycles(1000);
    expect_issued(ctx_c, grants_for(0, 1000), "focus on C");
    expect_issued(ctx_a, grants_a, "focus on C");

    // C ends, so A is served again up to its new packet.
    open_packet(ctx_c, 1'b0, 0, 0);
    wait_cycles(1500);
    expect_issued(ctx_a, grants_for(grants_a * GrantBytes - 100, 5000), "focus on A again");
    expect_issued(ctx_c, grants_for(0, 1000), "focus on A again");
    if (focus_count != issued[ctx_a] + issued[ctx_b] + issued[ctx_c]) begin
      $error("%0d grants counted below the watermark, %0d issued", focus_count,
             issued[ctx_a] + issued[ctx_b] + issued[ctx_c]);
      errors++;
    end

    // Above the watermark every context with demand is granted, and nothing is counted.
    foreach (issued[c]) earlier[c] = issued[c];
    focus_count = 0;
    cfg.low_water = 16'd0;
    wait_cycles(1500);
    foreach (issued[c]) begin
      if (c == ctx_a || c == ctx_b || c == ctx_c) begin
        if (issued[c] <= earlier[c]) begin
          $error("ctx %0d not granted above the watermark", c);
          errors++;
        end
      end else begin
        expect_issued(c, 0, "no demand");
      end
    end
    if (focus_count != 0) begin
      $error("%0d grants counted below the watermark while above it", focus_count);
      errors++;
    end

    // The watermark comes back with A's packet open: A alone goes on.
    cfg.low_water = 16'((1 << (GranuleW + 1)) - 1);
    foreach (issued[c]) earlier[c] = issued[c];
    open_packet(ctx_a, 1'b1, earlier[ctx_a] * GrantBytes, 4000);
    wait_cycles(1500);
    expect_issued(ctx_a, grants_for(earlier[ctx_a] * GrantBytes, 4000), "watermark again");
    expect_issued(ctx_b, earlier[ctx_b], "watermark again");
    expect_issued(ctx_c, earlier[ctx_c], "watermark again");

    // Above the watermark a strict class takes every grant while it has a candidate.
    cfg.low_water = 16'd0;
    cfg.class_strict = NumClasses'(1) << (ctx_b % NumClasses);
    wait_cycles(300);
    foreach (issued[c]) earlier[c] = issued[c];
    wait_cycles(1500);
    if (issued[ctx_b] <= earlier[ctx_b]) begin
      $error("strict class of ctx %0d not granted", ctx_b);
      errors++;
    end
    $display("strict phase: A %0d->%0d B %0d->%0d C %0d->%0d", earlier[ctx_a], issued[ctx_a], earlier[ctx_b], issued[ctx_b], earlier[ctx_c], issued[ctx_c]);
    expect_issued(ctx_a, earlier[ctx_a], "strict class first");
    expect_issued(ctx_c, earlier[ctx_c], "strict class first");

    if (report_stale || report_bad || release_bad) errors++;
    $display("grants: A %0d, B %0d, C %0d", issued[ctx_a], issued[ctx_b], issued[ctx_c]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  always @(posedge clk_i) begin
    if (rst_ni && release_bad && test == "directed") begin
      $error("release beyond the grants issued");
      errors++;
    end
  end

endmodule
