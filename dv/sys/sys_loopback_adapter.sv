package sys_lb_pkg;
  import chb_pkg::*;
  import sys_pkg::*;

  class sys_lb_packet;
    host_tx_meta_t meta;
    bit bad;
    logic [7:0] bytes[$];
  endclass

  class sys_lb_context;
    int next;
    cell_t stored[int];
    longint waiting_since = -1;
    bit open, skip;
    sys_lb_packet pkt;
    int left;
  endclass
endpackage

module sys_loopback_adapter
  import chb_pkg::*;
  import sys_pkg::*;
  import sys_lb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [AdapterIdW-1:0] adapter_id_i,
  input logic host_rx_valid_i,
  output logic host_rx_ready_o,
  input logic [HostBits-1:0] host_rx_data_i,
  input host_rx_seg_t [HostSegs-1:0] host_rx_seg_i,
  output logic host_tx_valid_o,
  input logic host_tx_ready_i,
  output logic [HostBits-1:0] host_tx_data_o,
  output host_tx_seg_t [HostSegs-1:0] host_tx_seg_o,
  input logic [NumPorts-1:0] host_tx_pause_i,
  output logic [NumPlanes-1:0] link_tx_valid_o,
  output logic [NumPlanes-1:0] link_tx_start_o,
  output logic [NumPlanes-1:0][BeatBits-1:0] link_tx_data_o,
  input logic [NumPlanes-1:0] link_tx_ready_i,
  input logic [NumPlanes-1:0] link_rx_valid_i,
  input logic [NumPlanes-1:0] link_rx_start_i,
  input logic [NumPlanes-1:0][BeatBits-1:0] link_rx_data_i,
  input logic [NumPlanes-1:0] link_up_i,
  input logic [NumPlanes-1:0][NumClasses-1:0] link_xoff_i,
  input logic psel_i,
  input logic penable_i,
  input logic pwrite_i,
  input logic [15:0] paddr_i,
  input logic [31:0] pwdata_i,
  input logic [3:0] pstrb_i,
  input logic [2:0] pprot_i,
  output logic pready_o,
  output logic [31:0] prdata_o,
  output logic pslverr_o,
  output logic irq_o
);

  localparam int unsigned InitCycles = 50;
  localparam longint GapTimeout = 2300;

  int id;
  int init_left;
  bit rx_open, rx_bad;
  host_rx_meta_t rx_meta;
  logic [7:0] rx_bytes[$];
  int seq_next[int unsigned];
  logic [31:0] cum[int unsigned];
  int pointer[int unsigned];
  cell_t txq[NumPlanes][$];
  cell_t tx_cell[NumPlanes];
  int tx_beat[NumPlanes];
  cell_t rx_cell[NumPlanes];
  int rx_beat[NumPlanes];
  sys_lb_context contexts[int unsigned];
  sys_lb_packet out_q[$];
  sys_lb_packet out_pkt;
  int out_sent;

  function automatic void count(string name);
    if (init_left > 0) return;
    if (!env.lb_cnt[id].exists(name)) env.lb_cnt[id][name] = 0;
    env.lb_cnt[id][name]++;
  endfunction

  // INGRESS
  function automatic void segment(host_rx_meta_t meta, bit bad, logic [7:0] bytes[$]);
    int unsigned key;
    int total, pos, n, charge;
    cell_hdr_t h;
    logic [PayloadBits-1:0] payload;
    ich_t ich;
    logic [7:0] stream[$];
    key = (meta.dest << 8) | meta.cls;
    if (!seq_next.exists(key)) begin
      seq_next[key] = 0;
      cum[key] = '0;
      pointer[key] = 0;
    end
    count("pkts");
    ich = '0;
    ich.len = meta.len;
    ich.port = meta.port;
    ich.cls = meta.cls;
    ich.bad = bad;
    for (int i = 0; i < IchBytes; i++) stream.push_back(ich[8*i+:8]);
    foreach (bytes[i]) stream.push_back(bytes[i]);
    total = stream.size();
    pos = 0;
    while (pos < total) begin
      n = (total - pos > PayloadBytes) ? PayloadBytes : total - pos;
      payload = '0;
      for (int i = 0; i < n; i++) payload[8*i+:8] = stream[pos+i];
      charge = (pos == 0) ? n - IchBytes : n;
      cum[key] += 32'(charge);
      h = '0;
      h.ctype = CellData;
      h.dest = meta.dest;
      h.src = 8'(id);
      h.cls = meta.cls;
      h.seq = 14'(seq_next[key]);
      h.plane = 3'(pointer[key]);
      h.first_offset = (pos == 0) ? 8'd0 : OffsetNone;
      h.fill = 8'(n);
      h.credit_cum = cum[key];
      txq[pointer[key]].push_back(make_cell(h, payload));
      seq_next[key] = (seq_next[key] + 1) % SeqMod;
      for (int k = 1; k <= NumPlanes; k++) begin
        if (link_up_i[(pointer[key]+k)%NumPlanes]) begin
          pointer[key] = (pointer[key] + k) % NumPlanes;
          break;
        end
      end
      pos += n;
    end
  endfunction

  function automatic void end_packet();
    if (rx_meta.len < MinPktBytes) begin
      count("runt");
      return;
    end
    if (rx_bytes.size() != rx_meta.len) begin
      count("len_mismatch");
      rx_bad = 1'b1;
      while (rx_bytes.size() > rx_meta.len) void'(rx_bytes.pop_back());
      while (rx_bytes.size() < rx_meta.len) rx_bytes.push_back(8'h00);
    end
    segment(rx_meta, rx_bad, rx_bytes);
  endfunction

  function automatic void host_beat();
    host_rx_seg_t sg;
    logic [127:0] lane;
    bit last;
    int n;
    for (int s = 0; s < HostSegs; s++) begin
      sg = host_rx_seg_i[s];
      for (int l = 0; l < SegLanes; l++) begin
        lane = host_rx_data_i[128*(s*SegLanes+l)+:128];
        last = sg.eop && sg.eop_lane == l;
        if (sg.sop && sg.sop_lane == l) begin
          if (rx_open) begin
            count("missing_eop");
            rx_bad = 1'b1;
            while (rx_bytes.size() > rx_meta.len) void'(rx_bytes.pop_back());
            while (rx_bytes.size() < rx_meta.len) rx_bytes.push_back(8'h00);
            end_packet();
          end
          rx_open = 1'b1;
          rx_meta = sg.meta;
          rx_bad = 1'b0;
          rx_bytes.delete();
        end else if (!rx_open) begin
          continue;
        end
        n = last ? int'(sg.eop_bytes) + 1 : LaneBytes;
        for (int k = 0; k < n; k++) rx_bytes.push_back(lane[8*k+:8]);
        if (last) begin
          if (sg.err) begin
            count("host_err");
            rx_bad = 1'b1;
          end
          end_packet();
          rx_open = 1'b0;
        end
      end
    end
  endfunction

  function automatic int queued_cells();
    int n;
    n = 0;
    for (int p = 0; p < NumPlanes; p++) n += txq[p].size();
    return n;
  endfunction

  // LINK TRANSMIT
  function automatic void link_tx(int p);
    cell_hdr_t h;
    if (!link_up_i[p]) begin
      txq[p].delete();
      tx_beat[p] = CellBeats;
      link_tx_valid_o[p] <= 1'b0;
      return;
    end
    if (link_tx_valid_o[p] && link_tx_ready_i[p]) tx_beat[p]++;
    if (tx_beat[p] >= CellBeats) begin
      tx_beat[p] = 0;
      h = '0;
      if (txq[p].size() > 0) h = txq[p][0][127:0];
      if (txq[p].size() > 0 && !link_xoff_i[p][h.cls]) begin
        tx_cell[p] = txq[p].pop_front();
      end else begin
        h = '0;
        h.ctype = CellIdle;
        h.plane = 3'(p);
        tx_cell[p] = make_cell(h, '0);
      end
    end
    link_tx_valid_o[p] <= 1'b1;
    link_tx_start_o[p] <= (tx_beat[p] == 0);
    link_tx_data_o[p] <= tx_cell[p][BeatBits*tx_beat[p]+:BeatBits];
  endfunction

  // LINK RECEIVE
  function automatic void receive(int p, cell_t frame);
    cell_hdr_t h;
    h = frame[127:0];
    if (h.hcrc != hdr_crc(h)) count("hdr_crc");
    else if (h.ctype > CellKeepalive) count("bad_type");
    else if (h.plane != p) count("bad_plane");
    else if (h.ctype inside {CellData, CellControl} && h.dest != id) count("not_self");
    else if (h.ctype inside {CellData, CellControl} && h.src >= SysAdapters) count("bad_src");
    else if (frame[8*(HeaderBytes+PayloadBytes)+:32] != pay_crc(frame)) count("pay_crc");
    else if (h.ctype == CellData && init_left == 0) arrive(h.src, h.cls, h.seq, frame);
  endfunction

  function automatic void link_rx(int p);
    if (!link_rx_valid_i[p]) return;
    if (link_rx_start_i[p]) begin
      if (rx_beat[p] != 0) count("framing");
      rx_beat[p] = 0;
    end else if (rx_beat[p] == 0) begin
      count("framing");
      return;
    end
    rx_cell[p][BeatBits*rx_beat[p]+:BeatBits] = link_rx_data_i[p];
    rx_beat[p]++;
    if (rx_beat[p] == CellBeats) begin
      rx_beat[p] = 0;
      receive(p, rx_cell[p]);
    end
  endfunction

  // RESEQUENCING
  function automatic void arrive(int src, int cls, int seq, cell_t frame);
    sys_lb_context c;
    int d;
    int unsigned key;
    key = (src << 8) | cls;
    if (!contexts.exists(key)) contexts[key] = new();
    c = contexts[key];
    d = (seq - c.next + SeqMod) % SeqMod;
    if (d == 0) begin
      release_cell(c, frame);
      c.next = (c.next + 1) % SeqMod;
      cascade(c);
    end else if (d < SeqWindow && !c.stored.exists(seq)) begin
      c.stored[seq] = frame;
      if (c.waiting_since < 0) c.waiting_since = env.now;
    end else begin
      count("dup_late");
    end
  endfunction

  function automatic void cascade(sys_lb_context c);
    while (c.stored.exists(c.next)) begin
      release_cell(c, c.stored[c.next]);
      c.stored.delete(c.next);
      c.next = (c.next + 1) % SeqMod;
    end
    c.waiting_since = (c.stored.size() > 0) ? env.now : -1;
  endfunction

  function automatic void gap_timer();
    foreach (contexts[k]) begin
      sys_lb_context c = contexts[k];
      if (c.waiting_since >= 0 && env.now - c.waiting_since > GapTimeout) begin
        count("gap_skip");
        if (c.open) count("gap_discard");
        c.open = 1'b0;
        c.skip = 1'b1;
        c.next = (c.next + 1) % SeqMod;
        cascade(c);
      end
    end
  endfunction

  // REASSEMBLY
  function automatic void complete(sys_lb_context c);
    if (c.pkt.bad) count("bad_discard");
    else out_q.push_back(c.pkt);
    c.open = 1'b0;
  endfunction

  function automatic void release_cell(sys_lb_context c, cell_t frame);
    cell_hdr_t h;
    logic [PayloadBits-1:0] pay;
    int fo, fill, cont, pos, n;
    ich_t ich;
    h = frame[127:0];
    pay = frame[128+:PayloadBits];
    fo = h.first_offset;
    fill = h.fill;
    cont = (fo == OffsetNone) ? fill : fo;
    if (c.skip) begin
      if (fo != OffsetNone) c.skip = 1'b0;
    end else if (c.open && cont > 0) begin
      n = (cont < c.left) ? cont : c.left;
      for (int i = 0; i < n; i++) c.pkt.bytes.push_back(pay[8*i+:8]);
      c.left -= n;
      c.pkt.bad |= h.cont_bad;
      if (c.left == 0) complete(c);
    end
    pos = fo;
    while (fo != OffsetNone && pos + IchBytes <= fill) begin
      ich = pay[8*pos+:64];
      pos += IchBytes;
      c.pkt = new();
      c.pkt.meta.src = h.src;
      c.pkt.meta.port = ich.port;
      c.pkt.meta.cls = ich.cls;
      c.pkt.meta.len = ich.len;
      c.pkt.bad = ich.bad;
      c.left = ich.len;
      c.open = 1'b1;
      n = (c.left < fill - pos) ? c.left : fill - pos;
      for (int i = 0; i < n; i++) c.pkt.bytes.push_back(pay[8*(pos+i)+:8]);
      c.left -= n;
      pos += n;
      if (c.left == 0) complete(c);
    end
  endfunction

  // HOST TRANSMIT, one packet start per beat at lane 1, so no packet starts and ends in
  // one segment
  function automatic void host_tx();
    logic [HostBits-1:0] data;
    host_tx_seg_t [HostSegs-1:0] seg;
    int n, first, last_lane;
    if (host_tx_valid_o && host_tx_ready_i) begin
      out_sent += (out_sent == 0) ? HostBytes - LaneBytes : HostBytes;
      if (out_sent >= out_pkt.bytes.size()) out_pkt = null;
    end
    if (host_tx_valid_o && !host_tx_ready_i) return;
    if (out_pkt == null && out_q.size() > 0 && !host_tx_pause_i[out_q[0].meta.port]) begin
      out_pkt = out_q.pop_front();
      out_sent = 0;
    end
    if (out_pkt == null) begin
      host_tx_valid_o <= 1'b0;
      return;
    end
    data = '0;
    seg = '0;
    first = (out_sent == 0) ? LaneBytes : 0;
    n = out_pkt.bytes.size() - out_sent;
    if (n > HostBytes - first) n = HostBytes - first;
    for (int i = 0; i < n; i++) data[8*(first+i)+:8] = out_pkt.bytes[out_sent+i];
    if (out_sent == 0) begin
      seg[0].sop = 1'b1;
      seg[0].sop_lane = 2'd1;
      seg[0].meta = out_pkt.meta;
    end
    if (out_sent + n == out_pkt.bytes.size()) begin
      last_lane = (first + n - 1) / LaneBytes;
      seg[last_lane/SegLanes].eop = 1'b1;
      seg[last_lane/SegLanes].eop_lane = 2'(last_lane % SegLanes);
      seg[last_lane/SegLanes].eop_bytes = 4'((n - 1) % LaneBytes);
    end
    host_tx_valid_o <= 1'b1;
    host_tx_data_o <= data;
    host_tx_seg_o <= seg;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_left = InitCycles;
      rx_open = 1'b0;
      seq_next.delete();
      cum.delete();
      pointer.delete();
      contexts.delete();
      out_q.delete();
      out_pkt = null;
      for (int p = 0; p < NumPlanes; p++) begin
        txq[p].delete();
        tx_beat[p] = CellBeats;
        rx_beat[p] = 0;
      end
      host_rx_ready_o <= 1'b0;
      host_tx_valid_o <= 1'b0;
      link_tx_valid_o <= '0;
      link_tx_start_o <= '0;
      pready_o <= 1'b0;
      prdata_o <= '0;
      pslverr_o <= 1'b0;
      irq_o <= 1'b0;
    end else begin
      id = adapter_id_i;
      if (host_rx_valid_i && host_rx_ready_o) host_beat();
      for (int p = 0; p < NumPlanes; p++) link_rx(p);
      gap_timer();
      for (int p = 0; p < NumPlanes; p++) link_tx(p);
      host_tx();
      if (init_left > 0) init_left--;
      host_rx_ready_o <= init_left == 0 && queued_cells() < 64;
      pready_o <= psel_i && !penable_i;
      prdata_o <= '0;
      pslverr_o <= 1'b0;
    end
  end

endmodule
