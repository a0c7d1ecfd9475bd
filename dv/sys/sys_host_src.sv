module sys_host_src
  import chb_pkg::*;
  import sys_pkg::*;
#(
  parameter int unsigned Adapter = 0
) (
  input logic clk_i,
  input logic rst_ni,
  output logic valid_o,
  input logic ready_i,
  output logic [HostBits-1:0] data_o,
  output host_rx_seg_t [HostSegs-1:0] seg_o
);

  real next_arrival;
  bit was_on;
  bit in_reset;
  int unsigned counter;
  sys_pkt pending[$];
  sys_pkt cur;
  sys_pkt last_made;
  int cur_sent;
  sys_beat beat;

  // PACKET GENERATION
  function automatic int pick_size();
    int r;
    case (env.size_mode)
      SizeFixed: return env.fixed_size;
      SizeImix: begin
        r = $urandom % 12;
        return (r < 7) ? 64 : ((r < 11) ? 594 : 1518);
      end
      default: return env.size_min + int'($urandom % (env.size_max - env.size_min + 1));
    endcase
  endfunction

  function automatic sys_pkt make_packet(int dst, int port, int cls, int len);
    sys_pkt p;
    int r, acc;
    p = new();
    p.id = {8'(Adapter), 24'(counter)};
    counter++;
    p.src = Adapter;
    p.dst = dst;
    p.port = port;
    p.cls = cls;
    p.kind = KindGood;
    r = $urandom % 1000000;
    acc = 0;
    for (int k = 1; k < NumKinds; k++) begin
      acc += env.err_ppm[k];
      if (r < acc) begin
        p.kind = pkt_kind_e'(k);
        break;
      end
    end
    p.decl_len = len;
    p.wire_len = len;
    case (p.kind)
      KindRunt: begin
        p.decl_len = 20 + $urandom % 44;
        p.wire_len = p.decl_len;
      end
      // A packet of one lane would start and end in one segment, which the bus cannot
      // carry, so a short packet keeps at least two lanes.
      KindShort: p.wire_len = LaneBytes + 1 + $urandom % (len - LaneBytes - 1);
      KindLong: p.wire_len = len + 1 + $urandom % 32;
      default: ;
    endcase
    return p;
  endfunction

  function automatic void arrivals();
    real gap;
    int len;
    sys_pkt p;
    while (env.inject[Adapter].size() > 0) pending.push_back(env.inject[Adapter].pop_front());
    if (!env.src_on[Adapter] || env.src_dests[Adapter].size() == 0) begin
      // A missing end is seen only at the next start, so a source that stops after one
      // sends a good packet to close it.
      if (was_on && last_made != null && last_made.kind == KindNoEop &&
          env.src_dests[Adapter].size() > 0) begin
        len = pick_size();
        p = make_packet(env.src_dests[Adapter][0], env.src_ports[Adapter][0],
                        env.src_classes[Adapter][0], len);
        p.kind = KindGood;
        p.decl_len = len;
        p.wire_len = len;
        p.offered = real'(env.now);
        env.offer(p);
        pending.push_back(p);
      end
      last_made = null;
      was_on = 1'b0;
      return;
    end
    if (!was_on) next_arrival = real'(env.now);
    was_on = 1'b1;
    while (next_arrival <= real'(env.now)) begin
      if (pending.size() >= MaxPending) begin
        env.offer_lost[Adapter]++;
        next_arrival = real'(env.now) + 1.0;
        break;
      end
      p = make_packet(env.src_dests[Adapter][$urandom%env.src_dests[Adapter].size()],
                      env.src_ports[Adapter][$urandom%env.src_ports[Adapter].size()],
                      env.src_classes[Adapter][$urandom%env.src_classes[Adapter].size()],
                      pick_size());
      if (env.mc_permille[Adapter] > 0 && env.mc_src_groups[Adapter].size() > 0 &&
          $urandom % 1000 < env.mc_permille[Adapter]) begin
        p.mcast = 1'b1;
        p.group = env.mc_src_groups[Adapter][$urandom%env.mc_src_groups[Adapter].size()];
        p.wire_dest = env.mc_wild_dest ? int'($urandom % 256) : p.dst;
        p.dst = -1;
      end
      p.offered = next_arrival;
      env.offer(p);
      pending.push_back(p);
      last_made = p;
      gap = real'(p.wire_len) / bytes_per_cycle(env.src_gbps[Adapter]);
      if (env.poisson) gap = -gap * $ln(1.0 - real'($urandom % 1000000) / 1000000.0);
      next_arrival += gap;
    end
  endfunction

  // BEAT BUILDING
  // A segment that holds a start and an end must hold the end first, so a packet that
  // would end in the segment it starts in is moved up until it crosses into the next.
  function automatic sys_beat build_beat();
    sys_beat b;
    sys_pkt p;
    bit has_start, mc_end;
    int lane, lanes, n, mc_end_lane;
    logic [127:0] word;
    if (cur == null && pending.size() == 0) return null;
    b = new();
    if (cur != null) cur.beats++;
    for (int i = 0; i < HostBits / 32; i++) b.data[32*i+:32] = $urandom;
    b.seg = '0;
    for (int s = 0; s < HostSegs; s++) begin
      has_start = 1'b0;
      mc_end = 1'b0;
      b.seg[s].meta = {$urandom, $urandom};
      for (int l = 0; l < SegLanes; l++) begin
        lane = s * SegLanes + l;
        if (cur == null) begin
          if (has_start || pending.size() == 0) break;
          p = pending[0];
          lanes = (p.wire_len + LaneBytes - 1) / LaneBytes;
          if (p.kind != KindNoEop && l + lanes <= SegLanes) continue;
          void'(pending.pop_front());
          cur = p;
          cur.beats = 1;
          cur_sent = 0;
          has_start = 1'b1;
          b.seg[s].sop = 1'b1;
          b.seg[s].sop_lane = 2'(l);
          b.seg[s].meta = '0;
          b.seg[s].meta.dest = 8'(p.dst);
          b.seg[s].meta.port = 4'(p.port);
          b.seg[s].meta.cls = 3'(p.cls);
          b.seg[s].meta.len = 14'(p.decl_len);
          if (p.mcast) begin
            b.seg[s].meta.dest = 8'(p.wire_dest);
            b.seg[s].meta.mcast = 1'b1;
            b.seg[s].meta.group = 12'(p.group);
            // design review R5: a multicast jumbo ends and another multicast packet starts
            if (mc_end) env.mc_shared_segments++;
            if (mc_end && mc_end_lane == 1 && l == 2) env.mc_r5_segments++;
          end
          b.sops.push_back(p);
        end
        n = cur.wire_len - cur_sent;
        if (n > LaneBytes) n = LaneBytes;
        b.bytes += n;
        word = b.data[128*lane+:128];
        for (int k = 0; k < n; k++) word[8*k+:8] = data_byte(cur.id, cur_sent + k);
        b.data[128*lane+:128] = word;
        cur_sent += n;
        if (cur_sent == cur.wire_len) begin
          if (cur.kind != KindNoEop) begin
            b.seg[s].eop = 1'b1;
            b.seg[s].eop_lane = 2'(l);
            b.seg[s].eop_bytes = 4'(n - 1);
            b.seg[s].err = (cur.kind == KindHostErr);
          end
          if (cur.mcast && cur.wire_len == MaxPktBytes) begin
            mc_end = 1'b1;
            mc_end_lane = l;
          end
          b.eops.push_back(cur);
          cur = null;
        end
      end
    end
    return b;
  endfunction

  // A reset loses the beat on the bus and the packet in progress.
  function automatic void abort_all();
    if (beat != null) begin
      foreach (beat.eops[i]) if (beat.eops[i].sop_in >= 0) env.abort(beat.eops[i]);
    end
    if (cur != null && cur.sop_in >= 0) env.abort(cur);
    beat = null;
    cur = null;
  endfunction

  function automatic void accept(sys_beat b);
    if (env.in_window(env.now)) env.acc_bytes[Adapter] += b.bytes;
    foreach (b.sops[i]) env.sop_in(b.sops[i]);
    foreach (b.eops[i]) if (b.eops[i].sop_in >= 0) env.eop_in(b.eops[i]);
  endfunction

  // BUS
  initial begin
    valid_o = 1'b0;
    data_o = '0;
    seg_o = '0;
  end

  always @(posedge clk_i) begin
    bit active;
    active = rst_ni || env.release_at[Adapter] == env.now;
    if (!rst_ni && ready_i === 1'b1) env.fail($sformatf("adapter %0d host receive ready high in reset", Adapter));
    if (rst_ni && $isunknown(ready_i)) env.fail($sformatf("adapter %0d host receive ready unknown", Adapter));
    arrivals();
    if (!active) begin
      if (!in_reset) abort_all();
      in_reset = 1'b1;
    end else begin
      if (in_reset) env.first_after_reset[Adapter] = (beat != null && beat.sops.size() > 0) ? beat.sops[0] : null;
      in_reset = 1'b0;
      if (valid_o && env.in_window(env.now)) begin
        env.src_valid_cycles[Adapter]++;
        if (!ready_i) env.src_held_cycles[Adapter]++;
      end
      if (valid_o && ready_i) begin
        accept(beat);
        beat = null;
      end
    end
    if (beat == null) beat = build_beat();
    valid_o <= (beat != null);
    if (beat != null) begin
      data_o <= beat.data;
      seg_o <= beat.seg;
    end
  end

endmodule
