module tb_egress_sched;
  import chb_pkg::*;

  localparam int unsigned LaneBits = LaneBytes * 8;
  localparam longint MaxCycles = 2000000;
  localparam longint IdleLimit = 4000;

  typedef struct {
    int id;
    int offset;
    int bytes;
    bit sop;
    bit eop;
    longint ready;
  } tb_chunk_t;

  // DUT
  // Inputs start known, ahead of the first edge, so a random start state cannot trip the DUT.
  // The reset also disables the assertions, which lint reports as a reset used both ways.
  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off SYNCASYNCNET */
  logic clk;
  logic rst_n = 1'b0;
  egr_cfg_t cfg;
  logic [NumPorts-1:0] pause = '0;
  logic [1:0] enq_valid = '0;
  logic [1:0][QueueW-1:0] enq_queue;
  logic [1:0] req_valid;
  logic [1:0][QueueW-1:0] req_queue;
  logic req_ready = 1'b0;
  logic [NumQueues-1:0][PktLanesW-1:0] lanes_max = '0;
  logic [1:0] chunk_valid = '0;
  chunk_t [1:0] chunk;
  logic chunk_ready;
  logic host_valid;
  logic host_ready = 1'b0;
  /* verilator lint_on SYNCASYNCNET */
  /* verilator lint_on PROCASSINIT */
  logic [HostBits-1:0] host_data;
  host_tx_seg_t [HostSegs-1:0] host_seg;

  chb_egress_sched dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .pause_i        (pause),
    .pkt_enq_valid_i(enq_valid),
    .pkt_enq_queue_i(enq_queue),
    .pkt_req_valid_o(req_valid),
    .pkt_req_queue_o(req_queue),
    .pkt_req_ready_i(req_ready),
    .pkt_lanes_max_i(lanes_max),
    .chunk_valid_i  (chunk_valid),
    .chunk_i        (chunk),
    .chunk_ready_o  (chunk_ready),
    .host_valid_o   (host_valid),
    .host_ready_i   (host_ready),
    .host_data_o    (host_data),
    .host_seg_o     (host_seg)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // RANDOM NUMBERS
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

  function automatic logic [7:0] pkt_byte(int id, int index);
    return 8'((id * 37) ^ (index * 11) ^ (index >> 5) ^ (id >> 3));
  endfunction

  // TEST SETTINGS
  string test_name;
  int seed;
  int q_mode[NumQueues];  // 0 idle, 1 kept backlogged, 2 offered at random
  int q_target[NumQueues];
  int q_permille[NumQueues];
  int q_len_mode[NumQueues];
  int q_len_a[NumQueues];
  int q_len_b[NumQueues];
  int chunk_mode;
  int req_delay_lo;
  int req_delay_hi;
  int pct_host_ready;
  int pct_req_ready;
  int pct_chunk_gap;
  bit pause_toggle;
  bit check_strict;
  bit check_bound;
  int resets_planned;
  longint run_cycles;
  longint window_start;
  longint window_end;

  // REASSEMBLER MODEL
  int q_fifo[NumQueues][$];
  int q_lanes_max[NumQueues];  // largest packet since the queue was last empty, in lanes
  int pkt_len[int];
  int pkt_queue[int];
  logic [7:0] pkt_src[int];
  int next_id;
  tb_chunk_t chunk_q[$];
  int exp_ids[$];
  int presented;  // chunks on the DUT input
  longint cycle;
  longint last_progress;

  function automatic int gen_len(logic [QueueW-1:0] q);
    int r;
    case (q_len_mode[q])
      0: return q_len_a[q];
      1: return pick_range(q_len_a[q], q_len_b[q]);
      2: begin
        r = rnd(11);
        if (r < 7) return 64;
        if (r < 11) return 576;
        return 1500;
      end
      default: begin
        r = rnd(9);
        if (r == 0) return pick_range(LaneBytes + 1, 48);
        if (r == 1) return MaxPktBytes;
        if (r == 2) return pick_range(8000, MaxPktBytes);
        return pick_range(49, 2000);
      end
    endcase
  endfunction

  function automatic void split_packet(int id, longint ready);
    int left;
    int offset;
    int piece;
    left = pkt_len[id];
    offset = 0;
    piece = (chunk_mode == 1) ? pick_range(1, 228) : 0;
    while (left > 0) begin
      int bytes;
      case (chunk_mode)
        0: bytes = (left > 128) ? 128 : left;
        1: begin
          if (piece == 0) piece = 228;
          bytes = (piece > 128) ? 128 : piece;
          if (bytes > left) bytes = left;
          piece -= bytes;
        end
        default: begin
          bytes = pick_range(1, 128);
          if (bytes > left) bytes = left;
        end
      endcase
      chunk_q.push_back('{id: id, offset: offset, bytes: bytes, sop: (offset == 0),
                          eop: (bytes == left), ready: ready});
      offset += bytes;
      left -= bytes;
    end
  endfunction

  function automatic chunk_t build_chunk(tb_chunk_t c);
    chunk_t x;
    x.sop = c.sop;
    x.eop = c.eop;
    x.bytes = 8'(c.bytes);
    // Bytes past the chunk and meta away from a start are filled with noise on purpose.
    for (int b = 0; b < GranuleBytes; b++) begin
      x.data[8*b+:8] = (b < c.bytes) ? pkt_byte(c.id, c.offset + b) : 8'(rand32());
    end
    if (c.sop) begin
      x.meta.src = pkt_src[c.id];
      x.meta.port = PortW'(pkt_queue[c.id] / NumClasses);
      x.meta.cls = ClassIdW'(pkt_queue[c.id] % NumClasses);
      x.meta.len = LenW'(pkt_len[c.id]);
    end else begin
      x.meta = host_tx_meta_t'(29'(rand32()));
    end
    return x;
  endfunction

  // SCHEDULING REFERENCE STATE
  int c_prev[NumQueues];  // packets the DUT could see last cycle
  int enq_seen_q[2];  // driven two edges ago, so counted by the DUT last cycle
  bit enq_seen_v[2];
  int enq_drv_q[2];
  bit enq_drv_v[2];
  int max_age;
  int paused_starts;
  int strict_checks;

  // HOST MONITOR STATE
  bit host_in_pkt;
  int host_id;
  int host_offset;
  longint stat_bytes_q[NumQueues];
  longint run_pkts_port[NumPorts];  // whole run, drain excluded
  longint stat_pkts;
  longint stat_bytes;
  longint stat_lanes;
  longint stat_beats;
  longint delivered;
  longint enqueued;
  int resets_done;
  int reset_left;
  int short_pkts;
  int two_start_beats;
  int end_start_segs;  // segments with an end and then a start

  task automatic fail(string msg);
    $display("[%0d] ERROR: %s", cycle, msg);
    $fatal(1, "tb_egress_sched failed");
  endtask

  function automatic bit in_window();
    return cycle >= window_start && cycle < window_end;
  endfunction

  // Host beat: bus rules, meta and bytes against the packets in request order
  task automatic host_beat();
    int starts;
    starts = 0;
    for (int s = 0; s < HostSegs; s++) begin
      if (host_seg[s].sop && host_seg[s].eop) begin
        if (host_seg[s].eop_lane >= host_seg[s].sop_lane) begin
          fail($sformatf("segment %0d holds a start at lane %0d and an end at lane %0d", s,
                         host_seg[s].sop_lane, host_seg[s].eop_lane));
        end
        end_start_segs++;
      end
      for (int l = 0; l < SegLanes; l++) begin
        int lane;
        bit starts_here;
        bit ends_here;
        lane = s * SegLanes + l;
        starts_here = host_seg[s].sop && host_seg[s].sop_lane == 2'(l);
        ends_here = host_seg[s].eop && host_seg[s].eop_lane == 2'(l);
        if (starts_here) begin
          host_tx_meta_t m;
          if (host_in_pkt) fail($sformatf("start in segment %0d lane %0d inside a packet", s, l));
          if (exp_ids.size() == 0) fail("packet start with nothing requested");
          host_id = exp_ids.pop_front();
          host_offset = 0;
          host_in_pkt = 1'b1;
          starts++;
          m = host_seg[s].meta;
          if (m.src != pkt_src[host_id] || int'(m.port) != pkt_queue[host_id] / NumClasses
              || int'(m.cls) != pkt_queue[host_id] % NumClasses
              || int'(m.len) != pkt_len[host_id]) begin
            fail($sformatf("meta of packet %0d: src %0d port %0d cls %0d len %0d", host_id, m.src,
                           m.port, m.cls, m.len));
          end
          if (pause[m.port]) begin
            paused_starts++;
            if (pause_age[m.port] > max_age) max_age = pause_age[m.port];
          end
          if (pkt_len[host_id] <= 48) short_pkts++;
          if (generating) run_pkts_port[m.port]++;
          if (in_window()) stat_pkts++;
        end
        if (host_in_pkt) begin
          int take;
          take = ends_here ? int'(host_seg[s].eop_bytes) + 1 : LaneBytes;
          for (int b = 0; b < take; b++) begin
            if (host_data[LaneBits*lane+8*b+:8] !== pkt_byte(host_id, host_offset + b)) begin
              fail($sformatf("packet %0d byte %0d is %h, expected %h", host_id, host_offset + b,
                             host_data[LaneBits*lane+8*b+:8], pkt_byte(host_id, host_offset + b)));
            end
          end
          host_offset += take;
          if (in_window()) begin
            stat_lanes++;
            stat_bytes += longint'(take);
            stat_bytes_q[pkt_queue[host_id]] += longint'(take);
          end
        end else if (ends_here) begin
          fail($sformatf("end in segment %0d lane %0d outside a packet", s, l));
        end
        if (ends_here) begin
          if (host_offset != pkt_len[host_id]) begin
            fail($sformatf("packet %0d ended after %0d bytes, length %0d", host_id, host_offset,
                           pkt_len[host_id]));
          end
          host_in_pkt = 1'b0;
          delivered++;
          pkt_len.delete(host_id);
          pkt_queue.delete(host_id);
          pkt_src.delete(host_id);
        end
      end
    end
    if (starts == 2) two_start_beats++;
    if (in_window()) stat_beats++;
    last_progress = cycle;
  endtask

  // Every request is checked against the counts the DUT could see when it decided.
  task automatic check_requests();
    int now[NumQueues];
    int cur[NumQueues];
    for (int q = 0; q < NumQueues; q++) now[q] = 0;
    for (int k = 0; k < 2; k++) begin
      if (req_valid[k]) now[req_queue[k]]++;
    end
    for (int k = 0; k < 2; k++) begin
      int q;
      int port;
      int cls;
      if (!req_valid[k]) continue;
      q = int'(req_queue[k]);
      port = q / NumClasses;
      cls = q % NumClasses;
      if (now[q] > c_prev[q]) fail($sformatf("queue %0d requested beyond what was announced", q));
      for (int c = 0; c < NumClasses; c++) begin
        bit higher;
        higher = cfg.class_strict[c] && (!cfg.class_strict[cls] || c < cls);
        if (higher && c_prev[port*NumClasses+c] != 0) begin
          fail($sformatf("port %0d class %0d requested while strict class %0d waits", port, cls,
                         c));
        end
      end
      strict_checks++;
    end
    for (int q = 0; q < NumQueues; q++) cur[q] = c_prev[q] - now[q];
    for (int k = 0; k < 2; k++) begin
      if (enq_seen_v[k]) cur[enq_seen_q[k]]++;
    end
    for (int q = 0; q < NumQueues; q++) c_prev[q] = cur[q];
  endtask

  task automatic model_reset();
    for (int q = 0; q < NumQueues; q++) begin
      q_fifo[q].delete();
      c_prev[q] = 0;
    end
    chunk_q.delete();
    exp_ids.delete();
    pkt_len.delete();
    pkt_queue.delete();
    pkt_src.delete();
    presented = 0;
    host_in_pkt = 1'b0;
    enq_seen_v = '{0, 0};
    enq_drv_v = '{0, 0};
  endtask

  // Up to two new packets a cycle, from queues picked from a random start
  // Up to two new packets a cycle. Each slot scans from its own random start, so both can
  // land on one queue.
  task automatic enqueue(bit allow);
    logic [1:0] v;
    logic [1:0][QueueW-1:0] qs;
    v = '0;
    qs = '0;
    for (int k = 0; k < 2 && allow; k++) begin
      int start;
      start = rnd(NumQueues - 1);
      for (int i = 0; i < NumQueues; i++) begin
        int q;
        bit want;
        q = (start + i) % NumQueues;
        case (q_mode[q])
          1: want = (q_fifo[q].size() < q_target[q]);
          2: want = (rnd(999) < q_permille[q]);
          default: want = 1'b0;
        endcase
        if (want) begin
          int id;
          id = next_id++;
          pkt_len[id] = gen_len(QueueW'(q));
          pkt_queue[id] = q;
          pkt_src[id] = 8'(rand32());
          if (q_fifo[q].size() == 0) q_lanes_max[q] = 0;
          if ((pkt_len[id] + LaneBytes - 1) / LaneBytes > q_lanes_max[q]) begin
            q_lanes_max[q] = (pkt_len[id] + LaneBytes - 1) / LaneBytes;
          end
          q_fifo[q].push_back(id);
          v[k] = 1'b1;
          qs[k] = QueueW'(q);
          enqueued++;
          break;
        end
      end
      if (!v[k]) break;
    end
    enq_valid <= v;
    enq_queue <= qs;
    for (int q = 0; q < NumQueues; q++) begin
      lanes_max[q] <= PktLanesW'((q_fifo[q].size() == 0) ? 0 : q_lanes_max[q]);
    end
    for (int k = 0; k < 2; k++) begin
      enq_seen_v[k] = enq_drv_v[k];
      enq_seen_q[k] = enq_drv_q[k];
      enq_drv_v[k] = v[k];
      enq_drv_q[k] = int'(qs[k]);
    end
  endtask

  // MAIN CLOCKED PROCESS
  // Model state is updated with blocking assignments inside the clocked process.
  bit generating;
  bit started;
  longint next_reset_at;
  int pause_left[NumPorts];
  bit directed_done;
  int directed_hold;

  // A jumbo packet requested earlier and not yet ended on the host
  function automatic bit jumbo_ahead();
    if (host_in_pkt && pkt_len[host_id] == MaxPktBytes) return 1'b1;
    for (int i = 0; i < exp_ids.size(); i++) begin
      if (pkt_len[exp_ids[i]] == MaxPktBytes) return 1'b1;
    end
    return 1'b0;
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!started) begin
      rst_n <= 1'b0;
      enq_valid <= '0;
      chunk_valid <= '0;
      req_ready <= 1'b0;
      host_ready <= 1'b0;
      pause <= '0;
    end else if (!rst_n) begin
      if (req_valid != '0 || chunk_ready || host_valid) fail("activity while in reset");
      reset_left--;
      if (reset_left <= 0) begin
        // The first cycle out of reset carries traffic.
        rst_n <= 1'b1;
        enqueue(generating);
      end
    end else begin
      // PACKET REQUESTS
      if (check_strict) check_requests();
      if (req_valid[1] && !req_valid[0]) fail("request lane 1 without lane 0");
      if (req_valid[0] && req_ready) begin
        for (int k = 0; k < 2; k++) begin
          int q;
          int id;
          if (!req_valid[k]) continue;
          q = int'(req_queue[k]);
          if (q_fifo[q].size() == 0) begin
            fail($sformatf("request for queue %0d beyond what was announced", q));
          end
          id = q_fifo[q].pop_front();
          exp_ids.push_back(id);
          split_packet(id, cycle + longint'(pick_range(req_delay_lo, req_delay_hi)));
        end
        last_progress = cycle;
      end

      // CHUNKS
      if (chunk_valid[0] && chunk_ready) begin
        repeat (presented) void'(chunk_q.pop_front());
        presented = 0;
      end
      if (presented == 0) begin
        logic [1:0] v;
        chunk_t [1:0] x;
        v = '0;
        x = chunk;
        if (rnd(99) >= pct_chunk_gap) begin
          for (int k = 0; k < 2; k++) begin
            if (chunk_q.size() > k && chunk_q[k].ready <= cycle && (k == 0 || v[0])) begin
              v[k] = 1'b1;
              x[k] = build_chunk(chunk_q[k]);
            end
          end
        end
        presented = int'(v[0]) + int'(v[1]);
        chunk_valid <= v;
        chunk <= x;
      end

      // HOST OUTPUT
      if (host_valid && host_ready) host_beat();
      host_ready <= (rnd(99) < pct_host_ready);
      req_ready <= (rnd(99) < pct_req_ready);

      // NEW PACKETS
      enqueue(generating);

      // DIRECTED PAUSE BEHIND JUMBO PACKETS
      if (test_name == "pause_jumbo") begin
        if (cycle == 3000) begin
          set_queue(1, 0, 1, 4, 0, MaxPktBytes, 0);
          set_queue(2, 0, 1, 2, 0, 64, 0);
        end
        if (!directed_done && req_valid[0] && req_ready) begin
          for (int k = 0; k < 2; k++) begin
            if (req_valid[k] && int'(req_queue[k]) == 2 * NumClasses && jumbo_ahead()) begin
              directed_done = 1'b1;
              directed_hold = 800;
            end
          end
        end
      end

      // PAUSE
      for (int p = 0; p < NumPorts; p++) begin
        if (p == 2 && directed_hold > 0) begin
          pause[p] <= 1'b1;
          directed_hold--;
        end else if (pause_toggle && generating) begin
          pause_left[p]--;
          if (pause_left[p] <= 0) begin
            pause[p] <= !pause[p];
            pause_left[p] = pause[p] ? pick_range(20, 200) : pick_range(50, 400);
          end
        end else begin
          pause[p] <= 1'b0;
        end
      end

      // RESET IN MID-TRAFFIC
      if (resets_done < resets_planned && cycle >= next_reset_at) begin
        rst_n <= 1'b0;
        reset_left = pick_range(1, 5);
        resets_done++;
        next_reset_at = cycle + run_cycles / (longint'(resets_planned) + 1);
        model_reset();
        chunk_valid <= '0;
        enq_valid <= '0;
      end
    end
    if (cycle - last_progress > IdleLimit) fail("watchdog: no progress");
    if (cycle > MaxCycles) fail("watchdog: cycle limit");
  end
  /* verilator lint_on BLKSEQ */

  // PAUSE BOUND
  // Age of a pause in the cycles since it rose, not counting cycles in which the host
  // holds ready low
  logic [NumPorts-1:0] start_of_port;
  logic bound_on;
  logic [NumPorts-1:0] pause_prev_q;
  int ready_count_q[NumPorts];
  int pause_age[NumPorts];

  always @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      pause_prev_q[p] <= pause[p];
      ready_count_q[p] <= pause[p] ? pause_age[p] + int'(host_ready) : 0;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      pause_age[p] = (pause[p] && pause_prev_q[p]) ? ready_count_q[p] : 0;
    end
  end

  always_comb begin
    start_of_port = '0;
    for (int s = 0; s < HostSegs; s++) begin
      if (host_valid && host_ready && host_seg[s].sop) start_of_port[host_seg[s].meta.port] = 1'b1;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_pause
    a_pause_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !bound_on)
                     start_of_port[p] && pause[p] |-> pause_age[p] <= PauseBound)
    else $error("port %0d started a packet %0d cycles after its pause rose", p, pause_age[p]);
  end

  // TESTS
  task automatic set_queue(int port, int cls, int mode, int target, int len_mode, int a, int b);
    logic [QueueW-1:0] q;
    q = QueueW'(port * NumClasses + cls);
    q_mode[q] = mode;
    q_target[q] = target;
    q_permille[q] = target;
    q_len_mode[q] = len_mode;
    q_len_a[q] = a;
    q_len_b[q] = b;
  endtask

  real weights_sum;
  logic [NumPorts-1:0][13:0] rates_run;
  logic [NumClasses-1:0][7:0] weights_run;

  function automatic bit all_delivered();
    for (int q = 0; q < NumQueues; q++) begin
      if (q_fifo[q].size() != 0) return 1'b0;
    end
    return exp_ids.size() == 0 && chunk_q.size() == 0 && !host_in_pkt;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tput1500";
    rng_state = 32'(seed) * 32'h9E37_79B9 + 32'h1234_5679;
    started = 1'b0;
    generating = 1'b0;
    cycle = 0;
    last_progress = 0;
    next_id = 1;
    directed_done = 1'b0;
    directed_hold = 0;
    max_age = 0;
    end_start_segs = 0;
    for (int q = 0; q < NumQueues; q++) begin
      q_mode[q] = 0;
      stat_bytes_q[q] = 0;
    end
    for (int p = 0; p < NumPorts; p++) run_pkts_port[p] = 0;
    for (int p = 0; p < NumPorts; p++) pause_left[p] = pick_range(20, 300);
    model_reset();

    cfg = '0;
    for (int p = 0; p < NumPorts; p++) cfg.port_rate[p] = '1;
    for (int c = 0; c < NumClasses; c++) cfg.class_weight[c] = 8'd4;
    chunk_mode = 1;
    req_delay_lo = 4;
    req_delay_hi = 4;
    pct_host_ready = 100;
    pct_req_ready = 100;
    pct_chunk_gap = 0;
    pause_toggle = 1'b0;
    check_strict = 1'b1;
    check_bound = 1'b1;
    resets_planned = 0;
    run_cycles = 12000;
    window_start = 2000;

    case (test_name)
      "tput64": begin
        chunk_mode = 0;
        for (int p = 0; p < 4; p++) set_queue(p * 3, p % NumClasses, 1, 12, 0, 64, 0);
      end
      "tput64_one": begin
        chunk_mode = 0;
        set_queue(7, 2, 1, 40, 0, 64, 0);
      end
      "seg_rule": begin
        // One port, lengths around a segment, full chunks and a host that stalls
        chunk_mode = 0;
        pct_host_ready = 90;
        set_queue(6, 3, 1, 24, 1, LaneBytes + 1, 80);
        run_cycles = 20000;
      end
      "tput1500": begin
        for (int p = 0; p < 4; p++) set_queue(p, 1, 1, 6, 0, 1500, 0);
      end
      "trickle": begin
        // One queue that is mostly empty or holds a single packet
        set_queue(4, 1, 2, 600, 0, 64, 0);
        set_queue(11, 6, 2, 30, 1, 64, 300);
        chunk_mode = 2;
        pct_host_ready = 80;
        run_cycles = 20000;
      end
      "imix": begin
        for (int p = 0; p < 6; p++) set_queue(p, p % NumClasses, 1, 8, 2, 0, 0);
      end
      "strict": begin
        // Classes 0 and 1 strict at a fraction of the bus, 2 and 3 backlogged under DWRR
        cfg.class_strict = NumClasses'(3);
        set_queue(2, 0, 2, 30, 0, 512, 0);
        set_queue(2, 1, 2, 25, 0, 1500, 0);
        set_queue(2, 2, 1, 8, 1, 64, 1500);
        set_queue(2, 3, 1, 8, 2, 0, 0);
        set_queue(9, 0, 1, 4, 0, 256, 0);
        set_queue(9, 5, 1, 4, 0, 1000, 0);
        run_cycles = 30000;
      end
      "dwrr": begin
        cfg.class_weight[0] = 8'd1;
        cfg.class_weight[1] = 8'd2;
        cfg.class_weight[2] = 8'd4;
        cfg.class_weight[3] = 8'd8;
        set_queue(5, 0, 1, 8, 0, 1500, 0);
        set_queue(5, 1, 1, 24, 0, 64, 0);
        set_queue(5, 2, 1, 8, 1, 64, 1500);
        set_queue(5, 3, 1, 8, 2, 0, 0);
        run_cycles = 150000;
        window_start = 4000;
      end
      "rates": begin
        cfg.port_rate = '0;
        cfg.port_rate[0] = 14'd512;
        cfg.port_rate[1] = 14'd1024;
        cfg.port_rate[2] = 14'd1536;
        cfg.port_rate[3] = 14'd2560;
        for (int p = 0; p < 5; p++) set_queue(p, p % NumClasses, 1, 6, 1, 64, 1500);
        run_cycles = 42000;
        window_start = 4000;
      end
      "pause": begin
        pause_toggle = 1'b1;
        pct_host_ready = 70;
        for (int p = 0; p < NumPorts; p++) set_queue(p, p % NumClasses, 1, 3, 1, 64, 1500);
        for (int p = 0; p < NumPorts; p += 3) set_queue(p, 7, 1, 3, 2, 0, 0);
        run_cycles = 40000;
      end
      "pause_mix": begin
        pause_toggle = 1'b1;
        for (int p = 0; p < 8; p++) set_queue(p, 0, 1, 3, 0, 64, 0);
        for (int p = 8; p < NumPorts; p++) set_queue(p, 1, 1, 2, 0, MaxPktBytes, 0);
        run_cycles = 40000;
      end
      "pause_jumbo": begin
        // Jumbo packets join a steady stream of 64-byte packets, and a port whose packet
        // was requested behind them is paused at once.
        set_queue(0, 0, 1, 8, 0, 64, 0);
        run_cycles = 6000;
      end
      "random", "reset": begin
        // Outside the reassembler timing that the pause bound assumes, so it is not checked.
        chunk_mode = 2;
        req_delay_lo = 1;
        req_delay_hi = 16;
        pct_host_ready = 60;
        pct_req_ready = 70;
        pct_chunk_gap = 20;
        pause_toggle = 1'b1;
        check_strict = 1'b0;
        check_bound = 1'b0;
        cfg.class_strict = NumClasses'(rand32());
        for (int c = 0; c < NumClasses; c++) cfg.class_weight[c] = 8'(rnd(6));
        for (int p = 0; p < NumPorts; p++) cfg.port_rate[p] = 14'(pick_range(256, 16383));
        for (int i = 0; i < 40; i++) begin
          set_queue(rnd(NumPorts - 1), rnd(NumClasses - 1), 1, pick_range(1, 4), 3, 0, 0);
        end
        run_cycles = 60000;
        if (test_name == "reset") resets_planned = 3;
      end
      default: fail({"unknown test ", test_name});
    endcase
    void'($value$plusargs("cycles=%d", run_cycles));
    window_end = run_cycles;
    next_reset_at = run_cycles / (longint'(resets_planned) + 1);
    bound_on = check_bound;
    $display("tb_egress_sched: test %s seed %0d", test_name, seed);

    repeat (2) @(negedge clk);
    reset_left = 3;
    started = 1'b1;
    generating = 1'b1;
    wait (cycle >= run_cycles);

    // DRAIN
    rates_run = cfg.port_rate;
    weights_run = cfg.class_weight;
    generating = 1'b0;
    pct_host_ready = 100;
    pct_req_ready = 100;
    pct_chunk_gap = 0;
    cfg.port_rate = '1;
    while (!all_delivered()) @(negedge clk);
    repeat (20) @(negedge clk);
    for (int q = 0; q < NumQueues; q++) begin
      if (q_fifo[q].size() != 0) fail($sformatf("queue %0d kept %0d packets", q, q_fifo[q].size()));
    end
    if (host_in_pkt || exp_ids.size() != 0) fail("packets not delivered");
    $display("enqueued %0d, delivered %0d, strict checks %0d", enqueued, delivered, strict_checks);
    $display("short packets %0d, two-start beats %0d, segments with an end and a start %0d",
             short_pkts, two_start_beats, end_start_segs);
    report();
    $display("TEST PASSED");
    $finish;
  end

  // RESULTS
  task automatic report();
    real cycles;
    cycles = real'(window_end - window_start);
    $display("window %0d cycles: %0.3f packets/cycle, %0.2f B/cycle", window_end - window_start,
             real'(stat_pkts) / cycles, real'(stat_bytes) / cycles);
    $display("bus use: %0.3f lanes/cycle, %0.3f beats/cycle", real'(stat_lanes) / cycles,
             real'(stat_beats) / cycles);
    case (test_name)
      "tput64", "tput64_one": begin
        if (real'(stat_pkts) / cycles < 1.98) fail("below two packets per cycle");
      end
      "tput1500": begin
        if (real'(stat_lanes) / cycles < 0.99 * HostLanes) fail("below 128 B of lanes per cycle");
      end
      "imix": begin
        if (real'(stat_bytes) / cycles < 400.0e9 / 8.0 / 575.0e6) fail("below 400 Gb/s at 575 MHz");
      end
      "strict": begin
        if (strict_checks < 1000) fail("too few requests checked");
      end
      "dwrr": begin
        weights_sum = 15.0;
        for (int c = 0; c < 4; c++) begin
          real share;
          real expect_share;
          share = real'(stat_bytes_q[5*NumClasses+c]) / real'(stat_bytes);
          expect_share = real'(weights_run[c]) / weights_sum;
          $display("class %0d weight %0d: share %0.4f, configured %0.4f", c, weights_run[c], share,
                   expect_share);
          if (share < expect_share * 0.97 || share > expect_share * 1.03) begin
            fail("DWRR share off by over 3%");
          end
        end
      end
      "rates": begin
        for (int p = 0; p < 5; p++) begin
          real rate;
          real expect_rate;
          rate = real'(stat_bytes_q[p*NumClasses+p%NumClasses]) / cycles;
          expect_rate = real'(rates_run[p]) / 64.0;
          $display("port %0d: %0.3f B/cycle, configured %0.3f", p, rate, expect_rate);
          if (p == 4 && run_pkts_port[p] != 0) fail("port with rate 0 was served");
          if (p < 4 && (rate < expect_rate * 0.98 || rate > expect_rate * 1.02)) begin
            fail("port rate off by over 2%");
          end
        end
      end
      "pause", "pause_mix", "pause_jumbo": begin
        $display("pause bound: %0d starts on paused ports, latest %0d cycles after the pause",
                 paused_starts, max_age);
        $display("pause bound: %0d cycles", PauseBound);
        if (paused_starts == 0) fail("no start on a paused port was measured");
        if (max_age > PauseBound) fail("pause bound exceeded");
      end
      "seg_rule": begin
        if (end_start_segs < 1000) fail("too few segments with an end and a start");
        if (short_pkts == 0) fail("no packet of three lanes or fewer");
      end
      "reset": begin
        if (resets_done != resets_planned) fail("resets not all done");
      end
      default: ;
    endcase
    if (test_name == "random" || test_name == "reset") begin
      if (short_pkts == 0) fail("no packet of three lanes or fewer");
    end
  endtask

endmodule
