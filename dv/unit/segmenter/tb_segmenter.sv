// Unit testbench of the segmenter.
module tb_segmenter;
  import chb_pkg::*;
  import seg_tb_pkg::*;

  localparam int AdapterCount = 200;
  localparam int McRspLatency = 3;
  localparam int LatencyShare = 16;  // start in to first cell out, the segmenter's share
  // A lone packet's cell that an idle time of 0 closes goes through the timer close of
  // allocation, a few cycles behind a cell that fills, so it has a bound of its own.
  localparam int IdleCloseBound = 21;

  // DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  glb_cfg_t glb;
  seg_cfg_t cfg;
  logic init_done;
  logic host_valid;
  logic host_ready;
  logic [HostBits-1:0] host_data;
  host_rx_seg_t [HostSegs-1:0] host_seg;
  logic [1:0] adm_req_valid;
  adm_req_t [1:0] adm_req;
  logic [1:0] adm_rsp_valid;
  logic [1:0] adm_rsp_ok;
  logic adm_ret_valid;
  adm_ret_t adm_ret;
  logic cell_valid;
  logic cell_ready;
  icell_t out_cell;
  logic flush_valid;
  logic [VoqW-1:0] flush_voq;
  logic [NumVoqs-1:0] credit_idle;
  logic mcg_req_valid;
  mcg_req_t mcg_req;
  logic mcg_rsp_valid;
  logic [31:0] mcg_rsp_rdata;
  seg_ev_t ev;

  always #1 clk_i = ~clk_i;

  chb_segmenter u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .glb_i          (glb),
    .cfg_i          (cfg),
    .init_done_i    (init_done),
    .host_valid_i   (host_valid),
    .host_ready_o   (host_ready),
    .host_data_i    (host_data),
    .host_seg_i     (host_seg),
    .adm_req_valid_o(adm_req_valid),
    .adm_req_o      (adm_req),
    .adm_rsp_valid_i(adm_rsp_valid),
    .adm_rsp_ok_i   (adm_rsp_ok),
    .adm_ret_valid_o(adm_ret_valid),
    .adm_ret_o      (adm_ret),
    .cell_valid_o   (cell_valid),
    .cell_ready_i   (cell_ready),
    .cell_o         (out_cell),
    .flush_valid_i  (flush_valid),
    .flush_voq_i    (flush_voq),
    .credit_idle_i  (credit_idle),
    .mcg_req_valid_i(mcg_req_valid),
    .mcg_req_i      (mcg_req),
    .mcg_rsp_valid_o(mcg_rsp_valid),
    .mcg_rsp_rdata_o(mcg_rsp_rdata),
    .ev_o           (ev)
  );

  // TEST STATE
  typedef struct {
    logic [HostBits-1:0] data;
    host_rx_seg_t [HostSegs-1:0] seg;
  } beat_s;

  typedef struct {
    int due;
    int port;
    bit ok;
  } rsp_s;

  int cyc;
  bit trace;
  bit in_reset;
  int errors;
  int pkt_id;
  beat_s beats[$];
  pkt_c pkts[$];
  copy_c pending[$];  // copies waiting for their admission request
  voq_c voqs[int];
  rsp_s rsps[$];
  int last_refusal[int];
  bit [NumAdapters-1:0] groups[int];
  longint ev_sum[9];
  int exp_runt;
  int exp_bad_dest;
  int exp_empty;
  int refused;
  int pkts_accepted;
  int sop_cyc;
  int long_voq;  // VOQ of the last long packet started, and when
  int long_cyc;
  int last_cell_cyc;
  int cells_seen;
  int last_cell_voq;
  longint fill_sum;
  int cycles_limit;
  int mcg_expect[$];
  int mcg_due[$];
  int last_req_cyc[int];  // per VOQ
  bit race_seen[4];  // a flush 0 to 3 cycles after a request of its VOQ
  bit straddle_seen;  // a flush while a packet of its VOQ was partly delivered
  bit flush_last;  // a flush in the previous cycle, which the unit takes a cycle late
  int flush_last_voq;

  // knobs
  int valid_pct;  // host valid in a cycle, percent
  int ready_mode;  // 0: every other cycle, 1: random, 2: random with long stalls
  int ready_pct;
  int refuse_pct;

  // SEQUENCE OF HOST BEATS
  int next_lane;  // absolute lane where the next packet may start
  int base_lane;  // absolute lane of beats[0] of the current batch
  bit seg_sop[int];
  bit force_next;  // the previous packet has no end, so the next starts right after it
  bit prev_mcast;
  int prev_end_beat;
  int shared_beats;

  function automatic void beat_touch(int lane);
    int b;
    b = (lane - base_lane) / 8;
    while (beats.size() <= b) begin
      beat_s nb;
      nb.data = '0;
      nb.seg  = '0;
      beats.push_back(nb);
    end
  endfunction

  // Packs a packet onto lanes: one start and one end per segment, the end first.
  function automatic void place(pkt_c p, int gap_lanes);
    int nlanes;
    int start;
    nlanes = (p.data.size() + 15) / 16;
    start  = force_next ? next_lane : next_lane + gap_lanes;
    if (!force_next) begin
      while (seg_sop.exists(
          start / 4
      ) || ((start + nlanes - 1) / 4 == start / 4)) begin
        if ((start + nlanes - 1) / 4 == start / 4 && start % 4 != 3 && !seg_sop.exists(
                start / 4
            )) begin
          start = (start / 4) * 4 + 3;
        end else begin
          start = (start / 4 + 1) * 4;
        end
      end
    end
    if (seg_sop.exists(start / 4) || (start + nlanes - 1) / 4 == start / 4) begin
      $display("ERROR: testbench cannot place packet %0d", p.id);
      errors++;
    end
    seg_sop[start/4] = 1;
    for (int l = 0; l < nlanes; l++) begin
      int lane;
      int b;
      lane = start + l;
      beat_touch(lane);
      b = (lane - base_lane) / 8;
      for (int k = 0; k < 16; k++) begin
        if (16 * l + k < p.data.size()) beats[b].data[128*(lane%8)+8*k+:8] = p.data[16*l+k];
      end
    end
    begin
      int b;
      int s;
      b = (start - base_lane) / 8;
      s = (start % 8) / 4;
      beats[b].seg[s].sop = 1'b1;
      beats[b].seg[s].sop_lane = 2'(start % 4);
      beats[b].seg[s].meta.dest = 8'(p.dest);
      beats[b].seg[s].meta.port = 4'(p.port);
      beats[b].seg[s].meta.cls = 3'(p.cls);
      beats[b].seg[s].meta.len = 14'(p.len);
      beats[b].seg[s].meta.mcast = p.mcast;
      beats[b].seg[s].meta.group = 12'(p.group);
    end
    if (!p.missing) begin
      int lane;
      int b;
      int s;
      lane = start + nlanes - 1;
      b = (lane - base_lane) / 8;
      s = (lane % 8) / 4;
      beats[b].seg[s].eop = 1'b1;
      beats[b].seg[s].eop_lane = 2'(lane % 4);
      beats[b].seg[s].eop_bytes = 4'((p.data.size() - 1) % 16);
      beats[b].seg[s].err = p.err;
    end
    // a multicast packet that starts in the beat where the previous multicast packet ends
    if (p.mcast && prev_mcast && (start - base_lane) / 8 == prev_end_beat) shared_beats++;
    prev_mcast = p.mcast;
    prev_end_beat = (start + nlanes - 1 - base_lane) / 8;
    next_lane = start + nlanes;
    force_next = p.missing;
  endfunction

  // Ends a batch on a beat boundary so a new batch starts from lane 0.
  function automatic void batch_end();
    if (force_next) begin
      $display("ERROR: batch ends on a packet without an end");
      errors++;
    end
    next_lane = ((next_lane + 7) / 8) * 8;
    seg_sop.delete();
  endfunction

  function automatic pkt_c make_pkt(int len, int dest, int cls);
    pkt_c p;
    p = new();
    p.id = pkt_id++;
    p.len = len;
    p.dest = dest;
    p.cls = cls;
    p.port = $urandom_range(0, 15);
    for (int i = 0; i < len; i++) p.data.push_back(8'($urandom));
    return p;
  endfunction

  // Queues a packet: reference expectations first, then its lanes.
  function automatic void send(pkt_c p, int gap_lanes);
    bit [NumAdapters-1:0] bitmap;
    bitmap = groups.exists(p.group) ? groups[p.group] : '0;
    if (p.missing) begin
      while (p.data.size() % 16 != 0) p.data.push_back(8'($urandom));
    end
    p.finish(AdapterCount, bitmap);
    case (p.fate)
      FateRunt: exp_runt++;
      FateBadDest: exp_bad_dest++;
      FateEmpty: exp_empty++;
      default: begin
        foreach (p.dests[i]) begin
          copy_c c;
          c = new(p, p.dests[i]);
          if (!voqs.exists(c.voq)) voqs[c.voq] = new(c.voq);
          voqs[c.voq].exp.push_back(c);
          pending.push_back(c);
        end
      end
    endcase
    pkts.push_back(p);
    if (trace)
      $display(
          "packet %0d len %0d bytes %0d dest %0d cls %0d mcast %0d fate %0d copies %0d missing %0d",
          p.id,
          p.len,
          p.data.size(),
          p.dest,
          p.cls,
          p.mcast,
          p.fate,
          p.dests.size(),
          p.missing
      );
    place(p, gap_lanes);
  endfunction

  function automatic int pick_size(int mode);
    int r;
    case (mode)
      0: begin
        r = $urandom_range(0, 99);
        if (r < 25) return 64;
        if (r < 45) return 65;
        if (r < 65) return 237;
        if (r < 80) return 1500;
        if (r < 84) return 9216;
        return $urandom_range(64, 700);
      end
      1: begin
        // IMIX
        r = $urandom_range(0, 11);
        return (r < 7) ? 64 : (r < 11) ? 576 : 1500;
      end
      default: return mode;
    endcase
  endfunction

  // CHECKS ON EVERY CYCLE
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      host_valid <= 1'b0;
      adm_rsp_valid <= '0;
      adm_rsp_ok <= '0;
      cell_ready <= 1'b0;
      // the first edge in reset is the one that clears the flops at power-up
      if (in_reset && (cell_valid || host_ready || adm_req_valid != '0)) begin
        $display("ERROR: outputs active in reset");
        errors++;
      end
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
      // host handshake
      if (host_valid && host_ready) begin
        if (host_seg[0].sop || host_seg[1].sop) sop_cyc = cyc;
        for (int k = 0; k < HostSegs; k++) begin
          if (host_seg[k].sop && host_seg[k].meta.len >= 14'd1500 && !host_seg[k].meta.mcast) begin
            long_voq = (int'(host_seg[k].meta.dest) << ClassW) | (int'(host_seg[k].meta.cls) & (NumClasses - 1));
            long_cyc = cyc;
          end
        end
        pkts_accepted += int'(host_seg[0].sop) + int'(host_seg[1].sop);
        void'(beats.pop_front());
        base_lane += 8;
      end
      if (host_ready && !init_done) begin
        $display("ERROR: host ready while init is not done");
        errors++;
      end
      if (host_valid && !host_ready) begin
        // beat held
      end else if (beats.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
        host_valid <= 1'b1;
        host_data  <= beats[0].data;
        host_seg   <= beats[0].seg;
      end else begin
        host_valid <= 1'b0;
        host_data  <= {HostBits / 32{$urandom}};
        host_seg   <= '0;
      end

      // admission requests, in order of the packets' copies
      for (int port = 0; port < 2; port++) begin
        if (adm_req_valid[port]) begin
          copy_c c;
          rsp_s  r;
          if (pending.size() == 0) begin
            $display("ERROR: admission request with no packet expected");
            errors++;
          end else begin
            c = pending.pop_front();
            if (trace)
              $display(
                  "%0d: request port %0d voq %0d cells %0d, expected packet %0d voq %0d",
                  cyc,
                  port,
                  adm_req[port].voq,
                  adm_req[port].cells,
                  c.pkt.id,
                  c.voq
              );
            if (int'(adm_req[port].voq) != c.voq) begin
              $display("ERROR: request for VOQ %0d, expected %0d (packet %0d)", adm_req[port].voq,
                       c.voq, c.pkt.id);
              errors++;
            end
            if (!Packing && int'(adm_req[port].cells) != (c.pkt.len + IchBytes + PayloadBytes - 1) /
                PayloadBytes) begin
              $display("ERROR: packet %0d requested %0d cells", c.pkt.id, adm_req[port].cells);
              errors++;
            end
            c.requested = 1;
            c.req_cycle = cyc;
            last_req_cyc[c.voq] = cyc;
            c.cells = adm_req[port].cells;
            if (Packing && last_refusal.exists(
                    c.voq
                ) && cyc - last_refusal[c.voq] <= AdmLatency + 1) begin
              c.may_lose_adm = 1;
            end
            r.ok   = !($urandom_range(0, 99) < refuse_pct);
            r.port = port;
            r.due  = cyc + AdmLatency;
            rsps.push_back(r);
            c.refused = !r.ok;
            if (r.ok) voqs[c.voq].admitted_cells += c.cells;
            else begin
              refused++;
              last_refusal[c.voq] = cyc;
            end
          end
        end
      end
      adm_rsp_valid <= '0;
      adm_rsp_ok <= '0;
      foreach (rsps[i]) begin
        if (rsps[i].due == cyc + 1) begin
          adm_rsp_valid[rsps[i].port] <= 1'b1;
          adm_rsp_ok[rsps[i].port] <= rsps[i].ok;
        end
      end
      while (rsps.size() > 0 && rsps[0].due <= cyc + 1) void'(rsps.pop_front());

      // admitted cells given back
      if (adm_ret_valid) begin
        if (trace) $display("%0d: return voq %0d cells %0d", cyc, adm_ret.voq, adm_ret.cells);
        if (!voqs.exists(int'(adm_ret.voq))) begin
          $display("ERROR: return for VOQ %0d that expects nothing", adm_ret.voq);
          errors++;
          voqs[int'(adm_ret.voq)] = new(int'(adm_ret.voq));
        end
        voqs[int'(adm_ret.voq)].take_return(int'(adm_ret.cells));
      end

      // flush bookkeeping: every copy requested and not yet delivered may be cut, up to
      // the cycle after the flush
      if (flush_last && voqs.exists(flush_last_voq)) begin
        foreach (voqs[flush_last_voq].exp[i]) begin
          if (voqs[flush_last_voq].exp[i].requested) voqs[flush_last_voq].exp[i].may_lose_flush = 1;
        end
      end
      flush_last = flush_valid;
      flush_last_voq = int'(flush_voq);
      if (flush_valid) begin
        if (last_req_cyc.exists(int'(flush_voq)) && cyc - last_req_cyc[int'(flush_voq)] <= 3) begin
          race_seen[cyc-last_req_cyc[int'(flush_voq)]] = 1;
        end
        if (voqs.exists(int'(flush_voq)) && voqs[int'(flush_voq)].open) straddle_seen = 1;
        if (voqs.exists(int'(flush_voq))) begin
          voqs[int'(flush_voq)].flushed = 1;
          foreach (voqs[int'(flush_voq)].exp[i]) begin
            if (voqs[int'(flush_voq)].exp[i].requested)
              voqs[int'(flush_voq)].exp[i].may_lose_flush = 1;
          end
        end
      end

      // cells
      if (cell_valid && cell_ready) begin
        cells_seen++;
        last_cell_voq = int'(out_cell.voq);
        fill_sum += out_cell.meta.fill;
        last_cell_cyc = cyc;
        if (!voqs.exists(int'(out_cell.voq))) begin
          $display("ERROR: cell for VOQ %0d that expects nothing", out_cell.voq);
          errors++;
          voqs[int'(out_cell.voq)] = new(int'(out_cell.voq));
        end
        voqs[int'(out_cell.voq)].take_cell(out_cell);
      end
      case (ready_mode)
        0: cell_ready <= !(cell_valid && cell_ready);
        1: cell_ready <= ($urandom_range(0, 99) < ready_pct);
        default:
        cell_ready <= ($urandom_range(
            0, 999
        ) < 8) ? 1'b0 : (cyc % 400 < 150) ? 1'b0 : ($urandom_range(
            0, 99
        ) < ready_pct);
      endcase

      // group table answers
      if (mcg_due.size() > 0 && mcg_due[0] == cyc) begin
        void'(mcg_due.pop_front());
        if (!mcg_rsp_valid) begin
          $display("ERROR: group table answer missing");
          errors++;
        end else if (mcg_rsp_rdata != 32'(mcg_expect[0])) begin
          $display("ERROR: group table read %h, expected %h", mcg_rsp_rdata, mcg_expect[0]);
          errors++;
        end
        void'(mcg_expect.pop_front());
      end else if (mcg_rsp_valid) begin
        $display("ERROR: unexpected group table answer");
        errors++;
      end

      // counters
      ev_sum[0] += ev.pkts;
      ev_sum[1] += ev.runt;
      ev_sum[2] += ev.bad_dest;
      ev_sum[3] += ev.len_mismatch;
      ev_sum[4] += ev.missing_eop;
      ev_sum[5] += ev.host_err;
      ev_sum[6] += ev.adm_drop;
      ev_sum[7] += ev.flush_cut;
      ev_sum[8] += ev.mc_empty;
    end
    cyc++;
    if (cyc > cycles_limit) begin
      $display("ERROR: watchdog, test still running after %0d cycles", cycles_limit);
      $fatal(1, "TEST FAILED");
    end
  end

  // STIMULUS HELPERS
  task automatic tick(int n);
    repeat (n) @(negedge clk_i);
  endtask

  task automatic clear_state();
    beats.delete();
    pkts.delete();
    pending.delete();
    voqs.delete();
    rsps.delete();
    last_refusal.delete();
    last_req_cyc.delete();
    seg_sop.delete();
    foreach (ev_sum[i]) ev_sum[i] = 0;
    exp_runt = 0;
    exp_bad_dest = 0;
    exp_empty = 0;
    refused = 0;
    next_lane = 0;
    base_lane = 0;
    force_next = 0;
    cells_seen = 0;
    pkts_accepted = 0;
    groups.delete();
    prev_mcast   = 0;
    shared_beats = 0;
    flush_last   = 0;
  endtask

  task automatic do_reset(int cycles, int init_cycles);
    rst_ni = 1'b0;
    init_done = 1'b0;
    tick(cycles);
    clear_state();
    rst_ni = 1'b1;
    // a group table read in the first cycle out of reset
    mcg_read(McGroups - 1, 0);
    if (init_cycles > 1) tick(init_cycles - 1);
    init_done = 1'b1;
  endtask

  // Waits until every beat is sent and the cells have drained.
  task automatic drain(int quiet);
    int idle;
    idle = 0;
    while (idle < quiet) begin
      tick(1);
      if (beats.size() == 0 && !cell_valid && !host_valid) idle++;
      else idle = 0;
    end
  endtask

  task automatic mcg_write(int group, int word, int value);
    mcg_req_valid = 1'b1;
    mcg_req.write = 1'b1;
    mcg_req.group = 12'(group);
    mcg_req.word  = 3'(word);
    mcg_req.wdata = 32'(value);
    if (trace) $display("%0d: write group %0d word %0d value %h", cyc, group, word, value);
    tick(1);
    mcg_req_valid = 1'b0;
  endtask

  task automatic mcg_read(int group, int word);
    int value;
    value = 0;
    if (Multicast && groups.exists(group) && word * 32 < NumAdapters) begin
      value = int'(groups[group][word*32+:32]);
    end
    mcg_req_valid = 1'b1;
    mcg_req.write = 1'b0;
    mcg_req.group = 12'(group);
    mcg_req.word  = 3'(word);
    mcg_expect.push_back(value);
    if (trace) $display("%0d: read group %0d word %0d expect %h", cyc, group, word, value);
    mcg_due.push_back(cyc + McRspLatency);
    tick(1);
    mcg_req_valid = 1'b0;
  endtask

  task automatic set_group(int group, bit [NumAdapters-1:0] bitmap);
    for (int w = 0; w < 8; w++) mcg_write(group, w, int'(bitmap[w*32+:32]));
    groups[group] = bitmap;
  endtask

  // FINAL CHECKS
  task automatic final_checks(bit conserve);
    int delivered;
    int lost_adm;
    int lost_flush;
    int causes[4];
    delivered = 0;
    lost_adm = 0;
    lost_flush = 0;
    causes = '{0, 0, 0, 0};
    if (pending.size() != 0) begin
      $display("ERROR: %0d packets never requested admission", pending.size());
      errors++;
    end
    foreach (voqs[v]) begin
      voqs[v].drain_check();
      errors += voqs[v].errors;
      delivered += voqs[v].delivered;
      lost_adm += voqs[v].lost_adm;
      lost_flush += voqs[v].lost_flush;
      for (int k = 0; k < 4; k++) causes[k] += voqs[v].cause_count[k];
      if (conserve && voqs[v].admitted_cells != voqs[v].cells + voqs[v].returned_cells) begin
        $display("ERROR: VOQ %0d admitted %0d cells, received %0d and got %0d back", v,
                 voqs[v].admitted_cells, voqs[v].cells, voqs[v].returned_cells);
        errors++;
      end
    end
    check_count("pkts", ev_sum[0], delivered);
    check_count("runt", ev_sum[1], exp_runt);
    check_count("bad_dest", ev_sum[2], exp_bad_dest);
    check_count("len_mismatch", ev_sum[3], causes[CauseLength]);
    check_count("missing_eop", ev_sum[4], causes[CauseMissing]);
    check_count("host_err", ev_sum[5], causes[CauseHostErr]);
    check_count("adm_drop", ev_sum[6], refused + lost_adm);
    check_count("flush_cut", ev_sum[7], lost_flush);
    check_count("mc_empty", ev_sum[8], exp_empty);
    $display(
        "checked: %0d packets, %0d delivered, %0d refused, %0d lost in a refusal window, %0d cut by flush, %0d cells",
        pkts.size(), delivered, refused, lost_adm, lost_flush, cells_seen);
  endtask

  task automatic check_count(string name, longint got, longint want);
    if (got != want) begin
      $display("ERROR: counter %s is %0d, expected %0d", name, got, want);
      errors++;
    end
  endtask

  // TRAFFIC
  // Random unicast traffic over nvoq VOQs with the given error mix (percent each).
  task automatic traffic(int count, int size_mode, int nvoq, int err_pct, int mc_pct, int gap_pct);
    for (int i = 0; i < count; i++) begin
      pkt_c p;
      int   voq;
      int   len;
      int   kind;
      voq = $urandom_range(0, nvoq - 1);
      len = pick_size(size_mode);
      p = make_pkt(len, voq / NumClasses, voq % NumClasses);
      kind = $urandom_range(0, 99);
      if (kind < err_pct) begin
        case ($urandom_range(
            0, 5
        ))
          0: begin
            p.len = $urandom_range(20, 63);
            p.data.delete();
            repeat ($urandom_range(20, 90)) p.data.push_back(8'($urandom));
          end
          1: p.dest = $urandom_range(AdapterCount, 255);
          2: repeat ($urandom_range(1, 300)) void'(p.data.pop_back());
          3: repeat ($urandom_range(1, 300)) p.data.push_back(8'($urandom));
          4: p.err = 1'b1;
          default: begin
            if (p.len >= 80 && i + 1 < count) begin
              p.missing = 1'b1;
              if ($urandom_range(0, 1)) repeat ($urandom_range(1, 40)) void'(p.data.pop_back());
            end else begin
              p.err = 1'b1;
            end
          end
        endcase
        while (p.data.size() < 20) p.data.push_back(8'($urandom));
      end
      if ($urandom_range(0, 99) < mc_pct) begin
        p.mcast = 1'b1;
        p.group = $urandom_range(0, 7);
      end
      if (force_next && p.data.size() < 80) begin
        while (p.data.size() < 80) p.data.push_back(8'($urandom));
        if (p.len < 80 && p.len >= MinPktBytes) p.len = p.data.size();
      end
      send(p, ($urandom_range(0, 99) < gap_pct) ? $urandom_range(1, 3) : 0);
    end
    batch_end();
  endtask

  task automatic defaults();
    valid_pct = 80;
    ready_mode = 1;
    ready_pct = 60;
    refuse_pct = 0;
    cfg.pack_idle = 12'd200;
    cfg.pack_hold = 12'd0;
    credit_idle = '0;
  endtask

  // TESTS
  string test;
  int seed;

  initial begin
    errors = 0;
    cyc = 0;
    pkt_id = 0;
    cycles_limit = 2000000;
    glb.enable = 1'b1;
    glb.adapter_count = 9'(AdapterCount);
    cfg = '0;
    flush_valid = 1'b0;
    flush_voq = '0;
    mcg_req_valid = 1'b0;
    mcg_req = '0;
    host_data = '0;
    host_seg = '0;
    init_done = 1'b0;
    crc_init();
    clear_state();
    defaults();
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("segmenter test %s, seed %0d, packing %0d, multicast %0d", test, seed, Packing,
             Multicast);
    do_reset(5, 10);

    case (test)
      "basic": begin
        traffic(400, 0, 24, 0, 0, 20);
        drain(300);
        final_checks(1);
      end
      "imix": begin
        valid_pct = 100;
        traffic(1500, 1, 12, 0, 0, 0);
        drain(300);
        final_checks(1);
      end
      "errors": begin
        traffic(600, 0, 16, 40, 0, 20);
        drain(300);
        final_checks(1);
        for (int i = 1; i <= 5; i++) begin
          if (ev_sum[i] == 0) begin
            $display("ERROR: no event of counter %0d in the error test", i);
            errors++;
          end
        end
      end
      "admission": begin
        refuse_pct = 15;
        traffic(300, 0, 6, 10, 0, 10);
        traffic(600, 64, 4, 0, 0, 0);
        drain(300);
        final_checks(1);
        if (refused == 0) begin
          $display("ERROR: no refusal in the admission test");
          errors++;
        end
      end
      "backpressure": begin
        ready_mode = 2;
        ready_pct  = 50;
        traffic(500, 0, 20, 10, 0, 10);
        drain(800);
        final_checks(1);
      end
      "flush": begin
        fork
          begin
            traffic(500, 0, 8, 0, 0, 10);
          end
          begin
            // half of the flushes hit a long packet a few cycles after its start
            tick(300);
            repeat (40) begin
              int last;
              last = long_cyc;
              tick($urandom_range(20, 200));
              if ($urandom_range(0, 1) && long_cyc != last) begin
                while (cyc - long_cyc < 8) tick(1);
                flush_voq = VoqW'(long_voq);
              end else begin
                flush_voq = VoqW'($urandom_range(0, 7));
              end
              flush_valid = 1'b1;
              tick(1);
              flush_valid = 1'b0;
            end
          end
        join
        drain(500);
        final_checks(1);
        if (ev_sum[7] == 0) begin
          $display("ERROR: no packet cut by a flush");
          errors++;
        end
      end
      "reset": begin
        traffic(300, 0, 16, 10, 10, 10);
        tick(1500);
        do_reset(4, 30);
        traffic(200, 0, 16, 10, 10, 10);
        tick(700);
        do_reset(2, 1);
        traffic(300, 0, 16, 10, 10, 10);
        drain(300);
        final_checks(1);
      end
      "flush_race": run_flush_race();
      "cut_exact": run_cut_exact();
      "packing": run_packing();
      "rate": run_rate();
      "latency": run_latency();
      "multicast": run_multicast();
      default: begin
        $display("ERROR: unknown test %s", test);
        errors++;
      end
    endcase

    if (errors == 0 && cyc > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
  end

  // FLUSH RACING THE REQUESTS OF ITS VOQ
  // Each round sends a few packets to one VOQ and flushes it a set number of cycles after
  // the first start is taken, so over the rounds the flush lands on every distance from
  // the requests and in the middle of long packets.
  task automatic run_flush_race();
    valid_pct = 100;
    ready_mode = 1;
    ready_pct = 70;
    race_seen = '{0, 0, 0, 0};
    straddle_seen = 0;
    for (int k = 0; k < 64; k++) begin
      int voq;
      int dest;
      int cls;
      int accepted;
      voq  = 3 * (k % 8);
      dest = voq / NumClasses;
      cls  = voq % NumClasses;
      case (k % 4)
        0: begin
          send(make_pkt(9216, dest, cls), 0);
          send(make_pkt(64, dest, cls), 0);
        end
        1: repeat (3) send(make_pkt(64, dest, cls), 0);
        2: begin
          send(make_pkt(1500, dest, cls), 0);
          send(make_pkt(237, dest, cls), 0);
        end
        default: begin
          send(make_pkt(65, dest, cls), 0);
          send(make_pkt(9216, dest, cls), 0);
        end
      endcase
      batch_end();
      accepted = pkts_accepted;
      while (pkts_accepted == accepted) tick(1);
      tick((k / 4) % 16);
      flush_voq   = VoqW'(voq);
      flush_valid = 1'b1;
      tick(1);
      flush_valid = 1'b0;
      drain(100);
    end
    drain(300);
    final_checks(1);
    for (int d = 0; d < 4; d++) begin
      if (!race_seen[d]) begin
        $display("ERROR: no flush %0d cycles after a request of its VOQ", d);
        errors++;
      end
    end
    if (!straddle_seen) begin
      $display("ERROR: no flush while a packet of its VOQ was partly delivered");
      errors++;
    end
    if (ev_sum[7] == 0) begin
      $display("ERROR: no packet cut by a flush");
      errors++;
    end
  endtask

  // PACKETS WITH NO END THAT FILL THEIR CELLS EXACTLY
  // The received bytes and the in-cell header end on a cell boundary and on lane 7 of a
  // beat, and the next start of the same VOQ comes on lane 0 of the next beat, so the
  // pad up to the declared length goes into a cell of its own.
  task automatic run_cut_exact();
    valid_pct = 100;
    ready_mode = 1;
    ready_pct = 70;
    for (int i = 0; i < 160; i++) begin
      pkt_c p;
      int voq;
      int got;
      int first_lane;
      voq = (7 * i) % (AdapterCount * NumClasses);
      // 464 bytes from lane 3 make two cells, 1,408 bytes from lane 0 make six
      if (i % 2 == 0) begin
        got = 464;
        first_lane = 3;
      end else begin
        got = 1408;
        first_lane = 0;
      end
      p = make_pkt($urandom_range(got + IchBytes, got + 236), voq / NumClasses, voq % NumClasses);
      while (p.data.size() > got) void'(p.data.pop_back());
      p.missing = 1'b1;
      send(p, first_lane);
      send(make_pkt($urandom_range(80, 300), voq / NumClasses, voq % NumClasses), 0);
      batch_end();
      if (i % 4 == 3) drain(60);
    end
    drain(400);
    final_checks(1);
    if (ev_sum[4] != 160) begin
      $display("ERROR: %0d missing ends counted, 160 sent", ev_sum[4]);
      errors++;
    end
  endtask

  // PACKING: CLOSE ON IDLE, ON CREDIT HOLD AND ON EVICTION
  task automatic run_packing();
    int t0;
    int voq;
    int holds[3] = '{0, 64, 4095};
    if (!Packing) begin
      $display("ERROR: packing test in a build without packing");
      errors++;
      return;
    end
    ready_mode = 1;
    ready_pct = 100;
    valid_pct = 100;

    // idle timer: one small packet, its cell leaves after pack_idle
    cfg.pack_idle = 12'd300;
    traffic(1, 64, 1, 0, 0, 0);
    t0 = cyc;
    wait_cells(1, 600);
    if (last_cell_cyc - t0 < 300 || last_cell_cyc - t0 > 340) begin
      $display("ERROR: idle close after %0d cycles, pack_idle 300", last_cell_cyc - t0);
      errors++;
    end

    // credit hold: the VOQ reports credit, its cell leaves after pack_hold
    cfg.pack_idle = 12'hFFF;
    cfg.pack_hold = 12'd100;
    voq = 9;
    credit_idle[voq] = 1'b1;
    send(make_pkt(100, voq / NumClasses, voq % NumClasses), 0);
    send(make_pkt(100, (voq + 1) / NumClasses, (voq + 1) % NumClasses), 0);
    batch_end();
    t0 = cyc;
    wait_cells(2, 600);
    if (last_cell_cyc - t0 < 100 || last_cell_cyc - t0 > 140 || last_cell_voq != voq) begin
      $display("ERROR: hold close after %0d cycles for VOQ %0d, pack_hold 100", last_cell_cyc - t0,
               last_cell_voq);
      errors++;
    end
    // the VOQ without credit keeps its cell
    tick(300);
    if (cells_seen != 2) begin
      $display("ERROR: a cell closed on hold without credit");
      errors++;
    end
    credit_idle = '0;

    // an idle time of 0 closes every open cell at once, whatever the hold time
    cfg.pack_idle = 12'd0;
    wait_cells(3, 100);
    foreach (holds[i]) begin
      cfg.pack_hold = 12'(holds[i]);
      t0 = cells_seen;
      send(make_pkt($urandom_range(64, 150), 0, 0), 0);
      batch_end();
      wait_cells(t0 + 1, 6000);
      if (cells_seen == t0 + 1 && (last_cell_cyc - sop_cyc > IdleCloseBound || last_cell_voq != 0)) begin
        $display("ERROR: idle 0 and hold %0d closed a lone packet's cell %0d cycles after its start",
                 holds[i], last_cell_cyc - sop_cyc);
        errors++;
      end
    end

    // with the longest idle time and no hold a cell stays open until full or evicted
    cfg.pack_idle = 12'hFFF;
    cfg.pack_hold = 12'd0;
    t0 = cells_seen;
    traffic(2, 64, 1, 0, 0, 0);
    tick(1500);
    if (cells_seen != t0) begin
      $display("ERROR: a cell closed with no reason to");
      errors++;
    end

    // eviction takes the least recently used entry
    for (int v = 0; v < PoolEntries; v++)
      send(make_pkt(64, (100 + v) / NumClasses, (100 + v) % NumClasses), 0);
    batch_end();
    tick(200);
    send(make_pkt(64, 100 / NumClasses, 100 % NumClasses), 0);
    batch_end();
    tick(100);
    t0 = cells_seen;
    send(make_pkt(64, (100 + PoolEntries) / NumClasses, (100 + PoolEntries) % NumClasses), 0);
    batch_end();
    wait_cells(t0 + 1, 200);
    tick(50);
    if (cells_seen != t0 + 1 || last_cell_voq != 101) begin
      $display("ERROR: eviction sent %0d cells, the last for VOQ %0d, expected one for VOQ 101",
               cells_seen - t0, last_cell_voq);
      errors++;
    end

    // eviction: more active VOQs than pool entries, random sizes and errors
    traffic(1500, 0, 3 * PoolEntries, 10, 0, 10);
    traffic(1500, 64, 2 * PoolEntries, 0, 0, 0);
    cfg.pack_idle = 12'd50;
    drain(400);
    final_checks(1);
  endtask

  task automatic wait_cells(int n, int limit);
    int t0;
    t0 = cyc;
    while (cells_seen < n && cyc - t0 < limit) tick(1);
    if (cells_seen < n) begin
      $display("ERROR: %0d cells expected within %0d cycles, %0d seen", n, limit, cells_seen);
      errors++;
    end
  endtask

  // RATES
  // Back-to-back packets over nvoq VOQs in turn, the VOQ manager taking a cell every other
  // cycle. The rate is taken on the host side once the pipeline is full.
  task automatic rate_point(int size, int nvoq, int count, real target_gbps, string name,
                            bit in_turn = 1'b0);
    int p0;
    int c0;
    int base;
    int cells0;
    longint fill0;
    real gbps;
    real mean;
    string order;
    base = pkts_accepted;
    mean = 0.0;
    for (int i = 0; i < count; i++) begin
      int voq;
      int len;
      voq = in_turn ? (i * 7) % nvoq : $urandom_range(0, nvoq - 1);
      len = (size == 0) ? pick_size(1) : size;
      mean += real'(len) / real'(count);
      send(make_pkt(len, voq / NumClasses, voq % NumClasses), 0);
    end
    batch_end();
    // skip the first tenth while the pipeline fills
    while (pkts_accepted - base < count / 10) tick(1);
    p0 = pkts_accepted;
    c0 = cyc;
    cells0 = cells_seen;
    fill0 = fill_sum;
    while (pkts_accepted - base < count - count / 10) tick(1);
    gbps  = real'(pkts_accepted - p0) * mean * 8.0 * 0.575 / real'(cyc - c0);
    order = in_turn ? "in turn" : "random";
    $display(
        "RATE %s: %0d-byte packets over %0d VOQs (%s): %0.1f Gb/s, %0.3f packets per cycle, mean cell fill %0d",
        name, int'(mean), nvoq, order, gbps, gbps / (0.575 * 8.0 * mean),
        (fill_sum - fill0) / (cells_seen - cells0 + 1));
    if (target_gbps > 0.0 && gbps < target_gbps) begin
      $display("ERROR: %s below its target of %0.1f Gb/s", name, target_gbps);
      errors++;
    end
    drain(300);
  endtask

  task automatic run_rate();
    valid_pct = 100;
    ready_mode = 0;
    cfg.pack_idle = 12'd64;
    if (Packing) begin
      rate_point(64, 1, 3000, 400.0, "one VOQ");
      rate_point(64, 8, 3000, 400.0, "8 VOQs");
      rate_point(64, PoolEntries, 4000, 400.0, "pool size");
      rate_point(64, PoolEntries, 4000, 400.0, "pool size in turn", 1'b1);
      rate_point(64, 2 * PoolEntries, 4000, 250.0, "twice the pool");
      rate_point(65, 8, 3000, 400.0, "65 bytes");
      rate_point(0, 16, 3000, 400.0, "IMIX");
    end else begin
      // one cell per packet and a cell every other cycle
      rate_point(64, 8, 2000, 0.0, "no packing");
    end
    rate_point(1500, 4, 300, 400.0, "1500 bytes");
    rate_point(9216, 4, 40, 400.0, "9216 bytes");
    final_checks(1);
  endtask

  // LATENCY OF A 1,500-BYTE PACKET ON AN EMPTY UNIT
  // Start in to the first cell out, for a packet to an empty VOQ, for one that lands
  // behind a small packet held open in its VOQ's cell, and for the first copy of a
  // multicast packet.
  task automatic latency_wait(output int took);
    int cells_before;
    cells_before = cells_seen;
    while (cells_seen == cells_before) tick(1);
    took = last_cell_cyc - sop_cyc;
  endtask

  task automatic run_latency();
    int worst[3];
    string names[3];
    bit [NumAdapters-1:0] bitmap;
    names = '{"to an empty VOQ", "behind a held packet", "multicast, first copy"};
    worst = '{0, 0, 0};
    valid_pct = 100;
    ready_mode = 1;
    ready_pct = 100;

    for (int i = 0; i < 20; i++) begin
      int took;
      send(make_pkt(1500, i % 4, 0), $urandom_range(0, 7));
      batch_end();
      latency_wait(took);
      if (took > worst[0]) worst[0] = took;
      drain(300);
    end

    if (Packing) begin
      // the longest idle time and no hold, so the small packet's cell stays open until
      // the long one fills it
      cfg.pack_idle = 12'hFFF;
      cfg.pack_hold = '0;
      for (int i = 0; i < 12; i++) begin
        int took;
        send(make_pkt(64 + 11 * i, 4 + i % 4, 1), 0);
        batch_end();
        drain(40);
        send(make_pkt(1500, 4 + i % 4, 1), $urandom_range(0, 7));
        batch_end();
        latency_wait(took);
        if (took > worst[1]) worst[1] = took;
        drain(300);
      end
      cfg.pack_idle = 12'd64;
      drain(300);
    end

    if (Multicast) begin
      bitmap = '0;
      bitmap[2] = 1'b1;
      bitmap[40] = 1'b1;
      bitmap[AdapterCount-1] = 1'b1;
      set_group(30, bitmap);
      for (int i = 0; i < 12; i++) begin
        int took;
        pkt_c p;
        p = make_pkt(1500, 0, i % NumClasses);
        p.mcast = 1'b1;
        p.group = 30;
        send(p, $urandom_range(0, 7));
        batch_end();
        latency_wait(took);
        if (took > worst[2]) worst[2] = took;
        drain(500);
      end
    end

    for (int k = 0; k < 3; k++) begin
      if ((k == 1 && !Packing) || (k == 2 && !Multicast)) continue;
      $display("LATENCY: start of a 1500-byte packet in to its first cell out, %s: %0d cycles at most",
               names[k], worst[k]);
      if (worst[k] > LatencyShare) begin
        $display("ERROR: latency above the segmenter's share of %0d cycles", LatencyShare);
        errors++;
      end
    end
    final_checks(1);
  endtask

  // MULTICAST
  task automatic run_multicast();
    bit [NumAdapters-1:0] bitmap;
    if (!Multicast) begin
      // without the table every multicast packet is dropped as an empty group
      traffic(200, 0, 8, 0, 50, 10);
      drain(300);
      final_checks(1);
      return;
    end

    // table access, including words never written
    for (int g = 0; g < 8; g++) begin
      bitmap = '0;
      for (int k = 0; k < g; k++) bitmap[$urandom_range(0, 255)] = 1'b1;
      if (g == 5) bitmap[250] = 1'b1;  // beyond the adapter count
      set_group(g, bitmap);
    end
    set_group(7, '0);
    // a first write to one word leaves the others zero
    groups[20] = '0;
    groups[20][3*32+:32] = 32'h8001_0010;
    mcg_write(20, 3, 32'h8001_0010);
    for (int g = 0; g < 9; g++) begin
      for (int w = 0; w < 8; w++) mcg_read(g, w);
    end
    for (int w = 0; w < 8; w++) mcg_read(20, w);
    tick(5);

    // random mix, with table reads while packets look groups up
    fork
      traffic(400, 0, 8, 10, 40, 10);
      repeat (60) begin
        tick($urandom_range(5, 60));
        mcg_read($urandom_range(0, 8), $urandom_range(0, 7));
      end
    join
    drain(500);

    // a jumbo multicast packet ended and the next ones started in the same beat
    for (int i = 0; i < 6; i++) begin
      pkt_c p;
      p = make_pkt((i % 2 == 0) ? 9216 : 64, i % 4, i % NumClasses);
      p.mcast = 1'b1;
      p.group = 3 + (i % 3);
      send(p, 0);
    end
    batch_end();
    drain(500);

    // destinations on both sides of every 32-bit word boundary, and the highest in use
    bitmap = '0;
    for (int w = 0; w < 8; w++) begin
      if (w * 32 - 1 >= 0) bitmap[w*32-1] = 1'b1;
      bitmap[w*32] = 1'b1;
    end
    bitmap[AdapterCount-1] = 1'b1;
    bitmap[AdapterCount]   = 1'b1;
    set_group(9, bitmap);
    for (int i = 0; i < 8; i++) begin
      pkt_c p;
      p = make_pkt((i % 4 == 3) ? 300 : 64 + (i % 2), i % 4, i % NumClasses);
      p.mcast = 1'b1;
      p.group = 9;
      send(p, 0);
    end
    batch_end();
    drain(800);

    // lookups that meet runs of table reads in the cycle their starts are taken
    bitmap = '0;
    bitmap[17] = 1'b1;
    set_group(12, bitmap);
    for (int i = 0; i < 12; i++) begin
      pkt_c p;
      p = make_pkt(1500, 0, i % NumClasses);
      p.mcast = 1'b1;
      p.group = 12;
      send(p, $urandom_range(0, 7));
    end
    batch_end();
    tick(20);
    repeat (3) begin
      for (int i = 0; i < 30; i++) mcg_read(12, i % 8);
      tick(15);
    end
    drain(800);

    // two multicast starts a beat, queued for their lookups behind a jumbo packet's copies
    bitmap = '0;
    bitmap[3] = 1'b1;
    bitmap[60] = 1'b1;
    bitmap[130] = 1'b1;
    bitmap[AdapterCount-1] = 1'b1;
    set_group(11, bitmap);
    for (int i = 0; i < 9; i++) begin
      pkt_c p;
      p = make_pkt((i == 0) ? 9216 : 64, 0, i % NumClasses);
      p.mcast = 1'b1;
      p.group = (i % 2 == 0) ? 11 : 12;
      send(p, 0);
    end
    batch_end();
    drain(1500);

    // a good multicast start behind a multicast runt in its beat
    for (int i = 0; i < 4; i++) begin
      pkt_c p;
      p = make_pkt(40, 0, 0);
      p.mcast = 1'b1;
      p.group = 12;
      send(p, 0);
      p = make_pkt(1500, 0, i % NumClasses);
      p.mcast = 1'b1;
      p.group = 11;
      send(p, 0);
      batch_end();
      drain(200);
    end
    final_checks(1);
    if (shared_beats == 0) begin
      $display("ERROR: no multicast packet started in the beat ending another");
      errors++;
    end
  endtask

endmodule
