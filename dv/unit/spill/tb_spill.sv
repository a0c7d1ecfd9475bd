// Spray scheduler and the eight link transmitters together, with links that cannot send.
module tb_spill;
  import chb_pkg::*;

  localparam int unsigned NumDests = 3;  // destinations 1 to 3, every class
  localparam int unsigned NumFlows = NumDests * NumClasses;
  // Cycles a data cell may wait, counted only while some live link could carry its class,
  // between its push and its first beat on the wire. The gap timer runs for 2,300.
  localparam int unsigned WaitBound = 300;
  localparam int unsigned TokenLimit = 5;
  localparam int unsigned LoadPct = 72;
  localparam int unsigned GapTimeout = 2300;  // resequencer gap timeout at reset

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint now = 0;

  always #1 clk = ~clk;

  // DUT PORTS
  spray_cfg_t spray_cfg;
  link_cfg_t link_cfg;
  logic [AdapterIdW-1:0] self_id = '0;
  logic elig_valid = 1'b0;
  elig_upd_t elig;
  logic [NumPlanes-1:0] mask = '1;
  logic [NumAdapters-1:0][NumPlanes-1:0] reach;
  logic [NumPlanes-1:0][NumClasses-1:0] xoff = '0;
  logic deq_valid;
  logic [VoqW-1:0] deq_voq;
  logic rsp_valid = 1'b0;
  icell_t rsp;
  logic dep_valid;
  departure_t dep;
  logic stamp_valid = 1'b0;
  stamp_t stamp;
  logic [NumPlanes-1:0] push_valid;
  txcell_t push_cell;
  logic [NumPlanes-1:0] push_ready;
  logic [NumPlanes-1:0] open;
  logic [NumPlanes-1:0] ret_valid;
  logic [NumPlanes-1:0] ret_ready;
  txcell_t [NumPlanes-1:0] ret_cell;
  logic [NumPlanes-1:0] ctrl_valid = '0;
  logic [NumPlanes-1:0] ctrl_ready;
  ctrl_cell_t ctrl_cell;
  logic [NumPlanes-1:0] tx_valid;
  logic [NumPlanes-1:0] tx_start;
  logic [NumPlanes-1:0][BeatBits-1:0] tx_data;
  logic [NumPlanes-1:0] tx_ready = '1;

  always_comb begin
    reach = '0;
    for (int d = 1; d <= NumDests; d++) reach[d] = '1;
  end

  chb_spray dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (spray_cfg),
      .self_id_i      (self_id),
      .voq_upd_valid_i(1'b0),
      .voq_upd_i      ('0),
      .elig_valid_i   (elig_valid),
      .elig_i         (elig),
      .flush_valid_i  (1'b0),
      .flush_voq_i    ('0),
      .spray_mask_i   (mask),
      .reach_i        (reach),
      .xoff_i         (xoff),
      .deq_valid_o    (deq_valid),
      .deq_voq_o      (deq_voq),
      .deq_rsp_valid_i(rsp_valid),
      .deq_rsp_i      (rsp),
      .dep_valid_o    (dep_valid),
      .dep_o          (dep),
      .stamp_valid_i  (stamp_valid),
      .stamp_i        (stamp),
      .tx_valid_o     (push_valid),
      .tx_cell_o      (push_cell),
      .tx_ready_i     (push_ready),
      .tx_open_i      (open),
      .ret_valid_i    (ret_valid),
      .ret_ready_o    (ret_ready),
      .ret_cell_i     (ret_cell)
  );

  for (genvar l = 0; l < NumPlanes; l++) begin : g_link
    chb_link_tx #(
        .LinkId(l)
    ) u_link (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .cfg_i       (link_cfg),
        .self_id_i   (self_id),
        .init_done_i (1'b1),
        .data_valid_i(push_valid[l]),
        .data_ready_o(push_ready[l]),
        .data_cell_i (push_cell),
        .ctrl_valid_i(ctrl_valid[l]),
        .ctrl_ready_o(ctrl_ready[l]),
        .ctrl_cell_i (ctrl_cell),
        .ctrl_owed_o (),
        .xoff_i      (xoff[l]),
        .plane_live_i(mask[l]),
        .gap_timeout_i(16'(GapTimeout)),
        .data_open_o (open[l]),
        .ret_valid_o (ret_valid[l]),
        .ret_ready_i (ret_ready[l]),
        .ret_cell_o  (ret_cell[l]),
        .tx_valid_o  (tx_valid[l]),
        .tx_start_o  (tx_start[l]),
        .tx_data_o   (tx_data[l]),
        .tx_ready_i  (tx_ready[l])
    );
  end

  function automatic void fail(input string msg);
    $display("ERROR at cycle %0d: %s", now, msg);
    $fatal(1, "tb_spill failed");
  endfunction

  // FLOWS, VOQ AND CREDIT MODELS
  // Every flow always holds cells and credit. A cell is known by the id in its first
  // payload word, and its sequence number is given at its departure.
  int tokens_out[NumFlows];
  int next_seq[NumFlows];
  int next_id = 0;

  typedef struct {
    longint due;
    icell_t data;
  } rsp_t;
  rsp_t rsp_q[$];

  typedef struct {
    longint due;
    int seq;
  } stamp_due_t;
  stamp_due_t stamp_q[$];

  function automatic int flow_of(input logic [VoqW-1:0] voq);
    return (int'(voq[VoqW-1:ClassW]) - 1) * NumClasses + int'(voq[ClassW-1:0]);
  endfunction

  function automatic logic [VoqW-1:0] voq_of(input int f);
    return {AdapterW'(f / NumClasses + 1), ClassW'(f % NumClasses)};
  endfunction

  // CELL RECORDS
  typedef struct {
    int flow;
    int seq;
    longint full_seq;  // not wrapped
    longint pushed;
    longint waited;  // cycles some live link could carry it
    bit started;  // first beat taken by the PCS
    bit sent;
  } cell_rec_t;
  cell_rec_t cells[int];  // by id
  int pending[$];  // ids stamped and not yet on the wire
  longint n_sent = 0;
  longint n_stamped = 0;
  longint n_handed_back = 0;
  longint n_moved = 0;  // cells that left on another link than their decision
  longint worst_wait = 0;
  int planned_link[int];  // link of each cell's first push, by id
  logic [NumPlanes-1:0] stall = '0;  // tx_ready held low
  logic [NumPlanes-1:0] hold_start = '0;  // stall from the next cell's first beat
  bit feeding = 1'b0;
  int solo = 0;  // flow of a burst
  int solo_left = 0;  // cells of the burst not yet given a token
  bit ctrl_on = 1'b1;
  bit phase_check = 1'b0;  // every cell starts 2 cycles after its push
  longint n_phase_checked = 0;
  int unsigned stall_pct = 0;
  int unsigned slow_pct[NumPlanes];  // extra ready-low chance of one link
  logic [NumPlanes-1:0][NumClasses-1:0] pushed_now = '0;  // pushes of the last cycle

  // Some live link that is not stalled and not in xoff for class c
  function automatic bit carriable(input int c);
    for (int l = 0; l < NumPlanes; l++) begin
      if (mask[l] && !stall[l] && !xoff[l][c]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // WIRE MONITOR
  logic [NumPlanes-1:0][CellBeats-1:0][BeatBits-1:0] beats;
  int beat_n[NumPlanes];
  int id_of[longint];  // cell id by destination, class and sequence number

  function automatic longint key_of(input int dest, input int cls, input int seq);
    return (longint'(dest * NumClasses + cls) << 32) | longint'(seq);
  endfunction

  function automatic cell_hdr_t hdr_of(input int l);
    return cell_hdr_t'(tx_data[l]);
  endfunction

  function automatic void wire_cell(input int l);
    cell_hdr_t hdr;
    int id;
    int f;
    hdr = cell_hdr_t'(beats[l][0]);
    if (hdr.ctype != CellData) return;
    id = int'(beats[l][1][31:0]);
    if (!cells.exists(id)) fail($sformatf("link %0d sent a data cell %0d never stamped", l, id));
    if (cells[id].sent) fail($sformatf("data cell %0d sent twice, again on link %0d", id, l));
    f = cells[id].flow;
    if ((hdr.dest != AdapterIdW'(f / NumClasses + 1)) || (int'(hdr.cls) != f % NumClasses)
        || (int'(hdr.seq) != cells[id].seq) || (int'(hdr.plane) != l)) begin
      fail($sformatf("data cell %0d on link %0d: header %p", id, l, hdr));
    end
    cells[id].sent = 1'b1;
    n_sent++;
    if (planned_link[id] != l) n_moved++;
    plane_send(l, f, cells[id].full_seq, hdr.no_evidence);
  endfunction

  // PLANES AND DESTINATION
  // Each plane delivers its cells in order after its own delay. The destination keeps
  // next expected, the stored cells and the evidence bits of every flow by the rules of
  // loss inference. No cell is lost in this bench, so an inferred loss is an error,
  // unless the cell's gap is older than the gap timeout, which may skip it anyway.
  typedef struct {
    longint due;
    int flow;
    longint seq;
    bit no_evidence;
  } flight_t;
  flight_t flight[NumPlanes][$];
  int plane_delay[NumPlanes];
  longint plane_due[NumPlanes];
  longint rx_next[NumFlows];
  longint rx_stored[NumFlows][longint];  // arrival cycle by sequence number
  logic [NumPlanes-1:0] rx_evidence[NumFlows];
  logic [NumPlanes-1:0] rx_all_evidence[NumFlows];  // flags ignored
  longint live_until[NumPlanes];  // last cycle each plane was in the mask
  longint n_arrived = 0;
  longint n_flagged = 0;
  longint n_old_inferred = 0;
  longint n_hazards = 0;  // losses the flags held back
  longint worst_gap = 0;
  bit gap_check = 1'b0;  // every gap must close within the gap timeout
  int slow_delay = 0;  // delay of a plane from the first handed-back cell pushed to it

  function automatic void plane_send(input int l, input int f, input longint seq, input bit flag);
    longint due;
    due = now + plane_delay[l];
    if (due < plane_due[l]) due = plane_due[l];
    plane_due[l] = due;
    flight[l].push_back('{due: due, flow: f, seq: seq, no_evidence: flag});
  endfunction

  // The plane's receive-live bit, kept for one gap timeout after it falls
  function automatic logic [NumPlanes-1:0] infer_mask();
    logic [NumPlanes-1:0] m;
    for (int l = 0; l < NumPlanes; l++) m[l] = mask[l] || (now - live_until[l] <= GapTimeout);
    return m;
  endfunction

  function automatic longint oldest_stored(input int f);
    longint t;
    t = now;
    foreach (rx_stored[f][s]) if (rx_stored[f][s] < t) t = rx_stored[f][s];
    return t;
  endfunction

  function automatic void arrive(input int l, input flight_t a);
    int f;
    f = a.flow;
    n_arrived++;
    if (a.no_evidence) n_flagged++;
    if (a.seq < rx_next[f]) begin
      fail($sformatf("flow %0d sequence %0d arrived on plane %0d after it was passed", f, a.seq, l));
    end
    if (rx_stored[f].exists(a.seq)) fail($sformatf("flow %0d sequence %0d arrived twice", f, a.seq));
    if (a.seq == rx_next[f]) begin
      if (rx_stored[f].size() != 0) begin
        longint gap;
        gap = now - oldest_stored(f);
        if (gap > worst_gap) worst_gap = gap;
        if (gap_check && (gap >= GapTimeout)) begin
          fail($sformatf("flow %0d sequence %0d arrived %0d cycles after a later cell, beyond the gap timeout",
                         f, a.seq, gap));
        end
      end
      rx_next[f]++;
      while (rx_stored[f].exists(rx_next[f])) begin
        rx_stored[f].delete(rx_next[f]);
        rx_next[f]++;
      end
      rx_evidence[f] = '0;
      rx_all_evidence[f] = '0;
      return;
    end
    rx_stored[f][a.seq] = now;
    if (!a.no_evidence) rx_evidence[f][l] = 1'b1;
    rx_all_evidence[f][l] = 1'b1;
    if ((infer_mask() & ~rx_all_evidence[f]) == '0 && (infer_mask() & ~rx_evidence[f]) != '0) begin
      rx_all_evidence[f] = '0;
      n_hazards++;
    end
    if ((infer_mask() != '0) && ((infer_mask() & ~rx_evidence[f]) == '0)) begin
      if (now - oldest_stored(f) < GapTimeout) begin
        fail($sformatf("flow %0d sequence %0d inferred lost by a cell on plane %0d, and it is still on its way",
                       f, rx_next[f], l));
      end
      n_old_inferred++;
    end
  endfunction

  // CYCLE
  always @(posedge clk) begin
    now++;
    if (rst_n) begin
      // Dequeue and answer
      if (deq_valid) begin
        icell_t c;
        int f;
        f = flow_of(deq_voq);
        if (f < 0 || f >= NumFlows) fail("dequeue of a flow that was never eligible");
        c = '0;
        c.voq = deq_voq;
        for (int w = 0; w < PayloadBits / 32; w++) c.payload[32*w+:32] = $urandom;
        c.payload[31:0] = next_id;
        c.pcrc = $urandom;
        c.meta.fill = 8'(PayloadBytes);
        c.meta.charge = 8'(PayloadBytes);
        next_id++;
        tokens_out[f]--;
        rsp_q.push_back('{due: now + DeqLatency, data: c});
      end
      if (dep_valid) begin
        int f;
        f = flow_of(dep.voq);
        stamp_q.push_back('{due: now + StampLatency, seq: next_seq[f]});
        cells[int'(rsp.payload[31:0])] = '{flow: f, seq: next_seq[f] % (1 << SeqW),
                                                    full_seq: next_seq[f], pushed: -1, waited: 0,
                                                    started: 1'b0, sent: 1'b0};
        id_of[key_of(f / NumClasses, f % NumClasses, next_seq[f] % (1 << SeqW))] = int'(rsp.payload[31:0]);
        next_seq[f]++;
      end

      // Pushes into the links
      pushed_now = '0;
      for (int l = 0; l < NumPlanes; l++) begin
        if (push_valid[l]) pushed_now[l][push_cell.hdr.cls[ClassW-1:0]] = 1'b1;
        if (push_valid[l]) begin
          int id;
          if (!push_ready[l]) fail($sformatf("push into full link %0d", l));
          id = int'(push_cell.payload[31:0]);
          if (!cells.exists(id)) fail($sformatf("push of unknown cell %0d", id));
          if ((cells[id].pushed >= 0) && (slow_delay != 0)) plane_delay[l] = slow_delay;
          if (cells[id].pushed < 0) begin
            cells[id].pushed = now;
            planned_link[id] = l;
            pending.push_back(id);
            n_stamped++;
          end
        end
        if (ret_valid[l] && ret_ready[l]) n_handed_back++;
      end

      // Wire
      for (int l = 0; l < NumPlanes; l++) begin
        if (tx_valid[l] && tx_ready[l]) begin
          if (tx_start[l]) beat_n[l] = 0;
          if (tx_start[l] && (hdr_of(l).ctype == CellData)) begin
            longint key;
            key = key_of(int'(hdr_of(l).dest) - 1, int'(hdr_of(l).cls), int'(hdr_of(l).seq));
            if (!id_of.exists(key)) fail($sformatf("link %0d started a data cell never stamped", l));
            cells[id_of[key]].started = 1'b1;
            if (phase_check) begin
              if (now - cells[id_of[key]].pushed != 2) begin
                fail($sformatf("data cell started on link %0d %0d cycles after its push", l,
                               now - cells[id_of[key]].pushed));
              end
              n_phase_checked++;
            end
          end
          if (beat_n[l] < CellBeats) beats[l][beat_n[l]] = tx_data[l];
          beat_n[l]++;
          if (beat_n[l] == CellBeats) begin
            wire_cell(l);
            if (hold_start[l]) begin
              stall[l] = 1'b1;
              hold_start[l] = 1'b0;
            end
          end
        end
      end

      // Arrivals at the destination
      for (int l = 0; l < NumPlanes; l++) begin
        if (mask[l]) live_until[l] = now;
        while ((flight[l].size() != 0) && (flight[l][0].due <= now)) arrive(l, flight[l].pop_front());
      end

      // Wait of every cell not yet on the wire
      for (int i = pending.size() - 1; i >= 0; i--) begin
        int id;
        id = pending[i];
        if (cells[id].started) begin
          pending.delete(i);
        end else if (carriable(cells[id].flow % NumClasses)) begin
          cells[id].waited++;
          if (cells[id].waited > worst_wait) worst_wait = cells[id].waited;
          if (cells[id].waited > WaitBound) begin
            fail($sformatf("data cell %0d of flow %0d waited %0d cycles with a link free for it (pushed at %0d on link %0d)",
                           id, cells[id].flow, cells[id].waited, cells[id].pushed, planned_link[id]));
          end
        end
      end
    end

    // DRIVERS
    rsp_valid <= 1'b0;
    if ((rsp_q.size() != 0) && (rsp_q[0].due == now + 1)) begin
      rsp_t r;
      r = rsp_q.pop_front();
      rsp_valid <= 1'b1;
      rsp <= r.data;
    end
    stamp_valid <= 1'b0;
    if ((stamp_q.size() != 0) && (stamp_q[0].due == now + 1)) begin
      stamp_due_t s;
      s = stamp_q.pop_front();
      stamp_valid <= 1'b1;
      stamp.seq <= SeqW'(s.seq);
      stamp.credit_cum <= '0;
    end
    elig_valid <= 1'b0;
    // A burst of one flow at the full rate
    if (rst_n && (solo_left > 0) && (tokens_out[solo] < TokenLimit)) begin
      elig_valid <= 1'b1;
      elig.voq <= voq_of(solo);
      elig.tokens <= 2'd1;
      tokens_out[solo]++;
      solo_left--;
    end
    // One token for a random flow in LoadPct of every 200 cycles, so every class is served
    // at 36 cells per 100 cycles against the links' 50.
    if (rst_n && feeding && (solo_left == 0) && ($urandom_range(199) < LoadPct)) begin
      int f;
      f = $urandom_range(NumFlows - 1);
      if (tokens_out[f] < TokenLimit) begin
        elig_valid <= 1'b1;
        elig.voq <= voq_of(f);
        elig.tokens <= 2'd1;
        tokens_out[f]++;
      end
    end
    for (int l = 0; l < NumPlanes; l++) begin
      if (!ctrl_valid[l] || ctrl_ready[l]) ctrl_valid[l] <= ctrl_on && ($urandom_range(99) < 3);
      tx_ready[l] <= !stall[l] && ($urandom_range(99) >= stall_pct + slow_pct[l]);
    end
  end

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Stops new cells and waits for every cell to leave.
  task automatic drain();
    int waited;
    feeding = 1'b0;
    stall = '0;
    stall_pct = 0;
    mask = '1;
    xoff = '0;
    waited = 0;
    while ((pending.size() != 0) || (rsp_q.size() != 0) || (stamp_q.size() != 0)
           || (n_sent != n_stamped)) begin
      cycles(1);
      waited++;
      if (waited > 2000) fail($sformatf("%0d data cells never left", pending.size()));
    end
    cycles(100);
    waited = 0;
    while (n_arrived != n_sent) begin
      cycles(1);
      waited++;
      if (waited > 2000) fail($sformatf("%0d data cells never reached the destination", n_sent - n_arrived));
    end
    for (int f = 0; f < NumFlows; f++) begin
      if (rx_stored[f].size() != 0) fail($sformatf("flow %0d still waits for sequence %0d", f, rx_next[f]));
      if (rx_next[f] != next_seq[f]) fail($sformatf("flow %0d released %0d of %0d cells", f, rx_next[f], next_seq[f]));
    end
    foreach (cells[id]) begin
      if (!cells[id].sent) begin
        fail($sformatf("data cell %0d of flow %0d lost (pushed at %0d on link %0d, started %0d)", id,
                       cells[id].flow, cells[id].pushed,
                       planned_link.exists(id) ? planned_link[id] : -1, cells[id].started));
      end
    end
  endtask

  // Waits until a data cell of class c starts on link l.
  task automatic wait_class_start(input int l, input int c);
    int waited;
    waited = 0;
    forever begin
      cycles(1);
      if (tx_valid[l] && tx_ready[l] && tx_start[l] && (hdr_of(l).ctype == CellData)
          && (int'(hdr_of(l).cls) == c)) break;
      waited++;
      if (waited > 5000) fail($sformatf("no cell of class %0d on link %0d", c, l));
    end
  endtask

  // TESTS
  // One class held in xoff on one link for 5,200 cycles, from the cycle after one of its
  // cells was pushed there. The link's PCS takes only half the beats before, so that the
  // cell is still queued when xoff rises.
  task automatic test_xoff_long();
    for (int round = 0; round < 3; round++) begin
      int l;
      int c;
      l = (3 * round + 1) % NumPlanes;
      cycles($urandom_range(200, 600));
      slow_pct[l] = 50;
      cycles(100);
      while (pushed_now[l] == '0) cycles(1);
      for (int k = 0; k < NumClasses; k++) if (pushed_now[l][k]) c = k;
      xoff[l][c] = 1'b1;
      slow_pct[l] = 0;
      cycles(5200);
      xoff[l][c] = 1'b0;
    end
  endtask

  // A plane leaves the spray mask with cells queued on its link, and with the first beat
  // of a data cell held by the PCS, then returns.
  task automatic test_plane_down();
    for (int round = 0; round < 4; round++) begin
      int l;
      l = (5 * round + 2) % NumPlanes;
      cycles($urandom_range(200, 600));
      // odd rounds: the next data cell's first beat held
      while (round % 2 == 1) begin
        hold_start[l] = 1'b1;
        while (!stall[l]) cycles(1);
        cycles(2);
        if (tx_valid[l] && tx_start[l] && (hdr_of(l).ctype == CellData)) break;
        stall[l] = 1'b0;
        cycles($urandom_range(1, 30));
      end
      mask[l] = 1'b0;
      cycles($urandom_range(500, 1000));
      stall[l] = 1'b0;
      mask[l] = 1'b1;
    end
  endtask

  // The PCS of one link holds ready low with a cell started.
  task automatic test_stall();
    for (int round = 0; round < 3; round++) begin
      int l;
      l = (3 * round + 4) % NumPlanes;
      cycles($urandom_range(200, 600));
      wait_class_start(l, $urandom_range(NumClasses - 1));
      cycles($urandom_range(1, 10));
      stall[l] = 1'b1;
      cycles(3000);
      stall[l] = 1'b0;
    end
  endtask

  // Every link holds one class in xoff at once, one plane leaves and another stalls, so
  // the cells of that class wait, and leave once a link can take them.
  task automatic test_all_blocked();
    for (int round = 0; round < 2; round++) begin
      int c;
      c = (3 * round + 1) % NumClasses;
      cycles($urandom_range(200, 600));
      for (int l = 0; l < NumPlanes; l++) xoff[l][c] = 1'b1;
      cycles(300);
      mask[round] = 1'b0;
      stall[round+4] = 1'b1;
      cycles(2500);
      for (int l = 0; l < NumPlanes; l++) begin
        xoff[l][c] = 1'b0;
        cycles($urandom_range(0, 40));
      end
      mask[round] = 1'b1;
      stall[round+4] = 1'b0;
    end
  endtask

  // Bursts of one flow at the full rate, with one fast plane L (40 cycles) and the others
  // at 340 cycles. Just after one of the flow's cells is pushed to L, L's class goes into
  // xoff, its PCS stalls or its plane goes down, long enough for the queued cell to be
  // handed back, and short enough for the flow's next cells to go on L again. The plane
  // that takes a handed-back cell slows to 1,140 cycles from that cell on, so the later
  // cells on the other planes and on L reach the destination first. The destination model
  // must release every cell in order with no loss inferred, and must have seen the flags
  // hold back an inference.
  task automatic test_handback(input string cause);
    longint handed;
    int rounds_handed;
    rounds_handed = 0;
    feeding = 1'b0;
    gap_check = 1'b1;
    for (int round = 0; round < 8; round++) begin
      int l;
      int c;
      int what;
      l = $urandom_range(NumPlanes - 1);
      for (int k = 0; k < NumPlanes; k++) plane_delay[k] = 340;
      plane_delay[l] = 40;
      slow_delay = 1140;
      solo = $urandom_range(NumFlows - 1);
      c = solo % NumClasses;
      solo_left = 700;
      slow_pct[l] = 50;
      cycles($urandom_range(60, 140));
      while (!pushed_now[l][c]) cycles(1);
      slow_pct[l] = 0;
      handed = n_handed_back;
      if (cause == "mixed") what = $urandom_range(2);
      else if (cause == "stall") what = 1;
      else if (cause == "down") what = 2;
      else what = 0;
      case (what)
        0: begin
          xoff[l][c] = 1'b1;
          cycles($urandom_range(80, 600));
          xoff[l][c] = 1'b0;
        end
        1: begin
          stall[l] = 1'b1;
          cycles($urandom_range(40, 600));
          stall[l] = 1'b0;
        end
        default: begin
          mask[l] = 1'b0;
          cycles($urandom_range(40, 600));
          mask[l] = 1'b1;
        end
      endcase
      if (n_handed_back != handed) rounds_handed++;
      while (solo_left != 0) cycles(1);
      cycles(2000);
      slow_delay = 0;
    end
    $display("rounds with a hand-back %0d of 8, inferences held back by flags %0d, cells flagged %0d of %0d",
             rounds_handed, n_hazards, n_flagged, n_arrived);
    if (rounds_handed < 6) fail("fewer than 6 rounds handed back a cell");
    if (n_hazards == 0) fail("no inference was held back by a flag");
  endtask

  // With no PCS stall, control cell or keepalive, every link's cell boundary follows the
  // spray's turn, and a pushed cell's first beat moves 2 cycles after its push.
  task automatic test_phase();
    phase_check = 1'b1;
    cycles(6000);
    phase_check = 1'b0;
    if (n_phase_checked < 1500) fail("fewer than 1,500 cells checked for their start");
  endtask

  string test_name;

  always @(posedge clk) if (now > 200000) fail("watchdog: test did not finish");

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "xoff_long";
    begin
      int seed;
      if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    end
    spray_cfg = '0;
    link_cfg = '0;
    link_cfg.keepalive_interval = (test_name == "phase") ? 16'd0 : 16'd300;
    link_cfg.ctrl_share = 5'd16;
    ctrl_cell = '0;
    ctrl_cell.dest = 8'd1;
    ctrl_cell.msg_count = 4'd1;
    foreach (tokens_out[f]) tokens_out[f] = 0;
    foreach (next_seq[f]) next_seq[f] = 0;
    foreach (beat_n[l]) beat_n[l] = CellBeats;
    foreach (slow_pct[l]) slow_pct[l] = 0;
    foreach (plane_delay[l]) plane_delay[l] = 0;
    foreach (plane_due[l]) plane_due[l] = 0;
    foreach (live_until[l]) live_until[l] = 0;
    foreach (rx_next[f]) rx_next[f] = 0;
    foreach (rx_evidence[f]) rx_evidence[f] = '0;
    foreach (rx_all_evidence[f]) rx_all_evidence[f] = '0;
    cycles(3);
    rst_n = 1'b1;
    cycles(10);
    // The phase run keeps the links free of stalls and control cells from reset on.
    feeding = 1'b1;
    stall_pct = (test_name == "phase") ? 0 : 5;
    ctrl_on = (test_name != "phase");
    cycles(500);
    case (test_name)
      "xoff_long": test_xoff_long();
      "plane_down": test_plane_down();
      "stall": test_stall();
      "all_blocked": test_all_blocked();
      "phase": test_phase();
      "handback_xoff": test_handback("xoff");
      "handback_stall": test_handback("stall");
      "handback_down": test_handback("down");
      "handback_mixed": test_handback("mixed");
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    $display("cells stamped %0d sent %0d, handed back %0d, left on another link %0d, longest wait %0d cycles (bound %0d)",
             n_stamped, n_sent, n_handed_back, n_moved, worst_wait, WaitBound);
    $display("destination: longest gap %0d cycles, losses inferred past the gap timeout %0d",
             worst_gap, n_old_inferred);
    if (n_sent < 1500) fail("fewer than 1,500 data cells sent");
    if ((n_moved < 3) && (test_name != "phase"))
      fail("fewer than 3 data cells left on another link than their decision");
    $display("TEST PASSED");
    $finish;
  end

endmodule
