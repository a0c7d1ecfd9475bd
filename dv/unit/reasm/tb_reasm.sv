// Reassembler unit test against an in-order resequencer model and an egress model.
module tb_reasm;
  import chb_pkg::*;
  import tb_reasm_pkg::*;

  localparam int unsigned Links = NumPlanes;
  localparam int unsigned Banks = chb_reasm_pkg::NumBanks;
  localparam int unsigned SeqMask = (1 << SeqW) - 1;
  localparam longint unsigned MaxCycles = 500_000;
  localparam int unsigned StallLimit = 20_000;

  // Rate targets: 400 Gb/s of 64 B packets, two packets a cycle in bursts, a full host bus at 1,500
  // B
  localparam real SustainedPkts = 1.36;
  localparam real BurstPkts = 2.0;
  localparam real OutBytes = 128.0;

  // Latencies stated in the reassembler note, in cycles between handshakes
  localparam int unsigned CellToArrival = 6;
  localparam int unsigned ReleaseToAnnounce = 5;
  localparam int unsigned RequestToChunk = 7;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  longint unsigned cycle = 0;

  always #5 clk_i = ~clk_i;
  always @(posedge clk_i) cycle <= cycle + 1;

  // WATCHDOG
  always @(posedge clk_i) begin
    if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", MaxCycles);
  end

  // DEVICE UNDER TEST
  logic [Links-1:0] cell_valid;
  logic [Links-1:0] cell_ready;
  rxcell_t [Links-1:0] cell_in;
  logic arr_valid;
  logic arr_ready;
  rsq_arrival_t arr;
  logic rsq_valid;
  logic rsq_ready;
  rsq_out_t rsq;
  logic [1:0] enq_valid;
  logic [1:0][QueueW-1:0] enq_queue;
  logic [NumQueues-1:0][PktLanesW-1:0] lanes_max;
  logic [1:0] req_valid;
  logic [1:0][QueueW-1:0] req_queue;
  logic req_ready;
  logic [1:0] chunk_valid;
  chunk_t [1:0] chunk;
  logic chunk_ready;
  logic [GranuleW:0] free_granules;
  logic [GranuleW:0] bank_free;
  logic init_done;
  reasm_ev_t ev;

  chb_reasm dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cell_valid_i   (cell_valid),
    .cell_ready_o   (cell_ready),
    .cell_i         (cell_in),
    .arr_valid_o    (arr_valid),
    .arr_ready_i    (arr_ready),
    .arr_o          (arr),
    .rsq_valid_i    (rsq_valid),
    .rsq_ready_o    (rsq_ready),
    .rsq_i          (rsq),
    .pkt_enq_valid_o(enq_valid),
    .pkt_enq_queue_o(enq_queue),
    .pkt_lanes_max_o(lanes_max),
    .pkt_req_valid_i(req_valid),
    .pkt_req_queue_i(req_queue),
    .pkt_req_ready_o(req_ready),
    .chunk_valid_o  (chunk_valid),
    .chunk_o        (chunk),
    .chunk_ready_i  (chunk_ready),
    .free_granules_o(free_granules),
    .bank_free_o    (bank_free),
    .init_done_o    (init_done),
    .open_valid_o   (open_valid),
    .open_o         (open_upd),
    .ev_o           (ev)
  );

  // OPEN PACKET NOTICES
  // Every packet that stays open at the end of a released cell, and every open packet
  // that ends, in the order of the model; the length left counts from that cell.
  logic open_valid;
  open_upd_t open_upd;
  open_upd_t open_exp[$];
  int open_seen = 0;

  always @(posedge clk_i) begin
    if (rst_ni && open_valid) begin
      if (open_exp.size() == 0) begin
        fail($sformatf("open notice for ctx %0d not expected", open_upd.ctx));
      end else begin
        open_upd_t e;
        e = open_exp.pop_front();
        if (open_upd.ctx != e.ctx || open_upd.open != e.open ||
            (e.open && (open_upd.credit_cum != e.credit_cum || open_upd.remaining != e.remaining))) begin
          fail($sformatf("open notice ctx %0d open %0d cum %0d left %0d, model ctx %0d open %0d cum %0d left %0d",
                         open_upd.ctx, open_upd.open, open_upd.credit_cum, open_upd.remaining,
                         e.ctx, e.open, e.credit_cum, e.remaining));
        end
        open_seen++;
      end
    end
  end

  // CONFIGURATION
  string test_name;
  int seed;
  int cfg_flows;
  int cfg_packets;
  int cfg_len_mode;  // 0 mix, 1 64 B, 2 1,500 B, 3 cell corners, 4 jumbo, 5 small, 6 65 B
  int cfg_ports;
  bit cfg_pack;
  int cfg_close_pct;
  int cfg_bad_start_pct;
  int cfg_bad_late_pct;
  int cfg_lost_pct;
  int cfg_late_pct;
  int cfg_dup_pct;
  int cfg_link_mode;  // 0 random valid, 1 one cell per 16 cycles a link, 2 back to back,
                      // 3 a cell every 16 cycles on the wire
  int cfg_link_base;  // cells use links base to base + count - 1
  int cfg_link_count;
  int cfg_link_pct;
  int cfg_arr_ready_pct;
  bit cfg_arr_coupled;  // arrivals wait while rebuild refuses the resequencer's output
  bit cfg_arr_waiting;  // arrivals wait while the resequencer's releasable items fill its queue
  int cfg_rsq_idle_pct;
  int cfg_req_pct;
  int cfg_req_two_pct;
  int cfg_chunk_pct;
  bit cfg_throttle;
  bit cfg_pair_ports;  // the two requests of a cycle go to different ports
  bit hold_release;
  bit hold_requests;
  logic [NumPorts-1:0] drain_ports;  // requests only for these ports
  bit predict_on;

  // ERRORS
  int errors = 0;

  // The first mismatch ends the test; later ones are mostly its consequences.
  function automatic void fail(string msg);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    $fatal(1, "TEST FAILED");
  endfunction

  // A rate short of its target is reported apart from the errors, by the name that the
  // known issues list, and the test goes on with its other checks.
  int misses = 0;

  function automatic void miss(string name, string msg);
    misses++;
    $display("TARGET MISS: %s at cycle %0d: %s", name, cycle, msg);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // TRAFFIC RECORDS
  cell_c cells[$];
  pkt_c pkts[$];
  int f_src[$];
  int f_cls[$];
  int f_cur[$];
  int f_used[$];
  int f_plane[$];
  int f_count[$];
  int f_next[$];
  int unsigned f_credit[$];
  int m_state[$];
  int m_open[$];
  int flow_of_ctx[int];
  int cell_at[longint];
  key_c keys[int];

  // LINKS
  int inst_cell[$];
  int link_q[Links][$];
  int link_inst[Links];
  longint unsigned link_next_ok[Links];
  int accepted[$];
  longint unsigned accepted_cycle[$];
  int pred_drop[int];  // instance to 0 admitted, 1 no buffer, 2 no handle
  int pred_free;
  int pred_handles;
  int pred_no_buffer;
  int pred_no_handle;

  // RESEQUENCER MODEL
  bit held[int];
  int held_count;
  int drop_q[$];
  rsq_out_t rsq_cur;
  bit rsq_busy;
  int rsq_rr;
  longint unsigned last_release_cycle;
  longint unsigned last_accept_cycle;
  longint unsigned last_arrival_cycle;

  // EGRESS MODEL
  int announced[NumQueues];
  int requested[NumQueues];
  int req_order[$];
  int req_bound[$];  // the queue's length bound in lanes when the request was made
  int req_bound_q[2];
  bit in_pkt;
  host_tx_meta_t cur_meta;
  byte unsigned cur_bytes[$];
  longint unsigned last_announce_cycle;
  longint unsigned last_request_cycle;
  longint unsigned first_chunk_cycle;
  bit watch_first_chunk;

  // COUNTS
  int delivered;
  longint unsigned delivered_bytes;
  int inferred_drops;
  int total_no_buffer;
  int total_no_handle;
  int ev_no_buffer;
  int ev_no_handle;
  int ev_bad;
  int ev_gap;
  int exp_bad;
  int exp_gap;
  longint unsigned last_progress;

  // COVERAGE OF THE CELL CORNERS
  int cov_four_starts;
  int cov_end_last_byte;
  int cov_header_only;
  int cov_straddle;
  int cov_bad_start;
  int cov_bad_late;
  int cov_lost;
  int cov_late;
  int cov_dup;
  int cov_resets;
  int cov_two_chunks;
  int cov_two_requests_same;
  int cov_gap_header_only;
  int cov_deep_packets;

  // MODEL STATES OF A CONTEXT
  localparam int StIdle = 0;
  localparam int StOpen = 1;
  localparam int StSkip = 2;
  localparam int StDrain = 3;

  // TRAFFIC GENERATION

  function automatic int new_flow(int src, int cls);
    int f;
    f = f_src.size();
    f_src.push_back(src);
    f_cls.push_back(cls);
    f_cur.push_back(-1);
    f_used.push_back(0);
    f_plane.push_back(cfg_link_base + $urandom_range(cfg_link_count - 1));
    f_count.push_back(0);
    f_next.push_back(0);
    f_credit.push_back($urandom());
    m_state.push_back(StIdle);
    m_open.push_back(-1);
    flow_of_ctx[src*NumClasses+cls] = f;
    return f;
  endfunction

  function automatic void make_flows(int n);
    int used_ctx[int];
    for (int i = 0; i < n; i++) begin
      int src;
      int cls;
      do begin
        src = $urandom_range(NumAdapters - 1);
        cls = $urandom_range(NumClasses - 1);
      end while (used_ctx.exists(
        src * NumClasses + cls
      ));
      used_ctx[src*NumClasses+cls] = 1;
      void'(new_flow(src, cls));
    end
  endfunction

  function automatic void open_cell(int f, int cont_pkt);
    cell_c c;
    c = new();
    c.id = cells.size();
    c.flow = f;
    c.index = f_count[f];
    f_count[f]++;
    c.plane = f_plane[f];
    f_plane[f] = cfg_link_base + (f_plane[f] + 1 - cfg_link_base) % cfg_link_count;
    // One cell in three flagged, without drawing on the random stream
    c.no_evidence = (c.id % 3 == 1);
    c.first_offset = OffsetNone;
    c.cont_bytes = 0;
    c.cont_pkt = cont_pkt;
    c.handle = -1;
    for (int b = 0; b < PayloadBytes; b++) c.payload[b] = 8'($urandom());
    cells.push_back(c);
    cell_at[longint'(f) * 65536 + c.index] = c.id;
    f_cur[f] = c.id;
    f_used[f] = 0;
  endfunction

  function automatic void enqueue_instance(int cell_id, int link);
    inst_cell.push_back(cell_id);
    link_q[link].push_back(inst_cell.size() - 1);
  endfunction

  function automatic void close_cell(int f);
    cell_c c;
    int charge;
    c = cells[f_cur[f]];
    c.fill = f_used[f];
    charge = c.fill - IchBytes * c.starts.size();
    f_credit[f] += charge;
    c.credit_cum = f_credit[f];
    c.need = 0;
    foreach (c.piece_bytes[i]) c.need += (c.piece_bytes[i] + GranuleBytes - 1) / GranuleBytes;
    if (c.starts.size() == 4) cov_four_starts++;
    f_cur[f] = -1;

    // Fate on the fabric
    if (chance(cfg_lost_pct)) begin
      c.lost = 1'b1;
      cov_lost++;
    end else if (chance(cfg_late_pct)) begin
      c.late = 1'b1;
      c.copies = 1;
      cov_late++;
    end else if (chance(cfg_dup_pct)) begin
      c.copies = 2;
      enqueue_instance(c.id, c.plane);
      enqueue_instance(c.id, $urandom_range(Links - 1));
      cov_dup++;
    end else begin
      c.copies = 1;
      enqueue_instance(c.id, c.plane);
    end
  endfunction

  function automatic int pick_len(int f);
    int at;
    int room;
    int cell_bytes;
    int header;
    int shortest;
    cell_bytes = PayloadBytes;
    header = IchBytes;
    shortest = MinPktBytes;
    at = (f_cur[f] < 0 || cell_bytes - f_used[f] < header) ? 0 : f_used[f];
    room = cell_bytes - at - header;
    case (cfg_len_mode)
      1: return 64;
      2: return 1500;
      3: begin
        int k;
        int len;
        k = $urandom_range(5);
        // End on the last byte, leave room for a header alone, or leave a short header piece
        if (k == 0) len = room;
        else if (k == 1) len = room - header;
        else if (k == 2) len = room - header - 1 - int'($urandom_range(6));
        else len = shortest + int'($urandom_range(12));
        while (len < shortest) len += cell_bytes;
        return len;
      end
      4: return 1500 + int'($urandom_range(MaxPktBytes - 1500));
      5: return 64 + int'($urandom_range(136));
      6: return 65;
      default: begin
        int k;
        k = $urandom_range(19);
        if (k < 4) return 64;
        if (k < 6) return 65;
        if (k < 8) return 237;
        if (k < 11) return 1500;
        if (k == 11) return 1500 + int'($urandom_range(MaxPktBytes - 1500));
        return 64 + int'($urandom_range(600));
      end
    endcase
  endfunction

  function automatic void add_packet(int f, int len, int port, bit bad_start, bit bad_late);
    pkt_c p;
    cell_c c;
    int remaining;
    int offset;
    int key;
    logic [63:0] ich;
    p = new();
    p.id = pkts.size();
    p.flow = f;
    p.port = port;
    p.len = len;
    p.bad_start = bad_start;
    p.status = PktPending;
    p.data = new[len];
    foreach (p.data[i]) p.data[i] = 8'($urandom());
    key = (f * NumPorts) + port;
    p.key = key;
    pkts.push_back(p);
    if (!keys.exists(key)) keys[key] = new();
    keys[key].pkts.push_back(p.id);

    // Header, never split over two cells
    if (f_cur[f] >= 0 && PayloadBytes - f_used[f] < IchBytes) close_cell(f);
    if (f_cur[f] < 0) open_cell(f, -1);
    c = cells[f_cur[f]];
    if (c.first_offset == OffsetNone) c.first_offset = f_used[f];
    ich = '0;
    ich[LenW-1:0] = LenW'(len);
    ich[LenW+:PortW] = PortW'(port);
    ich[LenW+PortW+:ClassIdW] = ClassIdW'(f_cls[f]);
    ich[LenW+PortW+ClassIdW] = bad_start;
    for (int b = 0; b < IchBytes; b++) c.payload[f_used[f]+b] = ich[8*b+:8];
    f_used[f] += IchBytes;
    c.starts.push_back(p.id);
    c.piece_bytes.push_back(0);
    p.cells.push_back(c.id);
    if (f_used[f] == PayloadBytes && len > 0) cov_header_only++;

    // Data, continuing into new cells of the flow
    remaining = len;
    offset = 0;
    while (remaining > 0) begin
      int n;
      if (f_used[f] == PayloadBytes) begin
        close_cell(f);
        open_cell(f, p.id);
        c = cells[f_cur[f]];
        c.piece_bytes.push_back(0);
        p.cells.push_back(c.id);
      end
      n = (remaining < PayloadBytes - f_used[f]) ? remaining : PayloadBytes - f_used[f];
      for (int b = 0; b < n; b++) c.payload[f_used[f]+b] = p.data[offset+b];
      f_used[f] += n;
      offset += n;
      remaining -= n;
      begin
        int last;
        last = c.piece_bytes.size() - 1;
        c.piece_bytes[last] = c.piece_bytes[last] + n;
      end
      if (c.cont_pkt == p.id && c.starts.size() == 0) c.cont_bytes += n;
    end
    p.last_cell = c.id;
    if (p.cells.size() > 1) cov_straddle++;
    if (f_used[f] == PayloadBytes) cov_end_last_byte++;
    if (bad_start) cov_bad_start++;

    // A late error is flagged on one of the cells the packet continues into, usually its last
    if (bad_late && p.cells.size() > 1 && !bad_start) begin
      int at;
      at = chance(50) ? p.cells.size() - 1 : 1 + int'($urandom_range(p.cells.size() - 2));
      p.bad_late = 1'b1;
      cells[p.cells[at]].cont_bad = 1'b1;
      cov_bad_late++;
    end

    if (!cfg_pack || f_used[f] == PayloadBytes || chance(cfg_close_pct)) close_cell(f);
  endfunction

  function automatic void generate_traffic(int packets_per_flow, int first_flow = 0);
    int order[$];
    for (int f = first_flow; f < f_src.size(); f++) begin
      for (int i = 0; i < packets_per_flow; i++) order.push_back(f);
    end
    order.shuffle();
    foreach (order[i]) begin
      int f;
      f = order[i];
      add_packet(f, pick_len(f), $urandom_range(cfg_ports - 1), chance(cfg_bad_start_pct), chance(
                 cfg_bad_late_pct));
    end
    for (int f = 0; f < f_src.size(); f++) if (f_cur[f] >= 0) close_cell(f);
  endfunction

  function automatic rxcell_t make_rxcell(cell_c c);
    rxcell_t x;
    x = '0;
    x.hdr.ctype = CellData;
    x.hdr.src = AdapterIdW'(f_src[c.flow]);
    x.hdr.cls = ClassIdW'(f_cls[c.flow]);
    x.hdr.seq = SeqW'(c.index & SeqMask);
    x.hdr.plane = PlaneIdW'(c.plane);
    x.hdr.no_evidence = c.no_evidence;
    x.hdr.first_offset = 8'(c.first_offset);
    x.hdr.fill = 8'(c.fill);
    x.hdr.cont_bad = c.cont_bad;
    x.hdr.credit_cum = c.credit_cum;
    for (int b = 0; b < PayloadBytes; b++) x.payload[8*b+:8] = c.payload[b];
    return x;
  endfunction

  // LINK DRIVERS

  function automatic int handles_in_use();
    return held_count + accepted.size();
  endfunction

  // Every link with a cell waiting offers it in the first cycle after a reset
  bit offer_first = 1'b0;

  function automatic bit may_start(int l);
    if (offer_first) return 1'b1;
    if (cfg_throttle && (free_granules < 96 || handles_in_use() > int'(CellHandles) - 32))
      return 1'b0;
    case (cfg_link_mode)
      1, 3: return (cycle >= link_next_ok[l]);
      2: return 1'b1;
      default: return chance(cfg_link_pct);
    endcase
  endfunction

  function automatic void predict_admission(int inst);
    cell_c c;
    c = cells[inst_cell[inst]];
    if (c.need > pred_free) begin
      pred_drop[inst] = 1;
      pred_no_buffer++;
    end else if (pred_handles == 0) begin
      pred_drop[inst] = 2;
      pred_no_handle++;
    end else begin
      pred_drop[inst] = 0;
      pred_free -= c.need;
      pred_handles--;
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cell_valid <= '0;
      for (int l = 0; l < Links; l++) link_inst[l] = -1;
    end else begin
      for (int l = 0; l < Links; l++) begin
        if (cell_valid[l] && cell_ready[l]) begin
          accepted.push_back(link_inst[l]);
          accepted_cycle.push_back(cycle);
          last_accept_cycle = cycle;
          if (predict_on) predict_admission(link_inst[l]);
          link_inst[l] = -1;
          cell_valid[l] <= 1'b0;
          if (cfg_link_mode != 3) link_next_ok[l] = cycle + CellBeats - 1 + $urandom_range(2);
          last_progress = cycle;
        end
        if (link_inst[l] < 0 && link_q[l].size() > 0 && may_start(l)) begin
          link_inst[l] = link_q[l].pop_front();
          cell_in[l] <= make_rxcell(cells[inst_cell[link_inst[l]]]);
          cell_valid[l] <= 1'b1;
          if (cfg_link_mode == 3) link_next_ok[l] = cycle + CellBeats;
        end
      end
    end
  end

  // ROUND ROBIN OVER THE LINKS
  // A cell offered on a link is taken before the writer takes a cell from every other link.
  int passed_over[Links];

  always @(posedge clk_i) begin
    for (int l = 0; l < Links; l++) begin
      if (!rst_ni || !cell_valid[l] || cell_ready[l]) begin
        passed_over[l] = 0;
      end else if ((cell_valid & cell_ready) != '0) begin
        passed_over[l]++;
        if (passed_over[l] > Links - 1) begin
          fail($sformatf("link %0d passed over by %0d cells of other links", l, passed_over[l]));
        end
      end
    end
  end

  // WRITER'S TURN
  // A link receiver holds two data cells, so a cell must be taken by its 16th cycle of valid
  // or a later cell on its link is lost (link note, section Receive buffer).
  localparam int unsigned TurnLimit = 16;
  int unsigned turn_age[Links];
  int unsigned turn_max = 0;
  int unsigned turn_late = 0;
  bit turn_check = 1'b0;

  always @(posedge clk_i) begin
    for (int l = 0; l < Links; l++) begin
      if (!rst_ni || !cell_valid[l]) begin
        turn_age[l] = 0;
      end else begin
        turn_age[l]++;
        if (turn_age[l] > turn_max) turn_max = turn_age[l];
        if (cell_ready[l]) begin
          if (turn_age[l] > TurnLimit) turn_late++;
          turn_age[l] = 0;
        end
      end
    end
  end

  // SPLIT WRITES
  // A cell whose granules find fewer usable banks than they need is written over more than one
  // cycle. The bank counts are watched for the smallest one seen.
  int unsigned split_cycles;
  int unsigned split_cells;
  int unsigned write_cycles;
  int unsigned write_cycles_max;
  int unsigned least_count;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      write_cycles = 0;
    end else begin
      if (dut.u_writer.writing) begin
        write_cycles++;
        if (write_cycles > write_cycles_max) write_cycles_max = write_cycles;
        if ((dut.u_writer.pending & ~dut.u_writer.written) != '0) begin
          split_cycles++;
          if (!dut.u_writer.c_started_q) split_cells++;
        end
      end
      if (dut.u_writer.c_done) write_cycles = 0;
      for (int b = 0; b < Banks; b++) begin
        if (int'(dut.u_buffer.bank_count[b]) < least_count)
          least_count = int'(dut.u_buffer.bank_count[b]);
      end
    end
  end

  task automatic clear_split();
    split_cycles = 0;
    split_cells = 0;
    write_cycles_max = 0;
    least_count = chb_reasm_pkg::BankWords;
  endtask

  // ARRIVALS
  // Coupled arrivals follow the resequencer, which stops taking arrivals while its eight-entry
  // output queue could overflow. Every arrival adds an item and every operation that rebuild
  // takes removes one. Arrivals held back from release are stored and add none.
  localparam int unsigned RsqOutDepth = 8;
  int unsigned rsq_fill;
  int unsigned rsq_refused;
  int unsigned rsq_refused_max;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rsq_fill = 0;
      rsq_refused = 0;
    end else begin
      if (arr_valid && arr_ready && !hold_release) rsq_fill++;
      if (rsq_valid && rsq_ready && rsq_fill > 0) rsq_fill--;
      rsq_refused = (rsq_valid && !rsq_ready) ? rsq_refused + 1 : 0;
      if (rsq_refused > rsq_refused_max) rsq_refused_max = rsq_refused;
    end
  end

  // Items the resequencer could have queued for rebuild: the operation offered, drops, and
  // every flow's cells in order from its next expected that are stored or dead.
  function automatic int items_waiting();
    int n;
    n = int'(rsq_busy) + drop_q.size();
    for (int f = 0; f < f_src.size(); f++) begin
      for (int k = f_next[f]; k < f_count[f] && k < f_next[f] + RsqOutDepth; k++) begin
        cell_c c;
        c = cells[cell_at[longint'(f)*65536+k]];
        if (!(c.stored || cell_dead(c))) break;
        n++;
      end
    end
    return n;
  endfunction

  function automatic void infer_drop(int inst);
    cell_c c;
    c = cells[inst_cell[inst]];
    c.dropped++;
    inferred_drops++;
    if (predict_on && pred_drop[inst] == 0)
      fail($sformatf("cell %0d dropped but predicted admitted", c.id));
  endfunction

  function automatic void take_arrival(rsq_arrival_t a);
    int f;
    int k;
    cell_c c;
    if (!flow_of_ctx.exists(int'(a.ctx))) begin
      fail($sformatf("arrival for unknown context %0d", a.ctx));
      return;
    end
    f = flow_of_ctx[int'(a.ctx)];
    k = -1;
    foreach (accepted[i]) begin
      cell_c x;
      x = cells[inst_cell[accepted[i]]];
      if (x.flow == f && (x.index & SeqMask) == int'(a.seq)) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      fail($sformatf("arrival ctx %0d seq %0d matches no cell in the writer", a.ctx, a.seq));
      return;
    end
    for (int i = 0; i < k; i++) begin
      infer_drop(accepted.pop_front());
      void'(accepted_cycle.pop_front());
    end
    c = cells[inst_cell[accepted[0]]];
    if (predict_on && pred_drop[accepted[0]] != 0)
      fail($sformatf("cell %0d admitted but predicted dropped", c.id));
    void'(accepted.pop_front());
    void'(accepted_cycle.pop_front());
    if (int'(a.plane) != (c.plane % NumPlanes))
      fail($sformatf("arrival plane %0d, cell %0d", a.plane, c.plane));
    if (a.credit_cum != c.credit_cum) fail("arrival credit_cum differs from the cell header");
    if (a.no_evidence != c.no_evidence) fail("arrival no_evidence differs from the cell header");
    if (held.exists(int'(a.handle))) fail($sformatf("handle %0d handed out twice", a.handle));
    held[int'(a.handle)] = 1'b1;
    held_count++;
    last_arrival_cycle = cycle;
    if (c.index < f_next[f] || c.stored || c.released || c.dead) begin
      drop_q.push_back(int'(a.handle));
    end else begin
      c.stored = 1'b1;
      c.handle = int'(a.handle);
    end
    last_progress = cycle;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      arr_ready <= 1'b0;
    end else begin
      if (arr_valid && arr_ready) take_arrival(arr);
      arr_ready <= chance(cfg_arr_ready_pct) && !(cfg_arr_coupled && rsq_fill + 1 >= RsqOutDepth)
          && !(cfg_arr_waiting && items_waiting() + 1 >= RsqOutDepth);
      // Cells the writer never passed on were dropped in it
      if (!arr_valid && accepted.size() > 0 && cycle - accepted_cycle[0] > 300) begin
        infer_drop(accepted.pop_front());
        void'(accepted_cycle.pop_front());
      end
    end
  end

  // RESEQUENCER MODEL

  function automatic bit cell_dead(cell_c c);
    return c.lost || c.late || (c.copies > 0 && c.dropped == c.copies);
  endfunction

  function automatic bit pick_op(output rsq_out_t op);
    op = '0;
    if (drop_q.size() > 0 && chance(50)) begin
      op.kind = RsqDrop;
      op.handle = HandleW'(drop_q.pop_front());
      return 1'b1;
    end
    for (int i = 0; i < f_src.size(); i++) begin
      int f;
      f = (rsq_rr + i) % f_src.size();
      if (f_next[f] < f_count[f]) begin
        cell_c c;
        c = cells[cell_at[longint'(f)*65536+f_next[f]]];
        if (c.stored || cell_dead(c)) begin
          op.kind = c.stored ? RsqRelease : RsqGap;
          op.ctx = CtxW'(f_src[f] * NumClasses + f_cls[f]);
          op.handle = c.stored ? HandleW'(c.handle) : '0;
          op.credit_cum = c.credit_cum;
          rsq_rr = f + 1;
          return 1'b1;
        end
      end
    end
    if (drop_q.size() > 0) begin
      op.kind = RsqDrop;
      op.handle = HandleW'(drop_q.pop_front());
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit pkt_bad(pkt_c p);
    return p.bad_start || p.bad_late;
  endfunction

  function automatic void mark_expected(pkt_c p);
    foreach (p.cells[i]) begin
      if (!cells[p.cells[i]].released)
        fail($sformatf("model completes packet %0d with cell unreleased", p.id));
    end
    p.status = PktExpected;
  endfunction

  function automatic void discard(int id);
    if (id >= 0 && pkts[id].status == PktPending) pkts[id].status = PktDiscarded;
  endfunction

  // Discard rules applied to the cell stream, independent of the design
  function automatic void model_gap(int f);
    if (m_state[f] == StOpen) begin
      pkt_c p;
      cell_c first;
      open_exp.push_back('{ctx: CtxW'(f_src[f] * NumClasses + f_cls[f]), open: 1'b0,
                           credit_cum: '0, remaining: '0});
      p = pkts[m_open[f]];
      first = cells[p.cells[0]];
      if (first.piece_bytes[first.piece_bytes.size()-1] == 0 && p.cells.size() > 1 &&
          cells[p.cells[1]].dead && !cells[p.cells[1]].released)
        cov_gap_header_only++;
      exp_gap++;
      discard(m_open[f]);
    end
    m_state[f] = StSkip;
  endfunction

  function automatic void model_release(int f, cell_c c);
    bit boundary;
    bit was_open;
    bit opened;
    open_upd_t notice;
    boundary = (c.first_offset != OffsetNone);
    was_open = (m_state[f] == StOpen);
    opened = 1'b0;
    notice = '{ctx: CtxW'(f_src[f] * NumClasses + f_cls[f]), open: 1'b0, credit_cum: '0,
               remaining: '0};
    case (m_state[f])
      StOpen: begin
        pkt_c p;
        p = pkts[m_open[f]];
        if (c.cont_pkt != p.id)
          fail($sformatf("model: cell %0d does not continue packet %0d", c.id, p.id));
        if (p.last_cell == c.id) begin
          if (pkt_bad(p)) begin
            exp_bad++;
            discard(p.id);
          end else begin
            mark_expected(p);
          end
          m_state[f] = StIdle;
        end
      end
      StSkip: begin
        if (c.cont_bytes > 0) begin
          exp_gap++;
          discard(c.cont_pkt);
          m_state[f] = boundary ? StIdle : StDrain;
        end else begin
          m_state[f] = boundary ? StIdle : StSkip;
        end
      end
      StDrain: begin
        discard(c.cont_pkt);
        if (boundary) m_state[f] = StIdle;
      end
      default: begin
        if (c.cont_bytes > 0) fail($sformatf("model: cell %0d continues nothing", c.id));
      end
    endcase
    foreach (c.starts[i]) begin
      pkt_c p;
      p = pkts[c.starts[i]];
      if (p.last_cell == c.id) begin
        if (pkt_bad(p)) begin
          exp_bad++;
          discard(p.id);
        end else begin
          mark_expected(p);
        end
        m_state[f] = StIdle;
      end else begin
        m_state[f] = StOpen;
        m_open[f] = p.id;
        opened = 1'b1;
        notice.open = 1'b1;
        notice.credit_cum = 32'(c.credit_cum);
        notice.remaining = LenW'(p.len - c.piece_bytes[c.piece_bytes.size()-1]);
      end
    end
    if (opened || (was_open && m_state[f] != StOpen)) open_exp.push_back(notice);
  endfunction

  function automatic void apply_rsq(rsq_out_t op);
    int f;
    cell_c c;
    if (op.kind == RsqDrop) begin
      held.delete(int'(op.handle));
      held_count--;
      return;
    end
    f = flow_of_ctx[int'(op.ctx)];
    c = cells[cell_at[longint'(f) * 65536 + f_next[f]]];
    f_next[f]++;
    if (op.kind == RsqRelease) begin
      c.released = 1'b1;
      c.stored = 1'b0;
      held.delete(int'(op.handle));
      held_count--;
      last_release_cycle = cycle;
      model_release(f, c);
    end else begin
      c.dead = 1'b1;
      if (c.late) enqueue_instance(c.id, $urandom_range(Links - 1));
      model_gap(f);
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rsq_valid <= 1'b0;
      rsq_busy = 1'b0;
    end else begin
      if (rsq_valid && rsq_ready) begin
        apply_rsq(rsq_cur);
        rsq_valid <= 1'b0;
        rsq_busy = 1'b0;
        last_progress = cycle;
      end
      if (!rsq_busy && !hold_release && !chance(cfg_rsq_idle_pct)) begin
        rsq_out_t op;
        if (pick_op(op)) begin
          rsq_cur = op;
          rsq <= op;
          rsq_valid <= 1'b1;
          rsq_busy = 1'b1;
        end
      end
    end
  end

  // EGRESS MODEL

  function automatic int pick_queue(int skip_port = -1);
    int start;
    start = $urandom_range(NumQueues - 1);
    for (int i = 0; i < NumQueues; i++) begin
      int q;
      q = (start + i) % NumQueues;
      if (!drain_ports[q/NumClasses] || q / NumClasses == skip_port) continue;
      if (announced[q] > requested[q]) return q;
    end
    return -1;
  endfunction

  function automatic bit has_dead_cell(pkt_c p);
    foreach (p.cells[i]) if (cells[p.cells[i]].dead) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_packet(host_tx_meta_t meta, byte unsigned bytes[$]);
    int q;
    int f;
    int key;
    pkt_c p;
    if (req_order.size() == 0) begin
      fail("packet delivered without a request");
      return;
    end
    q = req_order.pop_front();
    if ((int'(meta.len) + LaneBytes - 1) / LaneBytes > req_bound.pop_front()) begin
      fail($sformatf("packet of %0d bytes in queue %0d is over the bound given at its request",
                     meta.len, q));
    end
    if (q != int'(meta.port) * NumClasses + int'(meta.cls)) begin
      fail($sformatf(
           "packet of queue %0d delivered for a request of queue %0d",
           int'(meta.port) * NumClasses + int'(meta.cls),
           q
           ));
    end
    if (bytes.size() != int'(meta.len))
      fail($sformatf("packet of %0d bytes, meta says %0d", bytes.size(), meta.len));
    if (!flow_of_ctx.exists(int'(meta.src) * NumClasses + int'(meta.cls))) begin
      fail($sformatf("packet from unknown flow src %0d cls %0d", meta.src, meta.cls));
      return;
    end
    f = flow_of_ctx[int'(meta.src) * NumClasses + int'(meta.cls)];
    key = f * NumPorts + int'(meta.port);
    if (!keys.exists(key)) begin
      fail("packet for a port the flow never used");
      return;
    end
    while (keys[key].pkts.size() > 0) begin
      p = pkts[keys[key].pkts[0]];
      if (p.status == PktDiscarded || (p.status == PktPending && has_dead_cell(p)))
        void'(keys[key].pkts.pop_front());
      else break;
    end
    if (keys[key].pkts.size() == 0) begin
      fail("packet delivered beyond the flow's expected packets");
      return;
    end
    p = pkts[keys[key].pkts.pop_front()];
    if (p.status != PktExpected) begin
      fail($sformatf(
           "packet %0d delivered in state %s (out of order or should be discarded)",
           p.id,
           p.status.name()
           ));
      return;
    end
    if (p.len != bytes.size()) begin
      fail($sformatf("packet %0d: %0d bytes expected, %0d delivered", p.id, p.len, bytes.size()));
      return;
    end
    foreach (p.data[i]) begin
      if (p.data[i] != bytes[i]) begin
        fail($sformatf("packet %0d byte %0d: expected %02x, got %02x", p.id, i, p.data[i], bytes[i]
             ));
        return;
      end
    end
    p.status = PktDelivered;
    p.done_cycle = cycle;
    delivered++;
    delivered_bytes += p.len;
  endfunction

  function automatic void take_chunk(chunk_t c);
    if (!in_pkt) begin
      if (!c.sop) fail("chunk without sop outside a packet");
      in_pkt = 1'b1;
      cur_meta = c.meta;
      cur_bytes.delete();
      if (watch_first_chunk) begin
        first_chunk_cycle = cycle;
        watch_first_chunk = 1'b0;
      end
    end else if (c.sop) begin
      fail("sop inside a packet");
    end
    if (c.bytes == 0 || c.bytes > GranuleBytes) fail($sformatf("chunk of %0d bytes", c.bytes));
    for (int b = 0; b < int'(c.bytes); b++) cur_bytes.push_back(c.data[8*b+:8]);
    if (c.eop) begin
      in_pkt = 1'b0;
      check_packet(cur_meta, cur_bytes);
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      req_valid <= '0;
      chunk_ready <= 1'b0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (enq_valid[l]) begin
          announced[enq_queue[l]]++;
          last_announce_cycle = cycle;
        end
      end

      if (req_valid != '0 && req_ready) begin
        req_order.push_back(int'(req_queue[0]));
        req_bound.push_back(req_bound_q[0]);
        if (req_valid[1]) begin
          req_order.push_back(int'(req_queue[1]));
          req_bound.push_back(req_bound_q[1]);
        end
        last_request_cycle = cycle;
        req_valid <= '0;
        last_progress = cycle;
      end
      if ((req_valid == '0 || req_ready) && !hold_requests && chance(cfg_req_pct)) begin
        int q0;
        int q1;
        q0 = pick_queue();
        if (q0 >= 0) begin
          requested[q0]++;
          req_bound_q[0] = int'(lanes_max[q0]);
          req_queue[0] <= QueueW'(q0);
          req_valid <= 2'b01;
          if (chance(cfg_req_two_pct)) begin
            if (cfg_pair_ports) q1 = pick_queue(q0 / NumClasses);
            else q1 = (announced[q0] > requested[q0] && chance(50)) ? q0 : pick_queue();
            if (q1 >= 0) begin
              if (q1 == q0) cov_two_requests_same++;
              requested[q1]++;
              req_bound_q[1] = int'(lanes_max[q1]);
              req_queue[1] <= QueueW'(q1);
              req_valid <= 2'b11;
            end
          end
        end
      end

      if (chunk_ready && chunk_valid[0]) begin
        take_chunk(chunk[0]);
        if (chunk_valid[1]) begin
          take_chunk(chunk[1]);
          cov_two_chunks++;
        end
        last_progress = cycle;
      end
      if (chunk_valid[1] && !chunk_valid[0]) fail("chunk lane 1 valid without lane 0");
      chunk_ready <= chance(cfg_chunk_pct);
    end
  end

  // EVENT COUNTS AND RESET BEHAVIOUR
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (cell_ready != '0 || rsq_ready || req_ready) fail("a port is ready while in reset");
    end else begin
      ev_no_buffer += int'(ev.no_buffer);
      ev_no_handle += int'(ev.no_handle);
      ev_bad += int'(ev.bad_discard);
      ev_gap += int'(ev.gap_discard);
    end
  end

  // PHASES

  task automatic clear_models();
    cells.delete();
    pkts.delete();
    f_src.delete();
    f_cls.delete();
    f_cur.delete();
    f_used.delete();
    f_plane.delete();
    f_count.delete();
    f_next.delete();
    f_credit.delete();
    m_state.delete();
    m_open.delete();
    open_exp.delete();
    flow_of_ctx.delete();
    cell_at.delete();
    keys.delete();
    inst_cell.delete();
    for (int l = 0; l < Links; l++) begin
      link_q[l].delete();
      link_inst[l] = -1;
      link_next_ok[l] = 0;
    end
    accepted.delete();
    accepted_cycle.delete();
    pred_drop.delete();
    held.delete();
    held_count = 0;
    drop_q.delete();
    rsq_busy = 1'b0;
    rsq_rr = 0;
    for (int q = 0; q < NumQueues; q++) begin
      announced[q] = 0;
      requested[q] = 0;
    end
    req_order.delete();
    req_bound.delete();
    in_pkt = 1'b0;
    clear_counts();
  endtask

  task automatic clear_counts();
    delivered = 0;
    delivered_bytes = 0;
    inferred_drops = 0;
    ev_no_buffer = 0;
    ev_no_handle = 0;
    ev_bad = 0;
    ev_gap = 0;
    exp_bad = 0;
    exp_gap = 0;
  endtask

  task automatic do_reset(int hold_cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (hold_cycles) @(posedge clk_i);
    clear_models();
    @(negedge clk_i);
    rst_ni = 1'b1;
    @(posedge clk_i);
    #1;
    if (free_granules != (GranuleW + 1)'(EgressGranules)) fail("free count not full after reset");
    last_progress = cycle;
  endtask

  function automatic bit all_resolved();
    foreach (cells[i]) begin
      cell_c c;
      c = cells[i];
      if (!c.released && !c.dead) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int pending_announced();
    int n = 0;
    for (int q = 0; q < NumQueues; q++) n += announced[q] - requested[q];
    return n;
  endfunction

  function automatic bit links_idle();
    for (int l = 0; l < Links; l++) if (link_q[l].size() > 0 || link_inst[l] >= 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit quiet();
    return links_idle() && accepted.size() == 0 && held_count == 0 && drop_q.size() == 0 &&
           !rsq_busy && all_resolved() && pending_announced() == 0 && req_order.size() == 0 &&
           req_valid == '0 && !in_pkt && chunk_valid == '0;
  endfunction

  task automatic wait_until_quiet(string what);
    longint unsigned start;
    start = cycle;
    while (!quiet() || free_granules != (GranuleW + 1)'(EgressGranules)) begin
      @(posedge clk_i);
      if (cycle - last_progress > StallLimit) begin
        $display(
          "stall: links_idle %0d accepted %0d held %0d drops %0d resolved %0d announced-left %0d reqs %0d free %0d",
          links_idle(), accepted.size(), held_count, drop_q.size(), all_resolved(),
          pending_announced(), req_order.size(), free_granules);
        $fatal(1, "no progress for %0d cycles while %s", StallLimit, what);
      end
      if (cycle > MaxCycles) $fatal(1, "watchdog: cycle limit while %s", what);
    end
    // A few more cycles so that late counter events land
    repeat (8) @(posedge clk_i);
  endtask

  task automatic check_phase(string what);
    int missing;
    missing = 0;
    foreach (keys[k]) begin
      foreach (keys[k].pkts[i]) begin
        pkt_c p;
        p = pkts[keys[k].pkts[i]];
        if (p.status == PktExpected) missing++;
        if (p.status == PktPending && !has_dead_cell(p))
          fail($sformatf("packet %0d never resolved", p.id));
      end
    end
    if (missing != 0) fail($sformatf("%s: %0d packets expected but not delivered", what, missing));
    if (ev_bad != exp_bad)
      fail($sformatf("%s: bad_discard counted %0d, expected %0d", what, ev_bad, exp_bad));
    if (ev_gap != exp_gap)
      fail($sformatf("%s: gap_discard counted %0d, expected %0d", what, ev_gap, exp_gap));
    if (ev_no_buffer + ev_no_handle != inferred_drops) begin
      fail($sformatf(
           "%s: %0d cells dropped in the writer, %0d counted",
           what,
           inferred_drops,
           ev_no_buffer + ev_no_handle
           ));
    end
    if (free_granules != (GranuleW + 1)'(EgressGranules))
      fail($sformatf("%s: free granules %0d when idle", what, free_granules));
    $display(
      "%s: %0d packets delivered (%0d bytes), bad %0d, gap %0d, writer drops %0d (buffer %0d, handle %0d)",
      what, delivered, delivered_bytes, ev_bad, ev_gap, inferred_drops, ev_no_buffer, ev_no_handle);
  endtask

  task automatic set_defaults();
    cfg_flows = 10;
    cfg_packets = 400;
    cfg_len_mode = 0;
    cfg_ports = NumPorts;
    cfg_pack = 1'b1;
    cfg_close_pct = 10;
    cfg_bad_start_pct = 0;
    cfg_bad_late_pct = 0;
    cfg_lost_pct = 0;
    cfg_late_pct = 0;
    cfg_dup_pct = 0;
    cfg_link_mode = 0;
    cfg_link_base = 0;
    cfg_link_count = Links;
    cfg_link_pct = 40;
    cfg_arr_ready_pct = 80;
    cfg_arr_coupled = 1'b0;
    cfg_arr_waiting = 1'b0;
    cfg_rsq_idle_pct = 20;
    cfg_req_pct = 70;
    cfg_req_two_pct = 50;
    cfg_chunk_pct = 75;
    cfg_throttle = 1'b1;
    cfg_pair_ports = 1'b0;
    hold_release = 1'b0;
    hold_requests = 1'b0;
    drain_ports = '1;
    predict_on = 1'b0;
  endtask

  // Backpressure and pacing drawn from the seed, for the functional runs
  task automatic draw_handshakes();
    cfg_link_pct = 15 + $urandom_range(85);
    cfg_arr_ready_pct = 30 + $urandom_range(70);
    cfg_rsq_idle_pct = $urandom_range(50);
    cfg_req_pct = 30 + $urandom_range(70);
    cfg_req_two_pct = $urandom_range(100);
    cfg_chunk_pct = 25 + $urandom_range(75);
    $display(
      "handshakes: link %0d%%, arrival ready %0d%%, resequencer idle %0d%%, requests %0d%% (pairs %0d%%), chunk ready %0d%%",
      cfg_link_pct, cfg_arr_ready_pct, cfg_rsq_idle_pct, cfg_req_pct, cfg_req_two_pct,
      cfg_chunk_pct);
  endtask

  task automatic run_traffic(string what);
    make_flows(cfg_flows);
    generate_traffic(cfg_packets);
    wait_until_quiet(what);
    check_phase(what);
  endtask

  // Traffic with resets at random points. The next traffic is queued while reset is held, so the
  // first cycle after reset already offers cells.
  task automatic run_with_reset(string what, int resets);
    make_flows(cfg_flows);
    generate_traffic(cfg_packets);
    for (int r = 0; r < resets; r++) begin
      int after;
      after = 200 + $urandom_range(3000);
      repeat (after) @(posedge clk_i);
      $display("%s: reset after %0d cycles, %0d packets delivered", what, after, delivered);
      cov_resets++;
      @(negedge clk_i);
      rst_ni = 1'b0;
      repeat (3 + $urandom_range(5)) @(posedge clk_i);
      clear_models();
      make_flows(cfg_flows);
      generate_traffic(cfg_packets);
      offer_first = 1'b1;
      @(negedge clk_i);
      rst_ni = 1'b1;
      @(posedge clk_i);
      #1;
      offer_first = 1'b0;
      if (free_granules != (GranuleW + 1)'(EgressGranules)) fail("free count not full after reset");
      if (cell_valid == '0) fail("no cell offered in the first cycle after reset");
      last_progress = cycle;
    end
    wait_until_quiet(what);
    check_phase(what);
  endtask

  // Fill the buffer with releases held, compare every admission with the prediction, then release.
  // The second round fills a buffer whose free lists have already recycled granules.
  task automatic run_exhaust(string what);
    for (int round = 0; round < 2; round++) begin
      longint unsigned start;
      int first;
      pred_free = EgressGranules;
      pred_handles = CellHandles;
      pred_no_buffer = 0;
      pred_no_handle = 0;
      predict_on = 1'b1;
      hold_release = 1'b1;
      cfg_throttle = 1'b0;
      first = f_src.size();
      make_flows(cfg_flows);
      generate_traffic(cfg_packets, first);
      start = cycle;
      while (!links_idle() || accepted.size() > 0) begin
        @(posedge clk_i);
        if (cycle - start > 200_000) $fatal(1, "watchdog: exhaustion fill did not finish");
      end
      repeat (8) @(posedge clk_i);
      if (ev_no_buffer != pred_no_buffer || ev_no_handle != pred_no_handle) begin
        fail($sformatf(
             "%s: drops buffer %0d handle %0d, predicted %0d and %0d",
             what,
             ev_no_buffer,
             ev_no_handle,
             pred_no_buffer,
             pred_no_handle
             ));
      end
      if (int'(free_granules) != pred_free) begin
        fail($sformatf("%s: free %0d, predicted %0d", what, free_granules, pred_free));
      end
      $display("%s round %0d: filled with %0d granules free, drops buffer %0d handle %0d", what,
               round, free_granules, ev_no_buffer, ev_no_handle);
      predict_on = 1'b0;
      hold_release = 1'b0;
      last_progress = cycle;
      wait_until_quiet(what);
      check_phase(what);
      total_no_buffer += ev_no_buffer;
      total_no_handle += ev_no_handle;
      clear_counts();
    end
  endtask

  // Offer more than the unit can take and count what leaves in a window.
  task automatic run_rate(string what, output real pkts_per_cycle, output real bytes_per_cycle);
    int d0;
    longint unsigned b0;
    longint unsigned c0;
    make_flows(cfg_flows);
    generate_traffic(cfg_packets);
    repeat (3000) @(posedge clk_i);
    d0 = delivered;
    b0 = delivered_bytes;
    c0 = cycle;
    repeat (6000) @(posedge clk_i);
    pkts_per_cycle = real'(delivered - d0) / real'(cycle - c0);
    bytes_per_cycle = real'(delivered_bytes - b0) / real'(cycle - c0);
    $display("%s: %0.3f packets and %0.1f bytes a cycle over %0d cycles", what, pkts_per_cycle,
             bytes_per_cycle, cycle - c0);
    wait_until_quiet(what);
    check_phase(what);
  endtask

  // Every cell released and rebuilt. Rebuild works through the intake queue after the last
  // release is taken.
  task automatic wait_filled(string what);
    while (!(links_idle() && accepted.size() == 0 && held_count == 0 && all_resolved())) begin
      @(posedge clk_i);
      if (cycle - last_progress > StallLimit) $fatal(1, "no progress while filling for %s", what);
    end
    while (dut.u_intake.out_valid_o) @(posedge clk_i);
    repeat (20) @(posedge clk_i);
  endtask

  // Let the queues fill with requests held, then read them out as fast as the reader goes.
  task automatic run_drain(string what, output real pkts_per_cycle, output real bytes_per_cycle);
    longint unsigned c0;
    int total;
    hold_requests = 1'b1;
    make_flows(cfg_flows);
    generate_traffic(cfg_packets);
    wait_filled(what);
    total = pending_announced();
    hold_requests = 1'b0;
    c0 = cycle;
    while (delivered < total) begin
      @(posedge clk_i);
      if (cycle - last_progress > StallLimit) $fatal(1, "no progress while draining for %s", what);
    end
    pkts_per_cycle = real'(total) / real'(cycle - c0);
    bytes_per_cycle = real'(delivered_bytes) / real'(cycle - c0);
    $display("%s: %0d packets drained in %0d cycles: %0.3f packets and %0.1f bytes a cycle", what,
             total, cycle - c0, pkts_per_cycle, bytes_per_cycle);
    wait_until_quiet(what);
    check_phase(what);
  endtask

  // Deep queues: a few queues are filled while requests are held, then drained at a random pace.
  // Several rounds take more blocks than ever start free, so blocks are recycled.
  task automatic run_deep_queues(string what, int rounds);
    for (int round = 0; round < rounds; round++) begin
      int first;
      longint unsigned start;
      hold_requests = 1'b1;
      first = f_src.size();
      make_flows((round == 0) ? 1 : cfg_flows);
      generate_traffic((round == 0) ? 4 * cfg_packets : cfg_packets, first);
      start = cycle;
      wait_filled(what);
      $display("%s round %0d: %0d packets waiting after %0d cycles", what, round,
               pending_announced(), cycle - start);
      cov_deep_packets += pending_announced();
      hold_requests = 1'b0;
      last_progress = cycle;
      wait_until_quiet(what);
      check_phase(what);
      clear_counts();
    end
  endtask

  // Every link offers its cells back to back while the writer's turn is measured.
  task automatic check_turn(string what, int cells_offered, int least_cells);
    $display("%s: %0d cells offered, writer's turn at most %0d cycles of valid, %0d cells past %0d",
             what, cells_offered, turn_max, turn_late, TurnLimit);
    if (cells_offered < least_cells)
      fail($sformatf("%s: only %0d cells offered, the case was not reached", what, cells_offered));
    if (turn_late != 0)
      fail($sformatf("%s: %0d cells taken after their %0dth cycle of valid", what, turn_late,
                     TurnLimit));
  endtask

  function automatic int need_from(int first_cell);
    int n = 0;
    for (int i = first_cell; i < cells.size(); i++) n += cells[i].need;
    return n;
  endfunction

  // Fill the buffer from one link with one-granule cells whose port steps with the bank, so that
  // each port's packets sit in one bank, and leave left_per_bank granules free in every bank.
  task automatic fill_by_bank(string what, int left_per_bank, output int fill);
    int f;
    cfg_pack = 1'b0;
    cfg_close_pct = 0;
    cfg_link_mode = 2;
    cfg_link_base = 0;
    cfg_link_count = 1;
    cfg_arr_ready_pct = 100;
    cfg_rsq_idle_pct = 0;
    cfg_req_pct = 100;
    cfg_req_two_pct = 100;
    cfg_chunk_pct = 100;
    cfg_throttle = 1'b0;
    hold_requests = 1'b1;
    fill = EgressGranules - Banks * left_per_bank;
    f = new_flow(0, 0);
    for (int i = 0; i < fill; i++) add_packet(f, MinPktBytes, i % Banks, 1'b0, 1'b0);
    wait_filled(what);
  endtask

  // Read out the packets of one port
  task automatic drain_one_port(string what, int port, int packets);
    drain_ports = '0;
    drain_ports[port] = 1'b1;
    hold_requests = 1'b0;
    while (delivered < packets) begin
      @(posedge clk_i);
      if (cycle - last_progress > StallLimit) $fatal(1, "no progress while draining for %s", what);
    end
    hold_requests = 1'b1;
    repeat (20) @(posedge clk_i);
  endtask

  // Granules of the cells from first_cell on, the open ones included
  function automatic int need_open(int first_cell);
    int n = 0;
    for (int i = first_cell; i < cells.size(); i++) begin
      foreach (cells[i].piece_bytes[p]) begin
        n += (cells[i].piece_bytes[p] + GranuleBytes - 1) / GranuleBytes;
      end
    end
    return n;
  endfunction

  // Packed 64-byte packets, one flow a link, to ports 1 to 7 until their cells hold budget
  // granules. A packet adds at most two granules, one in the cell it starts in and one in the
  // next.
  task automatic offer_packed(int budget, output int first_cell);
    int flows[Links];
    int k;
    cfg_pack = 1'b1;
    cfg_link_mode = 2;
    cfg_link_count = Links;
    first_cell = cells.size();
    for (int l = 0; l < Links; l++) flows[l] = new_flow(1 + l, 1);
    k = 0;
    while (need_open(first_cell) + 2 <= budget) begin
      add_packet(flows[k % Links], MinPktBytes, 1 + $urandom_range(Banks - 2), 1'b0, 1'b0);
      k++;
    end
    turn_max = 0;
    turn_late = 0;
    clear_split();
    for (int l = 0; l < Links; l++) if (f_cur[flows[l]] >= 0) close_cell(flows[l]);
  endtask

  task automatic wait_offered(string what);
    while (!(links_idle() && accepted.size() == 0)) begin
      @(posedge clk_i);
      if (cycle - last_progress > StallLimit) $fatal(1, "no progress while offering for %s", what);
    end
  endtask

  task automatic report_split(string what);
    $display("%s: %0d cells written over more than one cycle in %0d cycles, longest write %0d",
             what, split_cells, split_cycles, write_cycles_max);
    $display("%s: smallest bank count %0d", what, least_count);
  endtask

  // Fill the buffer with the ports following the banks, drain the packets of port 0, and then
  // offer packed cells on every link up to the credit figure. The free granules then sit mostly
  // in one bank.
  task automatic run_crowded(string what);
    localparam int unsigned LeftPerBank = 40;
    int fill;
    int first_cell;
    int budget;
    int flows[Links];
    int k;
    fill_by_bank(what, LeftPerBank, fill);
    drain_one_port(what, 0, (fill + Banks - 1) / Banks);
    budget = int'(bank_free);
    $display("%s: %0d granules free, credit figure %0d", what, free_granules, budget);

    // Offer up to the credit figure
    cfg_pack = 1'b1;
    cfg_link_mode = 2;
    cfg_link_count = Links;
    first_cell = cells.size();
    for (int l = 0; l < Links; l++) flows[l] = new_flow(1 + l, 1);
    k = 0;
    while (need_from(first_cell) + int'(Links * chb_reasm_pkg::MaxCellGranules) <= budget) begin
      add_packet(flows[k % Links], MinPktBytes, 1 + $urandom_range(Banks - 2), 1'b0, 1'b0);
      k++;
    end
    turn_max = 0;
    turn_late = 0;
    clear_split();
    for (int l = 0; l < Links; l++) if (f_cur[flows[l]] >= 0) close_cell(flows[l]);
    $display("%s: %0d cells of %0d granules offered", what, cells.size() - first_cell,
             need_from(first_cell));
    wait_offered(what);
    check_turn(what, cells.size() - first_cell, 24);
    report_split(what);
    if (split_cycles != 0) fail($sformatf("%s: a cell within the credit figure was split", what));

    drain_ports = '1;
    hold_requests = 1'b0;
    wait_until_quiet(what);
    check_phase(what);
  endtask

  // Every bank is left with the same free granules, and packed cells are offered on every link
  // up to the credit figure while the packets of ports 1 and 2 are read out. Reads keep banks 1
  // and 2 busy, so the cells go to the six other banks, which credit counts at one granule of the
  // smallest bank for every six. No cell may find too few usable banks.
  task automatic run_split_credit(string what);
    localparam int unsigned LeftPerBank = 40;
    int fill;
    int first_cell;
    int budget;
    fill_by_bank(what, LeftPerBank, fill);
    budget = int'(bank_free);
    $display("%s: %0d granules free, credit figure %0d", what, free_granules, budget);
    drain_ports = '0;
    drain_ports[1] = 1'b1;
    drain_ports[2] = 1'b1;
    cfg_pair_ports = 1'b1;
    hold_requests = 1'b0;
    offer_packed(budget, first_cell);
    $display("%s: %0d cells of %0d granules offered", what, cells.size() - first_cell,
             need_from(first_cell));
    if (need_from(first_cell) > budget)
      fail($sformatf("%s: more offered than credit allows", what));
    wait_offered(what);
    check_turn(what, cells.size() - first_cell, 24);
    report_split(what);
    if (split_cycles != 0) fail($sformatf("%s: a cell within the credit figure was split", what));

    drain_ports = '1;
    wait_until_quiet(what);
    check_phase(what);
  endtask

  // Cells beyond the credit figure, as after a failed credit loop. Every bank but bank 0 is left
  // with two free granules, so packed cells soon find bank 0 alone usable and are written over
  // several cycles. Every cell must be admitted and its packets delivered whole and in order.
  task automatic run_split_beyond(string what, int granules);
    localparam int unsigned LeftPerBank = 2;
    int fill;
    int first_cell;
    fill_by_bank(what, LeftPerBank, fill);
    drain_one_port(what, 0, (fill + Banks - 1) / Banks);
    $display("%s: %0d granules free, credit figure %0d", what, free_granules, bank_free);
    pred_free = int'(free_granules);
    pred_handles = int'(CellHandles) - handles_in_use();
    pred_no_buffer = 0;
    pred_no_handle = 0;
    predict_on = 1'b1;
    offer_packed(granules, first_cell);
    $display("%s: %0d cells of %0d granules offered", what, cells.size() - first_cell,
             need_from(first_cell));
    if (need_from(first_cell) > pred_free) fail($sformatf("%s: more offered than is free", what));
    wait_offered(what);
    repeat (8) @(posedge clk_i);
    predict_on = 1'b0;
    $display("%s: %0d cells offered, writer's turn at most %0d cycles of valid", what,
             cells.size() - first_cell, turn_max);
    report_split(what);
    if (split_cells == 0) fail($sformatf("%s: no cell was written over more than one cycle", what));
    if (ev_no_buffer + ev_no_handle != 0) fail($sformatf("%s: cells dropped in the writer", what));

    drain_ports = '1;
    hold_requests = 1'b0;
    wait_until_quiet(what);
    check_phase(what);
  endtask

  // Many contexts hold an open packet of several cells when a gap cuts each of them, so rebuild
  // sends more chain discards at once than the reclaim queues hold, while every link offers cells
  // at its cell rate. Cells of bad packets released at the same time discard more single pieces
  // than the piece engine returns.
  task automatic run_cut_chains(string what, int cut);
    int first_flow;
    cfg_pack = 1'b1;
    cfg_close_pct = 0;
    cfg_link_mode = 2;
    cfg_arr_ready_pct = 100;
    cfg_arr_coupled = 1'b1;
    cfg_rsq_idle_pct = 0;
    cfg_req_pct = 100;
    cfg_req_two_pct = 100;
    cfg_chunk_pct = 100;
    hold_release = 1'b1;

    // Open packets, each cut by the loss of its last cell
    for (int i = 0; i < cut; i++) begin
      int f;
      f = new_flow(i, 1);
      add_packet(f, 1500, $urandom_range(NumPorts - 1), 1'b0, 1'b0);
      cfg_lost_pct = 100;
      close_cell(f);
      cfg_lost_pct = 0;
    end

    // Cells of bad packets only, released back to back behind the cut packets
    for (int i = 0; i < Links; i++) begin
      int f;
      f = new_flow(cut + Links + i, 3);
      for (int k = 0; k < 24; k++) begin
        add_packet(f, MinPktBytes, $urandom_range(NumPorts - 1), 1'b1, 1'b0);
      end
      if (f_cur[f] >= 0) close_cell(f);
    end
    while (!(links_idle() && accepted.size() == 0)) begin
      @(posedge clk_i);
      if (cycle - last_progress > StallLimit) $fatal(1, "no progress while cutting for %s", what);
    end
    repeat (20) @(posedge clk_i);

    // Traffic at the cell rate while the cut packets are discarded. Half of its packets are
    // bad, so single pieces are discarded faster than the piece engine returns them.
    cfg_link_mode = 1;
    cfg_len_mode = 1;
    cfg_bad_start_pct = 50;
    first_flow = f_src.size();
    for (int l = 0; l < Links; l++) void'(new_flow(cut + l, 2));
    generate_traffic(120, first_flow);
    turn_max = 0;
    turn_late = 0;
    rsq_refused_max = 0;
    hold_release = 1'b0;
    wait_until_quiet(what);
    check_phase(what);
    if (ev_gap < cut) fail($sformatf("%s: %0d gap discards, %0d packets cut", what, ev_gap, cut));
    $display("%s: rebuild refused the resequencer for at most %0d cycles", what, rsq_refused_max);
    check_turn(what, cells.size(), cut);
  endtask

  // Three sources send packed 64- or 65-byte packets in every class to every port, so cells
  // carry three or four packets, and all eight links deliver a cell every 16 cycles on the
  // wire. Arrivals wait while the items the resequencer could queue fill its output queue.
  task automatic run_turn_packed(string what, int len);
    real pps;
    real bps;
    cfg_len_mode = (len == 64) ? 1 : 6;
    cfg_pack = 1'b1;
    cfg_close_pct = 0;
    cfg_ports = NumPorts;
    cfg_packets = 800;
    cfg_link_mode = 3;
    cfg_arr_ready_pct = 100;
    cfg_arr_waiting = 1'b1;
    cfg_rsq_idle_pct = 0;
    cfg_req_pct = 100;
    cfg_req_two_pct = 100;
    cfg_chunk_pct = 100;
    for (int src = 1; src <= 3; src++) begin
      for (int cls = 0; cls < NumClasses; cls++) void'(new_flow(src, cls));
    end
    generate_traffic(cfg_packets);
    turn_max = 0;
    turn_late = 0;
    rsq_refused_max = 0;
    repeat (2000) @(posedge clk_i);
    begin
      int d0;
      longint unsigned c0;
      d0 = delivered;
      c0 = cycle;
      repeat (8000) @(posedge clk_i);
      pps = real'(delivered - d0) / real'(cycle - c0);
    end
    $display("%s: %0.3f packets a cycle, the resequencer's items refused for at most %0d cycles",
             what, pps, rsq_refused_max);
    wait_until_quiet(what);
    check_phase(what);
    check_turn(what, cells.size(), 4000);
    if (rsq_refused_max != 0)
      fail($sformatf("%s: the resequencer's items were refused for %0d cycles", what, rsq_refused_max));
    if (pps < SustainedPkts)
      fail($sformatf("%s: %0.3f packets a cycle, below %0.2f", what, pps, SustainedPkts));
  endtask

  task automatic run_latency();
    longint unsigned rel;
    longint unsigned req;
    int lens[2] = '{64, 1500};
    cfg_rsq_idle_pct = 0;
    cfg_arr_ready_pct = 100;
    cfg_chunk_pct = 100;
    cfg_req_pct = 100;
    cfg_req_two_pct = 0;
    cfg_link_mode = 2;
    foreach (lens[i]) begin
      hold_requests = 1'b1;
      make_flows(1);
      add_packet(f_src.size() - 1, lens[i], 3, 1'b0, 1'b0);
      if (f_cur[f_src.size()-1] >= 0) close_cell(f_src.size() - 1);
      while (!all_resolved()) @(posedge clk_i);
      rel = last_release_cycle;
      if (lens[i] == 64 && last_arrival_cycle - last_accept_cycle != CellToArrival) begin
        fail($sformatf(
             "cell to arrival took %0d cycles, stated %0d",
             last_arrival_cycle - last_accept_cycle,
             CellToArrival
             ));
      end
      while (pending_announced() == 0) @(posedge clk_i);
      if (last_announce_cycle - rel != ReleaseToAnnounce) begin
        fail($sformatf(
             "%0d B: release to announcement took %0d cycles, stated %0d",
             lens[i],
             last_announce_cycle - rel,
             ReleaseToAnnounce
             ));
      end
      repeat (5) @(posedge clk_i);
      watch_first_chunk = 1'b1;
      hold_requests = 1'b0;
      while (watch_first_chunk) @(posedge clk_i);
      req = last_request_cycle;
      if (first_chunk_cycle - req != RequestToChunk) begin
        fail($sformatf(
             "%0d B: request to first chunk took %0d cycles, stated %0d",
             lens[i],
             first_chunk_cycle - req,
             RequestToChunk
             ));
      end
      $display(
        "latency %0d B: cell to arrival %0d, release to announcement %0d, request to first chunk %0d",
        lens[i], last_arrival_cycle - last_accept_cycle, last_announce_cycle - rel,
        first_chunk_cycle - req);
      wait_until_quiet("latency");
      check_phase("latency");
      do_reset(2);
    end
  endtask

  // MAIN

  initial begin
    real pps;
    real bps;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_reasm: test %s seed %0d, %0d granules, %0d handles", test_name, seed,
             EgressGranules, CellHandles);
    set_defaults();
    clear_models();
    #1 rst_ni = 1'b0;
    do_reset(5);

    case (test_name)
      "basic": begin
        draw_handshakes();
        cfg_bad_start_pct = 2;
        cfg_bad_late_pct = 2;
        cfg_lost_pct = 1;
        cfg_dup_pct = 1;
        run_traffic("basic");
      end
      "corners": begin
        draw_handshakes();
        cfg_len_mode = 3;
        cfg_flows = 8;
        cfg_packets = 800;
        cfg_close_pct = 0;
        run_traffic("corners");
        if (cov_four_starts == 0 || cov_end_last_byte == 0 || cov_header_only == 0 || cov_straddle == 0)
          fail("corners: a cell corner was not generated");
      end
      "nopack": begin
        draw_handshakes();
        cfg_pack = 1'b0;
        cfg_len_mode = 5;
        run_traffic("nopack");
      end
      "jumbo": begin
        draw_handshakes();
        cfg_len_mode = 4;
        cfg_flows = 4;
        cfg_packets = 20;
        cfg_bad_late_pct = 10;
        run_traffic("jumbo");
      end
      "bad": begin
        draw_handshakes();
        cfg_bad_start_pct = 15;
        cfg_bad_late_pct = 15;
        run_traffic("bad");
        if (cov_bad_start == 0 || cov_bad_late == 0)
          fail("bad: both kinds of bad packet were not generated");
      end
      "gaps": begin
        draw_handshakes();
        cfg_lost_pct = 4;
        cfg_late_pct = 3;
        cfg_dup_pct = 3;
        cfg_bad_late_pct = 5;
        run_traffic("gaps");
        if (cov_lost == 0 || cov_late == 0 || cov_dup == 0)
          fail("gaps: a fabric fault was not generated");
      end
      "gaps_corners": begin
        draw_handshakes();
        cfg_len_mode = 3;
        cfg_close_pct = 0;
        cfg_lost_pct = 6;
        cfg_late_pct = 2;
        cfg_dup_pct = 2;
        run_traffic("gaps_corners");
        if (cov_gap_header_only == 0)
          fail("gaps_corners: no gap hit a packet whose header was alone in its cell");
      end
      "exhaust_buffer": begin
        cfg_len_mode = 5;
        cfg_flows = 8;
        cfg_packets = 300;
        run_exhaust("exhaust_buffer");
        if (total_no_buffer == 0) fail("exhaust_buffer: the buffer never ran out");
      end
      "exhaust_handle": begin
        cfg_pack = 1'b0;
        cfg_len_mode = 1;
        cfg_flows = 8;
        cfg_packets = 160;
        run_exhaust("exhaust_handle");
        if (total_no_handle == 0) fail("exhaust_handle: the handles never ran out");
      end
      "reset": begin
        draw_handshakes();
        cfg_bad_late_pct = 3;
        cfg_lost_pct = 2;
        cfg_dup_pct = 2;
        run_with_reset("reset", 3);
      end
      "perf64": begin
        cfg_len_mode = 1;
        cfg_flows = 16;
        cfg_packets = 2200;
        cfg_close_pct = 0;
        cfg_link_mode = 1;
        cfg_arr_ready_pct = 100;
        cfg_rsq_idle_pct = 0;
        cfg_req_pct = 100;
        cfg_req_two_pct = 100;
        cfg_chunk_pct = 100;
        run_rate("perf64 sustained", pps, bps);
        if (pps < SustainedPkts)
          miss("sustained_rate", $sformatf("64 B: %0.3f packets a cycle, below %0.2f", pps, SustainedPkts));
      end
      "perf64_burst", "perf64_burst_nopack": begin
        cfg_len_mode = 1;
        cfg_pack = (test_name == "perf64_burst");
        cfg_flows = 16;
        cfg_packets = cfg_pack ? 60 : 50;
        cfg_close_pct = 0;
        cfg_arr_ready_pct = 100;
        cfg_rsq_idle_pct = 0;
        cfg_req_pct = 100;
        cfg_req_two_pct = 100;
        cfg_chunk_pct = 100;
        run_drain(test_name, pps, bps);
        if (pps < BurstPkts)
          miss("burst_rate", $sformatf("64 B burst: %0.3f packets a cycle, below %0.2f", pps, BurstPkts));
      end
      "turn64", "turn1500": begin
        // Every link at its cell rate with nothing held behind the unit
        cfg_len_mode = (test_name == "turn64") ? 1 : 2;
        cfg_flows = (test_name == "turn64") ? 16 : 8;
        cfg_packets = (test_name == "turn64") ? 2200 : 300;
        cfg_close_pct = 0;
        cfg_link_mode = (test_name == "turn64") ? 1 : 2;
        cfg_arr_ready_pct = 100;
        cfg_rsq_idle_pct = 0;
        cfg_req_pct = 100;
        cfg_req_two_pct = 100;
        cfg_chunk_pct = 100;
        turn_max = 0;
        turn_late = 0;
        run_rate(test_name, pps, bps);
        $display("%s: writer's turn at most %0d cycles of valid, %0d cells past %0d", test_name,
                 turn_max, turn_late, TurnLimit);
        if (turn_late != 0)
          fail($sformatf("%0d cells taken after their %0dth cycle of valid", turn_late, TurnLimit));
      end
      "perf1500": begin
        cfg_len_mode = 2;
        cfg_flows = 8;
        cfg_packets = 300;
        cfg_close_pct = 0;
        cfg_link_mode = 2;
        cfg_arr_ready_pct = 100;
        cfg_rsq_idle_pct = 0;
        cfg_req_pct = 100;
        cfg_req_two_pct = 100;
        cfg_chunk_pct = 100;
        run_rate("perf1500 sustained", pps, bps);
        if (bps < OutBytes)
          miss("byte_rate", $sformatf("1,500 B: %0.1f bytes a cycle, below %0.0f", bps, OutBytes));
        do_reset(2);
        cfg_packets = 12;
        run_drain("perf1500 burst", pps, bps);
        if (bps < OutBytes)
          miss("byte_rate", $sformatf("1,500 B burst: %0.1f bytes a cycle, below %0.0f", bps, OutBytes));
      end
      "queues": begin
        draw_handshakes();
        cfg_pack = 1'b0;
        cfg_len_mode = 1;
        cfg_flows = 4;
        cfg_ports = 2;
        cfg_packets = 350;
        run_deep_queues("queues", 5);
        if (cov_deep_packets < 5000) fail("queues: the queues never got deep");
      end
      "two_links": begin
        // Two neighbouring links offer cells back to back, so each pick is between them.
        cfg_link_mode = 2;
        cfg_link_base = 2;
        cfg_link_count = 2;
        cfg_flows = 4;
        cfg_packets = 200;
        cfg_arr_ready_pct = 100;
        cfg_rsq_idle_pct = 0;
        cfg_req_pct = 100;
        cfg_chunk_pct = 100;
        run_traffic("two_links");
      end
      // A cell ends an open packet, holds three whole packets and the start of a fourth, and
      // comes late, so the resequencer drops it after its gap and all five pieces go back.
      "five_pieces": begin
        int dropped_five;
        draw_handshakes();
        cfg_close_pct = 0;
        cfg_flows = 4;
        make_flows(cfg_flows);
        for (int f = 0; f < cfg_flows; f++) begin
          add_packet(f, PayloadBytes - IchBytes + 4, $urandom_range(cfg_ports - 1), 1'b0, 1'b0);
          for (int k = 0; k < 3; k++) add_packet(f, MinPktBytes, $urandom_range(cfg_ports - 1), 1'b0, 1'b0);
          cfg_late_pct = 100;
          add_packet(f, MinPktBytes, $urandom_range(cfg_ports - 1), 1'b0, 1'b0);
          cfg_late_pct = 0;
        end
        generate_traffic(40);
        wait_until_quiet("five_pieces");
        check_phase("five_pieces");
        dropped_five = 0;
        foreach (cells[i]) begin
          if (cells[i].late && cells[i].cont_bytes != 0 && cells[i].starts.size() == 4)
            dropped_five++;
        end
        $display("five_pieces: %0d late cells of a continuing piece and four starts", dropped_five);
        if (dropped_five != cfg_flows) fail("five_pieces: the late cells were not all generated");
      end
      "crowded": run_crowded("crowded");
      "split_credit": run_split_credit("split_credit");
      "split_beyond": run_split_beyond("split_beyond", 96);
      "cut_chains": run_cut_chains("cut_chains", 48);
      "turn_packed": run_turn_packed("turn_packed", 64);
      "turn_packed_65": run_turn_packed("turn_packed_65", 65);
      "latency": run_latency();
      default:   $fatal(1, "unknown test %s", test_name);
    endcase

    $display(
      "coverage: four starts %0d, end on last byte %0d, header alone %0d, straddles %0d, bad start %0d, bad late %0d",
      cov_four_starts, cov_end_last_byte, cov_header_only, cov_straddle, cov_bad_start,
      cov_bad_late);
    $display(
      "coverage: lost %0d, late %0d, duplicate %0d, resets %0d, two chunks %0d, two requests same queue %0d, gap after header alone %0d",
      cov_lost, cov_late, cov_dup, cov_resets, cov_two_chunks, cov_two_requests_same,
      cov_gap_header_only);
    $display("open notices %0d, %0d expected and not seen", open_seen, open_exp.size());
    if (open_exp.size() != 0) fail("open notices expected and never seen");
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    if (misses != 0) begin
      $display("TEST FAILED: target misses only");
      $fatal(1, "TEST FAILED: target misses only");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
