// Unit testbench of plane health against a cycle model of its specification.
module tb_plane_health;
  import chb_pkg::*;

  localparam int MaxCycles = 400000;
  localparam int MaxShift = 3;

  // DUT PORTS
  logic clk;
  logic rst_ni;
  glb_cfg_t glb;
  ph_cfg_t cfg;
  logic [NumPlanes-1:0] link_up;
  logic [NumPlanes-1:0] rx_error;
  logic [NumPlanes-1:0] rx_keepalive;
  logic [NumPlanes-1:0] reach_valid;
  reach_upd_t [NumPlanes-1:0] reach_in;
  logic [NumPlanes-1:0] spray_mask;
  logic [NumAdapters-1:0][NumPlanes-1:0] reach;
  logic [NumPlanes-1:0] rx_live;
  logic flush_valid;
  logic [AdapterW-1:0] flush_dest;
  ph_ev_t ev;

  chb_plane_health dut (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .glb_i         (glb),
    .cfg_i         (cfg),
    .link_up_i     (link_up),
    .rx_error_i    (rx_error),
    .rx_keepalive_i(rx_keepalive),
    .reach_valid_i (reach_valid),
    .reach_i       (reach_in),
    .spray_mask_o  (spray_mask),
    .reach_o       (reach),
    .rx_live_o     (rx_live),
    .flush_valid_o (flush_valid),
    .flush_dest_o  (flush_dest),
    .ev_o          (ev)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  longint cyc;  // cycles since the start of the test
  longint t;  // cycles since reset was last released, 0 for the first
  string test_name;

  task automatic fail(input string msg);
    $fatal(1, "cycle %0d (%0d after reset): %s", cyc, t, msg);
  endtask

  // REFERENCE MODEL
  longint last_ka[NumPlanes];  // cycle of the last keepalive, -1 for none
  int err_count[NumPlanes];  // errors in the current window
  bit failed[NumPlanes];
  int clean[NumPlanes];
  int shift[NumPlanes];
  longint joined[NumPlanes];  // cycle of the last rejoin, -1 before the first
  longint reach_t[NumPlanes];  // cycle of the last fabric bitmap, -1 for none
  logic [NumAdapters-1:0] reach_map[NumPlanes];
  int run[NumAdapters];  // unreachable samples in a row
  int sample_dest;  // destination of the last sample that passed the limit, or -1
  longint flush_at[$];  // expected flush cycles, with their destinations
  int flush_to[$];

  // Outputs expected after the next edge
  logic [NumPlanes-1:0] exp_mask;
  logic [NumAdapters-1:0][NumPlanes-1:0] exp_reach;
  logic [NumPlanes-1:0] exp_live;
  ph_ev_t exp_ev;

  // STATISTICS
  int n_down[NumPlanes];
  int n_up[NumPlanes];
  int n_cause_err;
  int n_cause_ka;
  int n_cause_link;
  int n_flush;
  longint up_at[NumPlanes][$];  // cycles of rejoins
  longint down_at[NumPlanes][$];  // cycles of failures

  function automatic void model_reset();
    for (int p = 0; p < NumPlanes; p++) begin
      last_ka[p] = -1;
      err_count[p] = 0;
      failed[p] = 1'b1;
      clean[p] = 0;
      shift[p] = 0;
      joined[p] = -1;
      reach_t[p] = -1;
      reach_map[p] = '0;
    end
    for (int d = 0; d < NumAdapters; d++) run[d] = 0;
    sample_dest = -1;
    flush_at.delete();
    flush_to.delete();
    exp_mask = '0;
    exp_reach = '0;
    exp_live = '0;
    exp_ev = '0;
  endfunction

  function automatic bit present(input int p, input longint at);
    return last_ka[p] >= 0 && at - last_ka[p] >= 1 && at - last_ka[p] <= longint'(cfg.keepalive_timeout);
  endfunction

  // One cycle of the model with the inputs of cycle t; the outputs seen in cycle t are the
  // expectations of the previous call.
  function automatic void model_step();
    int window;
    int interval;
    window = (cfg.err_window == 0) ? 1 : int'(cfg.err_window);

    // The flush scan samples the outputs of this cycle, and a destination past the limit
    // is flushed, if it is below the adapter count of the next cycle, a cycle later.
    if (sample_dest >= 0 && sample_dest < int'(glb.adapter_count)) begin
      run[sample_dest] = 1;
      flush_at.push_back(t + 1);
      flush_to.push_back(sample_dest);
    end
    begin
      int d;
      d = int'(t % NumAdapters);
      if ((exp_reach[d] & exp_mask) == '0) run[d]++;
      else run[d] = 0;
      sample_dest = (run[d] > (int'(cfg.unreach_flush_time) + NumAdapters - 1) / NumAdapters) ? d
                                                                                              : -1;
    end

    exp_ev = '0;
    for (int p = 0; p < NumPlanes; p++) begin
      bit pres;
      bit over;
      bit cond;
      if (t % window == 0) err_count[p] = 0;
      if (rx_error[p]) err_count[p]++;
      pres = present(p, t);
      over = err_count[p] > int'(cfg.err_threshold);
      cond = !link_up[p] || !pres || over;
      interval = int'(cfg.clean_interval) << shift[p];
      if (interval == 0) interval = 1;
      if (!failed[p]) begin
        if (cond) begin
          failed[p] = 1'b1;
          clean[p] = 0;
          if (joined[p] >= 0 && t - joined[p] <= longint'(cfg.flap_hold)) begin
            if (shift[p] < MaxShift) shift[p]++;
          end else begin
            shift[p] = 0;
          end
          exp_ev.plane_down[p] = 1'b1;
          exp_ev.down_errors[p] = over;
          exp_ev.down_keepalive[p] = !pres;
          exp_ev.down_link[p] = !link_up[p];
          down_at[p].push_back(t);
        end
      end else if (cond || rx_error[p]) begin
        clean[p] = 0;
      end else begin
        clean[p]++;
        if (clean[p] >= interval) begin
          failed[p] = 1'b0;
          joined[p] = t;
          exp_ev.plane_up[p] = 1'b1;
          up_at[p].push_back(t);
        end
      end
      exp_mask[p] = cfg.plane_enable[p] && link_up[p] && !failed[p];
      if (rx_keepalive[p]) last_ka[p] = t;
      exp_live[p] = link_up[p] && present(p, t + 1);

      if (reach_valid[p]) begin
        reach_t[p] = t;
        reach_map[p] = reach_in[p].reach;
      end
      for (int d = 0; d < NumAdapters; d++) begin
        exp_reach[d][p] = reach_t[p] >= 0 &&
            (t + 1 - reach_t[p] <= ((cfg.reach_age == 0) ? 1 : longint'(cfg.reach_age))) &&
            reach_map[p][d];
      end
    end
    exp_ev.unreach_flush = flush_at.size() > 0 && flush_at[0] == t + 1;
  endfunction

  task automatic check_outputs();
    bit exp_flush;
    int exp_dest;
    exp_flush = 1'b0;
    exp_dest = 0;
    if (flush_at.size() > 0 && flush_at[0] == t) begin
      exp_flush = 1'b1;
      exp_dest = flush_to[0];
      void'(flush_at.pop_front());
      void'(flush_to.pop_front());
    end
    if (spray_mask !== exp_mask) fail($sformatf("spray mask %b, expected %b", spray_mask, exp_mask));
    if (rx_live !== exp_live) fail($sformatf("receive live %b, expected %b", rx_live, exp_live));
    if (reach !== exp_reach) fail("reachability differs from the model");
    if (flush_valid !== exp_flush) fail($sformatf("flush valid %b, expected %b", flush_valid, exp_flush));
    if (exp_flush && int'(flush_dest) != exp_dest) begin
      fail($sformatf("flush of destination %0d, expected %0d", flush_dest, exp_dest));
    end
    if (ev !== exp_ev) fail($sformatf("events %h, expected %h", ev, exp_ev));
    for (int p = 0; p < NumPlanes; p++) begin
      n_down[p] += int'(ev.plane_down[p]);
      n_up[p] += int'(ev.plane_up[p]);
      n_cause_err += int'(ev.down_errors[p]);
      n_cause_ka += int'(ev.down_keepalive[p]);
      n_cause_link += int'(ev.down_link[p]);
    end
    n_flush += int'(ev.unreach_flush);
  endtask

  // STIMULUS
  logic [NumPlanes-1:0] ka_off;  // keepalives stopped
  logic [NumPlanes-1:0] link_off;
  int ka_interval;
  int p_err[NumPlanes];  // per mille per cycle
  int p_reach;  // per mille per cycle and plane
  logic [NumPlanes-1:0] reach_off;
  logic [NumAdapters-1:0] reach_pattern[NumPlanes];

  // Inputs for cycle t, driven at a falling edge, then the model and the rising edge. Each
  // call ends at the next falling edge.
  task automatic cycle();
    cyc++;
    if (cyc > MaxCycles) fail("watchdog: test did not finish");
    for (int p = 0; p < NumPlanes; p++) begin
      link_up[p] = !link_off[p];
      rx_keepalive[p] = !ka_off[p] && (t % ka_interval == p);
      rx_error[p] = $urandom_range(999) < p_err[p];
      reach_valid[p] = !reach_off[p] && $urandom_range(999) < p_reach;
      reach_in[p].plane = PlaneW'(p);
      reach_in[p].reach = reach_pattern[p];
    end
    model_step();
    @(posedge clk);
    #1;
    t++;
    check_outputs();
    @(negedge clk);
  endtask

  task automatic idle(input int n);
    repeat (n) cycle();
  endtask

  task automatic do_reset(input int cycles);
    rst_ni = 1'b0;
    repeat (cycles) @(negedge clk);
    model_reset();
    t = 0;
    #1;
    if (spray_mask !== '0 || rx_live !== '0 || reach !== '0 || flush_valid !== 1'b0) begin
      fail("outputs not cleared by reset");
    end
    rst_ni = 1'b1;
  endtask

  task automatic set_cfg_default();
    glb = '0;
    glb.enable = 1'b1;
    glb.adapter_count = 9'(NumAdapters);
    cfg = '0;
    cfg.plane_enable = '1;
    cfg.err_window = 16'd64;
    cfg.err_threshold = 8'd3;
    cfg.keepalive_timeout = 16'd40;
    cfg.clean_interval = 20'd50;
    cfg.flap_hold = 20'd300;
    cfg.reach_age = 20'd200;
    cfg.unreach_flush_time = 16'd30;
  endtask

  task automatic all_quiet();
    ka_off = '0;
    link_off = '0;
    reach_off = '0;
    for (int p = 0; p < NumPlanes; p++) begin
      p_err[p] = 0;
      reach_pattern[p] = '1;
    end
    p_reach = 100;
  endtask

  // Waits until every plane is up.
  task automatic join_all();
    int limit;
    limit = 0;
    while (spray_mask != cfg.plane_enable) begin
      cycle();
      limit++;
      if (limit > 5000) fail("planes did not join");
    end
  endtask

  // TESTS
  // Bursts of errors within one window: up to the threshold the plane stays, one more
  // takes it down.
  task automatic test_err_burst();
    join_all();
    for (int round = 0; round < 6; round++) begin
      int burst;
      int down_before;
      burst = (round % 2 == 0) ? int'(cfg.err_threshold) : int'(cfg.err_threshold) + 1;
      while (t % cfg.err_window != 5) cycle();
      down_before = n_down[0];
      for (int k = 0; k < burst; k++) begin
        p_err[0] = 1000;
        cycle();
        p_err[0] = 0;
        cycle();
      end
      idle(4);
      if (round % 2 == 0 && n_down[0] != down_before) fail("plane 0 went down at the threshold");
      if (round % 2 == 1 && n_down[0] != down_before + 1) fail("plane 0 stayed up over the threshold");
      join_all();
      idle(int'(cfg.flap_hold) + 10);
    end
    if (n_cause_err != 3) fail($sformatf("%0d error-rate failures counted, expected 3", n_cause_err));
  endtask

  task automatic test_keepalive();
    join_all();
    for (int round = 0; round < 3; round++) begin
      ka_off[1] = 1'b1;
      idle(int'(cfg.keepalive_timeout) + 20);
      if (spray_mask[1] || rx_live[1]) fail("plane 1 still live without keepalives");
      ka_off[1] = 1'b0;
      join_all();
      idle(int'(cfg.flap_hold) + 10);
    end
    if (n_cause_ka != 3 || n_down[1] != 3) fail("keepalive loss not counted three times");
  endtask

  task automatic test_link_down();
    join_all();
    for (int round = 0; round < 3; round++) begin
      link_off[2] = 1'b1;
      idle($urandom_range(1, 30));
      link_off[2] = 1'b0;
      join_all();
      idle(int'(cfg.flap_hold) + 10);
    end
    if (n_cause_link != 3 || n_down[2] != 3) fail("link down not counted three times");
  endtask

  // A plane that fails soon after each rejoin waits 1, 2, 4, 8 and 8 times the clean
  // interval, and after a long good run 1 time again.
  task automatic test_flap();
    int expect_mult[6] = '{1, 2, 4, 8, 8, 1};
    int p;
    p = 3 % NumPlanes;
    join_all();
    idle(int'(cfg.flap_hold) + 10);
    for (int round = 0; round < 6; round++) begin
      longint down_cycle;
      longint up_cycle;
      if (round == 5) idle(int'(cfg.flap_hold) + 10);
      link_off[p] = 1'b1;
      cycle();
      link_off[p] = 1'b0;
      down_cycle = down_at[p][$];
      while (!spray_mask[p]) cycle();
      up_cycle = up_at[p][$];
      // the failing cycle is dirty, so the count starts in the next one
      if (up_cycle - down_cycle != longint'(cfg.clean_interval) * expect_mult[round]) begin
        fail($sformatf("round %0d: rejoined %0d cycles after failing, expected %0d", round,
                       up_cycle - down_cycle, longint'(cfg.clean_interval) * expect_mult[round]));
      end
      if (round < 4) idle(10);
    end

    // a failure exactly flap_hold cycles after the rejoin still doubles, one later does not
    for (int round = 0; round < 2; round++) begin
      longint down_cycle;
      longint up_cycle;
      while (t < up_at[p][$] + longint'(cfg.flap_hold) + round) cycle();
      link_off[p] = 1'b1;
      cycle();
      link_off[p] = 1'b0;
      down_cycle = down_at[p][$];
      while (!spray_mask[p]) cycle();
      up_cycle = up_at[p][$];
      if (up_cycle - down_cycle != longint'(cfg.clean_interval) * (2 - round)) begin
        fail($sformatf("failure %0d cycles after a rejoin: clean interval %0d, expected %0d",
                       longint'(cfg.flap_hold) + round, up_cycle - down_cycle,
                       longint'(cfg.clean_interval) * (2 - round)));
      end
    end
  endtask

  // Bitmaps age out, and a destination reachable on no plane is flushed.
  task automatic test_reach();
    join_all();
    reach_pattern[0] = 4'b0011;
    reach_pattern[1] = 4'b0101;
    reach_pattern[2] = 4'b0001;
    reach_pattern[3] = 4'b0001;
    idle(300);
    if (n_flush == 0) fail("destination 3, reachable on no plane, not flushed");
    reach_off = '1;
    idle(int'(cfg.reach_age) + 50);
    if (reach != '0) fail("bitmaps did not age out");
    reach_off = '0;
    reach_pattern[0] = '1;
    idle(100);
    n_flush = 0;
    p_reach = 1000;
    reach_pattern[0] = '1;
    link_off[1] = 1'b1;
    link_off[2] = 1'b1;
    link_off[3] = 1'b1;
    idle(200);
    if (n_flush != 0) fail("flush with every destination reachable on plane 0");
    link_off = '0;
    glb.adapter_count = 9'd2;
    reach_pattern = '{default: '0};
    idle(400);
  endtask

  task automatic test_random(input int cycles);
    join_all();
    for (int k = 0; k < cycles; k += 100) begin
      for (int p = 0; p < NumPlanes; p++) begin
        p_err[p] = ($urandom_range(9) == 0) ? $urandom_range(100) : 0;
        ka_off[p] = $urandom_range(19) == 0;
        link_off[p] = $urandom_range(29) == 0;
        reach_pattern[p] = NumAdapters'($urandom);
      end
      reach_off = NumPlanes'($urandom_range(3) == 0 ? $urandom : 0);
      p_reach = $urandom_range(1, 50);
      if ($urandom_range(9) == 0) cfg.plane_enable = NumPlanes'($urandom);
      if ($urandom_range(9) == 0) cfg.plane_enable = '1;
      idle(100);
    end
  endtask

  task automatic test_reset_mid();
    for (int round = 0; round < 5; round++) begin
      test_random($urandom_range(300, 1500));
      do_reset($urandom_range(1, 4));
      all_quiet();
      cfg.plane_enable = '1;
    end
    join_all();
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    cyc = 0;
    t = 0;
    n_cause_err = 0;
    n_cause_ka = 0;
    n_cause_link = 0;
    n_flush = 0;
    for (int p = 0; p < NumPlanes; p++) begin
      n_down[p] = 0;
      n_up[p] = 0;
    end
    ka_interval = 16;
    set_cfg_default();
    all_quiet();
    rx_error = '0;
    rx_keepalive = '0;
    reach_valid = '0;
    reach_in = '0;
    link_up = '0;
    rst_ni = 1'b0;
    @(negedge clk);
    do_reset(3);

    case (test_name)
      "err_burst": test_err_burst();
      "keepalive": test_keepalive();
      "link_down": test_link_down();
      "flap": test_flap();
      "reach": test_reach();
      "random": test_random(40000);
      "reset_mid": test_reset_mid();
      default: fail({"unknown test ", test_name});
    endcase

    $display("failures: errors %0d, keepalive %0d, link %0d; flushes %0d", n_cause_err,
             n_cause_ka, n_cause_link, n_flush);
    for (int p = 0; p < NumPlanes; p++) $display("plane %0d: down %0d up %0d", p, n_down[p], n_up[p]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
