package sys_pkg;
  import chb_pkg::*;

  // SYSTEM
  localparam int unsigned SysAdapters = 4;
  localparam int unsigned CellBits = CellBeats * BeatBits;
  localparam real CyclesPerUs = 575.0;
  localparam int unsigned SeqMod = 1 << SeqW;
  localparam int unsigned MaxPending = 64;  // packets a source holds before it stops offering
  localparam longint StallLimit = 20000;  // cycles a flow may wait for a sequence at fabric entry
  localparam longint SettleCycles = 200;  // cycles to learn a flow's first sequence after a reset
  localparam int unsigned MaxReports = 40;
  localparam int unsigned BinCycles = 16;
  localparam longint FloodDrain = 256;  // a full control receive queue empties within this
  localparam int unsigned MaxSkewCycles = 1150;  // 2 us
  localparam longint SplitWindow = 600;  // a build's second cell enters a plane within this
  localparam int unsigned MalformedKinds = 6;
  // Sorting in the Verilator model treats int queues as unsigned, so delay excesses
  // are kept offset by this bias and are never negative while sorted.
  localparam int ExcessBias = 1 << 30;
  localparam int unsigned McGroupBits = 256;  // destination bitmap of a group
  // A start may wait in the input buffer and in parse behind the replay of earlier copies
  // before its group is looked up, so a packet taken up to this many cycles before a
  // group write, or McAfterWrite cycles after it, may use either contents.
  localparam longint McBeforeWrite = 2000;
  localparam longint McAfterWrite = 16;

  typedef logic [CellBits-1:0] cell_t;

  // Counters that no stimulus of these tests should move
  localparam string ZeroCounts[18] = '{
    "bad_dest", "ctrl_overrun", "flush_cells", "msg_malformed", "grant_over_cap", "report_bad",
    "release_bad", "ahead_drop", "unsynced", "stash_full", "no_buffer", "no_handle",
    "framing", "bad_type", "bad_src", "bad_plane", "rx_overrun", "tx_down_drop"
  };

  typedef enum int {
    KindGood,
    KindRunt,
    KindShort,
    KindLong,
    KindNoEop,
    KindHostErr
  } pkt_kind_e;
  localparam int unsigned NumKinds = 6;

  // Fault a cell carries through a plane
  typedef enum int {
    FaultNone,
    FaultHeader,
    FaultPayload,
    FaultDuplicate,
    FaultMisroute,
    FaultControl
  } fault_e;

  typedef enum int {
    SizeFixed,
    SizeImix,
    SizeRandom
  } size_mode_e;

  // HELPERS
  function automatic logic [7:0] data_byte(logic [31:0] id, int unsigned i);
    logic [31:0] x;
    if (i < 4) return id[8*i+:8];
    x = id * 32'h9E37_79B1 + 32'(i >> 2) * 32'h85EB_CA6B;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x[8*(i%4)+:8];
  endfunction

  function automatic logic [127:0] lane_bytes(logic [31:0] id, int unsigned first, int unsigned count);
    logic [127:0] lane;
    lane = '0;
    for (int unsigned b = 0; b < count; b++) lane[8*b+:8] = data_byte(id, first + b);
    return lane;
  endfunction

  function automatic int unsigned flow_key(int src, int dst, int port, int cls);
    return (src << 16) | (dst << 8) | (port << 4) | cls;
  endfunction

  function automatic int unsigned stream_key(int src, int dst, int cls);
    return (src << 16) | (dst << 8) | cls;
  endfunction

  function automatic longint cell_key(int src, int dst, int cls, int seq);
    return (longint'(src) << 40) | (longint'(dst) << 32) | (longint'(cls) << 16) | longint'(seq);
  endfunction

  function automatic real gbps(longint bytes, longint cycles);
    if (cycles <= 0) return 0.0;
    return real'(bytes) * 8.0 * (CyclesPerUs / 1000.0) / real'(cycles);
  endfunction

  function automatic real bytes_per_cycle(real rate_gbps);
    return rate_gbps * 1000.0 / 8.0 / CyclesPerUs;
  endfunction

  // CRC, table driven and written apart from the package functions
  logic [31:0] crc32c_table[256];
  logic [15:0] crc16_table[256];
  bit crc_tables_ready = 1'b0;

  function automatic void crc_init();
    logic [31:0] c;
    logic [15:0] h;
    for (int i = 0; i < 256; i++) begin
      c = 32'(i);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      crc32c_table[i] = c;
      h = 16'(i) << 8;
      for (int k = 0; k < 8; k++) h = h[15] ? ((h << 1) ^ 16'h1021) : (h << 1);
      crc16_table[i] = h;
    end
    crc_tables_ready = 1'b1;
  endfunction

  function automatic logic [15:0] hdr_crc(logic [127:0] hdr);
    logic [15:0] h;
    if (!crc_tables_ready) crc_init();
    h = 16'hFFFF;
    for (int b = 15; b >= 2; b--) h = (h << 8) ^ crc16_table[h[15:8]^hdr[8*b+:8]];
    return h;
  endfunction

  function automatic logic [31:0] pay_crc(cell_t frame);
    logic [31:0] c;
    if (!crc_tables_ready) crc_init();
    c = 32'hFFFF_FFFF;
    for (int b = HeaderBytes; b < HeaderBytes + PayloadBytes; b++)
      c = (c >> 8) ^ crc32c_table[c[7:0]^frame[8*b+:8]];
    return ~c;
  endfunction

  function automatic cell_t make_cell(cell_hdr_t hdr, logic [PayloadBits-1:0] payload);
    cell_t frame;
    frame = '0;
    frame[128+:PayloadBits] = payload;
    hdr.hcrc = hdr_crc(hdr);
    frame[127:0] = hdr;
    frame[8*(HeaderBytes+PayloadBytes)+:32] = pay_crc(frame);
    return frame;
  endfunction

  // PACKET RECORD
  class sys_pkt;
    logic [31:0] id;
    int src, dst, port, cls;
    int decl_len, wire_len;
    pkt_kind_e kind;
    longint sop_in = -1, eop_in = -1;
    longint first_cell = -1, eop_out = -1;
    logic [31:0] first_cum;  // credit_cum of the cell that holds the start
    real offered = -1.0;  // arrival time at the source, before any backpressure
    real ref_done, ref_done_taken;
    bit seen, lost, tolerant, delivered, aborted;
    string why;
    longint cells[$];
    // multicast: the packet as sent holds one copy per system destination, and each
    // group contents it may have been looked up with
    bit mcast;
    int group;
    int wire_dest = -1;  // destination field of a multicast start
    int beats;  // host beats the packet touches as placed
    sys_pkt copies[SysAdapters];
    sys_pkt parent;
    logic [SysAdapters-1:0] versions[$];
    function int unsigned flow();
      return flow_key(src, dst, port, cls);
    endfunction
    function string name();
      if (mcast || parent != null)
        return $sformatf("%08h (%0d->%0d port %0d class %0d, %0d B, group %0d)", id, src, dst, port,
                         cls, decl_len, parent != null ? parent.group : group);
      return $sformatf("%08h (%0d->%0d port %0d class %0d, %0d B)", id, src, dst, port, cls, decl_len);
    endfunction
    // A copy is required when every contents its group may have had holds its destination.
    function bit required();
      if (parent == null) return 1'b1;
      foreach (parent.versions[v]) if (!parent.versions[v][dst]) return 1'b0;
      return 1'b1;
    endfunction
    function bit allowed();
      if (parent == null) return 1'b1;
      foreach (parent.versions[v]) if (parent.versions[v][dst]) return 1'b1;
      return 1'b0;
    endfunction
    // A copy that no contents requires and that never entered the fabric is not expected.
    function bit unused();
      return parent != null && !seen && !required();
    endfunction
  endclass

  class sys_flow;
    sys_pkt q[$];
  endclass

  // HOST BEAT
  class sys_beat;
    logic [HostBits-1:0] data;
    host_rx_seg_t [HostSegs-1:0] seg;
    sys_pkt sops[$];
    sys_pkt eops[$];
    int bytes;
  endclass

  // APB REQUEST
  class sys_apb_req;
    bit write;
    logic [15:0] addr;
    logic [31:0] wdata, rdata;
    bit slverr, done, aborted;
    longint started = -1;  // cycle of the setup phase
  endclass

  // CELL STREAM OF ONE FLOW AT FABRIC ENTRY
  class sys_stream;
    int src, dst, cls;
    bit started;
    int next_seq;
    longint settle_until;
    cell_t cells[int];
    longint times[int];
    bit faults[int];
    int planes[int];
    longint stall_since;
    bit cum_known;
    logic [31:0] cum;
    longint on_plane[NumPlanes];
    int last_on_link[NumPlanes];
    int last_evidence_on_link[NumPlanes];  // latest cell sent without no_evidence
    int handed;  // cells handed back by a link, each of which may move one cell between planes
    // Round restarts the balance check allows for: one for the round that was under way
    // when the count started, and one for each change of the source's live set by a long
    // stall since. Counted from the start of a round the spread is at most one.
    int live_changes;
    bit handed_seq[int];
    logic [NumPlanes-1:0] offered_seq[int];  // links on which the cell stood on offer
    bit open, blind, mismatch, fault, imbalanced;
    int left, done;
    logic [31:0] tag;
    ich_t ich;
    sys_pkt pkt;
    longint first;
    logic [31:0] first_cum;
    longint keys[$];
    function new(int s, int d, int c);
      src = s;
      dst = d;
      cls = c;
      foreach (last_on_link[p]) last_on_link[p] = -1;
      foreach (last_evidence_on_link[p]) last_evidence_on_link[p] = -1;
    endfunction
  endclass

  class sys_env;
    // CONFIGURATION
    string test = "a2a";
    int unsigned seed = 1;
    longint now;
    longint max_cycles = 400000;
    longint warm = 3000, measure = 15000, drain = 40000, settle = 2500;
    longint win_start = -1, win_end = -1;
    real src_gbps[SysAdapters];
    int src_dests[SysAdapters][$];
    int src_ports[SysAdapters][$];
    int src_classes[SysAdapters][$];
    bit src_on[SysAdapters];
    size_mode_e size_mode = SizeFixed;
    int fixed_size = 1500;
    int size_min = 64, size_max = MaxPktBytes;
    bit poisson;
    int err_ppm[NumKinds];
    int ready_permille = 950;
    int pause_ppm, pause_min = 100, pause_max = 1000;
    int plane_delay[NumPlanes];
    int hdr_ppb, pay_ppb, drop_ppb, dup_ppb, mis_ppb, ctrl_drop_ppb, ctrl_bad_ppb;
    int bubble_permille[NumPlanes];
    int tx_stall_permille;
    int xoff_on = 48, xoff_off = 24;
    int ka_interval = 512, fabric_interval = 1024;
    bit idle_cells = 1'b1;
    bit pulled[NumPlanes];
    real port_gbps[NumPorts];
    bit spray_check = 1'b1;
    bit allow_adm_drop, allow_src_gap;
    bit track_cells;
    bit first_transfer = 1'b1;
    int target_src, target_dst, target_cls;  // flow of the targeted faults
    int drop_seqs[$];  // sequences of the targeted flow dropped once in a plane
    int drop_arm_seq;  // the drops wait until the flow reaches this sequence
    bit drop_armed;
    int late_dup_seq = -1, late_dup_extra;
    bit xoff_forced[NumPlanes][NumClasses];  // xoff a test holds on a plane
    bit link_down[NumPlanes][SysAdapters];  // one adapter's PCS link held down
    bit cut[SysAdapters][SysAdapters];  // every cell from a source to a destination dropped
    bit tx_hold[NumPlanes][SysAdapters];  // transmit ready held low on one adapter's link
    int adapter_count = SysAdapters;  // GLB count of the adapters below it, the rest cut off

    // STATE
    int errors;
    int misses;
    longint release_at[SysAdapters];
    longint count_from[SysAdapters];  // first cycle of the counters, after a reset of one adapter
    longint tol_until[SysAdapters];
    longint tol_all_until = -1;
    longint tol_stream[int unsigned];
    sys_apb_req apb_q[SysAdapters][$];
    sys_pkt inject[SysAdapters][$];
    sys_pkt first_after_reset[SysAdapters];
    sys_pkt pkts[logic [31:0]];
    sys_flow ingress_q[int unsigned];
    sys_flow deliver_q[int unsigned];
    sys_stream streams[int unsigned];
    real port_free[int unsigned];
    real port_free_taken[int unsigned];
    real in_free[SysAdapters];
    longint cell_arrival[longint];
    longint grant_seen[int unsigned][$];
    logic [15:0] grant_count_seen[int unsigned][$];  // beside grant_seen, the count each carried

    // STATISTICS
    longint sent_pkts[SysAdapters][NumKinds];
    longint acc_bytes[SysAdapters];
    longint offer_lost[SysAdapters];
    longint del_flow_bytes[int unsigned];
    longint del_dst_bytes[SysAdapters];
    longint del_pkts, del_bytes_all;
    longint out_total[SysAdapters];  // host transmit bytes of the whole run
    longint port_bytes[SysAdapters][NumPorts];  // bytes of delivered packets by egress port
    longint lat_sum, lat_count;
    longint bin_bytes[$];
    int excess[NumClasses][$];
    int excess_taken[NumClasses][$];
    longint lost_fault[SysAdapters];
    longint lost_ingress[SysAdapters][NumClasses];
    longint lost_tolerant, lost_tolerant_ingress, lost_source_gap;
    longint bad_entered[SysAdapters];
    longint bad_discard_exp[SysAdapters];
    longint seen_from[SysAdapters];
    longint taken_from[SysAdapters];  // packets taken on the host bus while counted
    longint placed[SysAdapters][NumKinds];
    longint cell_hdr_bad[SysAdapters], cell_pay_bad[SysAdapters], cell_misrouted[SysAdapters];
    longint cell_dup[SysAdapters], cell_lost_data[SysAdapters];
    longint xoff_worst = -1, pause_worst = -1;
    longint xoff_rises, pause_rises;
    longint edge_ends;
    longint imbalanced_cells;
    longint handed_cells;
    longint lane_order_breaks[SysAdapters];
    longint faults_injected[string];
    longint got_cnt[SysAdapters][string];
    bit counters_read[SysAdapters];

    // FAULT AND RECOVERY TESTS
    longint exp_add[SysAdapters][string];  // expected counts beyond the model's own
    bit count_floor[SysAdapters][string];  // counters checked as a lower bound only
    longint src_gap_cells[SysAdapters];  // sequence numbers that never reached a plane, by destination
    longint pulled_lost[SysAdapters];  // data cells lost inside a pulled plane, by destination
    longint partial_in;  // data cells cut on their way into a pulled plane
    cell_t forge_q[NumPlanes][SysAdapters][$];  // cells a plane sends next, ahead of its queue
    cell_t held_q[NumPlanes][SysAdapters][$];
    int hold_grant_to = -1, hold_grant_from = -1, hold_grant_cls = -1;
    logic [15:0] last_grant[int unsigned];  // by stream_key(receiver, sender, class)
    logic [15:0] last_report[int unsigned];
    logic [15:0] last_report_grant[int unsigned];
    int flood_to = -1;  // adapter that gets control cells in every idle slot
    longint flood_from, flood_until;
    longint flood_sent[SysAdapters];  // flood cells delivered
    longint ctrl_during[SysAdapters];  // other control cells delivered in the flood and its drain
    bit held_port[SysAdapters][NumPorts];  // ports paused by the test
    bit ready_held[SysAdapters];  // host transmit ready held low by the test
    int watch_src = -1, watch_dst, watch_cls;  // flow whose cells on forged credit are counted
    logic [15:0] real_grant;  // newest grant of the watched flow that a destination sent
    bit real_grant_seen;
    logic [15:0] sent_grant;  // newest grant of the watched flow that entered a plane
    bit sent_grant_seen;
    longint forged_credit_cells;  // watched cells beyond every grant the destination sent
    bit ctrl_fault_plane[NumPlanes];  // planes whose control cells are dropped and corrupted
    int ctrl_hold_to = -1;  // adapter whose control cells the planes hold back
    int burst_to = -1;  // adapter that gets control bursts
    int burst_every = 1;  // slots from one burst cell to the next on each plane
    bit burst_full;  // stale reports beside the grants, one malformed message a cell
    bit burst_bad_plane[NumPlanes];  // planes that corrupt some of their burst cells
    longint burst_made[NumPlanes];
    longint burst_good, burst_bad, burst_malformed;  // burst cells delivered and their malformed messages
    int burst_at[longint];  // burst cells by the cycle of their first beat

    // CONTROL MESSAGES AT FABRIC ENTRY
    bit msg_check;
    longint msg_from = -1;  // report numbers are followed from the start of traffic
    bit report_nums[int unsigned][int];  // by stream_key(source, destination, class)
    string grant_counts[int unsigned][int];  // counts without sync and where they were sent, by stream_key(receiver, sender, class)
    int sync_counts[int unsigned][$];
    logic [15:0] rx_grant_last[int unsigned];  // newest grant delivered, by stream_key(receiver, sender, class)
    longint rx_grant_total[int unsigned];  // the same count, unwrapped
    longint msg_cells[MaxMsgs+1];  // control cells entering the planes, by message count
    longint full_at[int unsigned];  // last full cell, by stream_key(source, destination, 0)
    longint split_cells;  // cells of one or two messages soon after a full cell to their destination
    longint cells_credit_checked;
    longint repeated_grants;  // grant counts sent again without sync

    // MULTICAST
    int mc_permille[SysAdapters];  // share of a source's packets that are multicast
    int mc_src_groups[SysAdapters][$];
    bit mc_wild_dest;  // multicast starts carry any destination field
    logic [McGroupBits-1:0] mc_groups[SysAdapters][int];  // the model's copy of each table
    logic [McGroupBits-1:0] mc_before[SysAdapters][int];
    longint mc_written_at[SysAdapters][int];
    sys_pkt mc_recent[SysAdapters][int][$];
    longint mc_empty_sent[SysAdapters];
    longint mc_packets, mc_ambiguous, mc_shared_segments, mc_r5_segments;
    longint src_valid_cycles[SysAdapters], src_held_cycles[SysAdapters];
    longint src_mc_taken[SysAdapters];
    longint data_cells;

    // PACING
    int pace_dst = -1;  // destination whose data cells are logged as they enter the planes
    longint pace_sent_at[$];
    int pace_sent_bytes[$];

    function new();
      foreach (src_gbps[a]) begin
        src_gbps[a] = 400.0;
        src_on[a] = 1'b0;
        release_at[a] = -1;
        count_from[a] = -1;
        tol_until[a] = -1;
      end
      foreach (plane_delay[p]) plane_delay[p] = 50;
      foreach (ctrl_fault_plane[p]) ctrl_fault_plane[p] = 1'b1;
      foreach (port_gbps[p]) port_gbps[p] = 120.0;
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= MaxReports) $display("ERROR at cycle %0d: %s", now, msg);
      if (errors == MaxReports) $display("ERROR further errors are counted, not printed");
    endfunction

    // A figure short of its target is reported apart from the errors, by the name that the
    // known issues list, so that a listed miss excuses nothing else.
    function void miss(string name, string msg);
      misses++;
      $display("TARGET MISS: %s at cycle %0d: %s", name, now, msg);
    endfunction

    function void injected(string kind);
      if (!faults_injected.exists(kind)) faults_injected[kind] = 0;
      faults_injected[kind]++;
    endfunction

    function bit in_window(longint t);
      return win_start >= 0 && t >= win_start && t < win_end;
    endfunction

    // HOST INGRESS
    function void sop_in(sys_pkt p);
      int unsigned f;
      p.sop_in = now;
      pkts[p.id] = p;
      if (now >= count_from[p.src]) sent_pkts[p.src][p.kind]++;
      if (p.mcast) begin
        if (now < tol_until[p.src] || now < tol_all_until) p.tolerant = 1'b1;
      end else if (tolerant_at(p.src, p.dst, p.cls)) begin
        p.tolerant = 1'b1;
      end
      if (p.kind == KindRunt) return;
      if (p.mcast) begin
        mc_expand(p);
        return;
      end
      f = p.flow();
      if (!ingress_q.exists(f)) begin
        ingress_q[f] = new();
        deliver_q[f] = new();
      end
      ingress_q[f].q.push_back(p);
      if (p.kind == KindGood) deliver_q[f].q.push_back(p);
    endfunction

    function bit tolerant_at(int src, int dst, int cls);
      int unsigned k;
      k = stream_key(src, dst, cls);
      return now < tol_until[src] || now < tol_until[dst] || now < tol_all_until ||
             (tol_stream.exists(k) && now < tol_stream[k]);
    endfunction

    // MULTICAST
    function logic [SysAdapters-1:0] mc_dests(int a, int group);
      logic [McGroupBits-1:0] bits;
      bits = mc_groups[a].exists(group) ? mc_groups[a][group] : '0;
      return Multicast ? bits[SysAdapters-1:0] : '0;
    endfunction

    // Software writes one 32-bit word. Packets of the group taken shortly before may not
    // have been looked up yet, so they may use the new contents too.
    function void mc_write(int a, int group, int word, logic [31:0] data);
      logic [McGroupBits-1:0] bits;
      logic [SysAdapters-1:0] after;
      bits = mc_groups[a].exists(group) ? mc_groups[a][group] : '0;
      mc_before[a][group] = bits;
      bits[32*word+:32] = data;
      mc_groups[a][group] = bits;
      mc_written_at[a][group] = now;
      after = mc_dests(a, group);
      if (!mc_recent[a].exists(group)) return;
      while (mc_recent[a][group].size() > 0 && mc_recent[a][group][0].sop_in < now - McBeforeWrite)
        void'(mc_recent[a][group].pop_front());
      for (int i = 0; i < mc_recent[a][group].size(); i++) begin
        sys_pkt p = mc_recent[a][group][i];
        bit known;
        known = 1'b0;
        foreach (p.versions[v]) if (p.versions[v] == after) known = 1'b1;
        if (!known) begin
          p.versions.push_back(after);
          if (p.versions.size() == 2) mc_ambiguous++;
        end
      end
    endfunction

    function logic [SysAdapters-1:0] mc_before_dests(int a, int group);
      logic [McGroupBits-1:0] bits;
      bits = mc_before[a][group];
      return Multicast ? bits[SysAdapters-1:0] : '0;
    endfunction

    // One copy per system destination goes into the flow queues in host order, and the
    // group contents decide which of them must arrive.
    function void mc_expand(sys_pkt p);
      logic [SysAdapters-1:0] cur, any;
      cur = mc_dests(p.src, p.group);
      p.versions.delete();
      p.versions.push_back(cur);
      if (mc_written_at[p.src].exists(p.group) && now <= mc_written_at[p.src][p.group] + McAfterWrite &&
          mc_before_dests(p.src, p.group) != cur) begin
        p.versions.push_back(mc_before_dests(p.src, p.group));
        mc_ambiguous++;
      end
      any = '0;
      foreach (p.versions[v]) any |= p.versions[v];
      mc_packets++;
      if (now >= count_from[p.src]) src_mc_taken[p.src]++;
      mc_recent[p.src][p.group].push_back(p);
      if (any == '0) begin
        if (now >= count_from[p.src]) mc_empty_sent[p.src]++;
        return;
      end
      for (int d = 0; d < SysAdapters; d++) begin
        sys_pkt c;
        int unsigned f;
        c = new();
        c.id = p.id;
        c.src = p.src;
        c.dst = d;
        c.port = p.port;
        c.cls = p.cls;
        c.kind = p.kind;
        c.decl_len = p.decl_len;
        c.wire_len = p.wire_len;
        c.sop_in = now;
        c.offered = p.offered;
        c.parent = p;
        c.tolerant = p.tolerant | tolerant_at(p.src, d, p.cls);
        p.copies[d] = c;
        f = c.flow();
        if (!ingress_q.exists(f)) begin
          ingress_q[f] = new();
          deliver_q[f] = new();
        end
        ingress_q[f].q.push_back(c);
        if (c.kind == KindGood) deliver_q[f].q.push_back(c);
      end
    endfunction

    // The record a cell or a delivery of this tag at destination d stands for.
    function sys_pkt find_copy(logic [31:0] tag, int d, string where);
      sys_pkt p;
      if (!pkts.exists(tag)) return null;
      p = pkts[tag];
      if (!p.mcast) return p;
      if (d < 0 || d >= SysAdapters || p.copies[d] == null) begin
        fail($sformatf("multicast packet %s %s at adapter %0d, which its group never held", p.name(),
                       where, d));
        return null;
      end
      if (!p.copies[d].allowed())
        fail($sformatf("multicast packet %s %s at adapter %0d, outside its group", p.name(), where, d));
      return p.copies[d];
    endfunction

    // Every packet whose group was rewritten around its start must have used one
    // contents for all its copies.
    function void mc_final_check();
      foreach (pkts[id]) begin
        sys_pkt p;
        logic [SysAdapters-1:0] seen_set, lost_set;
        bit fits;
        p = pkts[id];
        if (!p.mcast || p.kind == KindRunt || p.copies[0] == null) continue;
        seen_set = '0;
        lost_set = '0;
        for (int d = 0; d < SysAdapters; d++) begin
          if (p.copies[d].seen) seen_set[d] = 1'b1;
          else if (p.copies[d].tolerant || p.copies[d].why == "it was dropped at ingress") lost_set[d] = 1'b1;
        end
        fits = 1'b0;
        foreach (p.versions[v])
          if ((seen_set & ~p.versions[v]) == '0 && ((p.versions[v] & ~seen_set & ~lost_set) == '0)) fits = 1'b1;
        if (!fits)
          fail($sformatf("multicast packet %s entered the fabric for destinations %b, which no contents of its group gives (%p)",
                         p.name(), seen_set, p.versions));
      end
    endfunction

    // The ideal switch serves each egress port first come first served at the port rate,
    // cutting through from the start of a packet. Its arrivals are the source's own,
    // carried by a host bus that is never held back, so the adapter's backpressure
    // counts in its delay. Packets are queued in the order the sources made them.
    function void offer(sys_pkt p);
      int unsigned o;
      real sop, eop, start;
      sop = (p.offered > in_free[p.src]) ? p.offered : in_free[p.src];
      eop = sop + real'((p.wire_len + LaneBytes - 1) / LaneBytes) / real'(HostSegs * SegLanes);
      in_free[p.src] = eop;
      if (p.kind != KindGood || p.mcast) return;
      o = p.dst * NumPorts + p.port;
      if (!port_free.exists(o)) port_free[o] = 0.0;
      start = (sop > port_free[o]) ? sop : port_free[o];
      port_free[o] = start + real'(p.decl_len) / bytes_per_cycle(port_gbps[p.port]);
      p.ref_done = (port_free[o] > eop) ? port_free[o] : eop;
    endfunction

    // The same switch fed the times the adapter took each packet, in the order the
    // packets ended, for comparison.
    function void eop_in(sys_pkt p);
      int unsigned o;
      real start, rate;
      p.eop_in = now;
      if (p.mcast) begin
        foreach (p.copies[d]) begin
          if (p.copies[d] == null) continue;
          p.copies[d].eop_in = now;
          p.copies[d].ref_done = real'(now);
          p.copies[d].ref_done_taken = real'(now);
        end
        return;
      end
      if (p.kind != KindGood) return;
      o = p.dst * NumPorts + p.port;
      if (!port_free_taken.exists(o)) port_free_taken[o] = 0.0;
      rate = bytes_per_cycle(port_gbps[p.port]);
      start = (real'(p.sop_in) > port_free_taken[o]) ? real'(p.sop_in) : port_free_taken[o];
      port_free_taken[o] = start + real'(p.decl_len) / rate;
      p.ref_done_taken = (port_free_taken[o] > real'(p.eop_in)) ? port_free_taken[o] : real'(p.eop_in);
      if (p.offered < 0.0) p.ref_done = p.ref_done_taken;
    endfunction

    function void abort(sys_pkt p);
      p.aborted = 1'b1;
      p.tolerant = 1'b1;
      foreach (p.copies[d]) if (p.copies[d] != null) abort(p.copies[d]);
    endfunction

    // Packets to or from an adapter that resets, or anywhere when a plane is pulled,
    // may be lost, but every loss must still be counted.
    function void tolerate(int adapter, longint end_cycle);
      foreach (deliver_q[f]) begin
        foreach (deliver_q[f].q[i]) begin
          sys_pkt p = deliver_q[f].q[i];
          if (adapter < 0 || p.src == adapter || p.dst == adapter) p.tolerant = 1'b1;
        end
      end
      foreach (ingress_q[f]) begin
        foreach (ingress_q[f].q[i]) begin
          sys_pkt p = ingress_q[f].q[i];
          if (adapter < 0 || p.src == adapter || p.dst == adapter) p.tolerant = 1'b1;
        end
      end
      foreach (streams[k]) begin
        if (streams[k].pkt != null && (adapter < 0 || streams[k].src == adapter ||
                                       streams[k].dst == adapter))
          streams[k].pkt.tolerant = 1'b1;
      end
      if (adapter < 0) tol_all_until = end_cycle;
      else tol_until[adapter] = end_cycle;
    endfunction

    // Packets of one flow, such as a flushed VOQ, may be lost up to end_cycle, those already
    // in the fabric included.
    function void tolerate_stream(int src, int dst, int cls, longint end_cycle);
      int unsigned k;
      k = stream_key(src, dst, cls);
      foreach (deliver_q[f]) begin
        foreach (deliver_q[f].q[i]) begin
          sys_pkt p = deliver_q[f].q[i];
          if (stream_key(p.src, p.dst, p.cls) == k) p.tolerant = 1'b1;
        end
      end
      foreach (ingress_q[f]) begin
        foreach (ingress_q[f].q[i]) begin
          sys_pkt p = ingress_q[f].q[i];
          if (stream_key(p.src, p.dst, p.cls) == k) p.tolerant = 1'b1;
        end
      end
      if (streams.exists(k) && streams[k].pkt != null) streams[k].pkt.tolerant = 1'b1;
      tol_stream[k] = end_cycle;
    endfunction

    function void lose(sys_pkt p, string why);
      if (p.lost) return;
      if (p.delivered) fail({"packet ", p.name(), " was delivered although ", why});
      p.lost = 1'b1;
      p.why = why;
    endfunction

    // FABRIC ENTRY CHECKS
    function bit check_tx_cell(int a, int plane, cell_t frame);
      cell_hdr_t h;
      bit ok;
      h = frame[127:0];
      ok = 1'b1;
      if (h.hcrc != hdr_crc(h)) begin
        fail($sformatf("adapter %0d link %0d sent a cell with a bad header CRC", a, plane));
        return 1'b0;
      end
      if (frame[8*(HeaderBytes+PayloadBytes)+:32] != pay_crc(frame)) begin
        fail($sformatf("adapter %0d link %0d sent a %s cell with a bad payload CRC", a, plane,
                       h.ctype.name()));
        ok = 1'b0;
      end
      if (h.plane != plane) begin
        fail($sformatf("adapter %0d link %0d sent plane field %0d", a, plane, h.plane));
        ok = 1'b0;
      end
      if (h.reserved != 0) begin
        fail($sformatf("adapter %0d link %0d sent reserved header bits %h", a, plane, h.reserved));
        ok = 1'b0;
      end
      case (h.ctype)
        CellIdle, CellKeepalive: begin
          if (frame[128+:PayloadBits] != '0) begin
            fail($sformatf("adapter %0d link %0d sent a %s cell with a nonzero payload", a, plane,
                           h.ctype.name()));
            ok = 1'b0;
          end
        end
        CellData: begin
          if (h.src != a || h.dest >= SysAdapters || h.cls >= NumClasses || h.fill == 0 ||
              h.fill > PayloadBytes || h.msg_count != 0 ||
              (h.first_offset != OffsetNone && h.first_offset >= h.fill)) begin
            fail($sformatf("adapter %0d link %0d sent a malformed data header %h", a, plane, h));
            ok = 1'b0;
          end
        end
        CellControl: begin
          if (h.src != a || h.dest >= SysAdapters || h.msg_count == 0 || h.msg_count > MaxMsgs) begin
            fail($sformatf("adapter %0d link %0d sent a malformed control header %h", a, plane, h));
            ok = 1'b0;
          end else begin
            for (int m = 0; m < MaxMsgs; m++) begin
              ctrl_msg_t msg;
              msg = frame[128+128*m+:128];
              if (m >= h.msg_count) begin
                if (msg != '0) begin
                  fail($sformatf("adapter %0d link %0d sent a nonzero unused message slot %0d", a,
                                 plane, m));
                  ok = 1'b0;
                end
              end else if (!(msg.mtype inside {MsgReport, MsgGrant, MsgResyncReq, MsgResyncAck}) ||
                           msg.sender != a || msg.cls >= NumClasses) begin
                fail($sformatf("adapter %0d link %0d sent a malformed message %h", a, plane, msg));
                ok = 1'b0;
              end
            end
            if (frame[128+8*(16*MaxMsgs)+:8*(PayloadBytes-16*MaxMsgs)] != '0) begin
              fail($sformatf("adapter %0d link %0d sent nonzero control tail bytes", a, plane));
              ok = 1'b0;
            end
          end
        end
        default: begin
          fail($sformatf("adapter %0d link %0d sent cell type %0d", a, plane, h.ctype));
          ok = 1'b0;
        end
      endcase
      return ok;
    endfunction

    // A cell handed back by a link leaves on another plane, so it may follow later cells
    // of its flow there, and each such cell may add two to the flow's spread over planes.
    function void handed_back(int a, cell_hdr_t h);
      sys_stream s;
      s = get_stream(a, h.dest, h.cls);
      handed_cells++;
      if (!s.handed_seq.exists(int'(h.seq))) s.handed++;
      s.handed_seq[int'(h.seq)] = 1'b1;
    endfunction

    // A cell on offer cannot start, so a later cell of its flow may pass it on its link.
    // The passing cell must then carry no_evidence, since the cell on offer may still follow.
    function void offered(int a, int link, cell_hdr_t h);
      sys_stream s;
      s = get_stream(a, h.dest, h.cls);
      if (!s.offered_seq.exists(int'(h.seq))) s.offered_seq[int'(h.seq)] = '0;
      s.offered_seq[int'(h.seq)][link] = 1'b1;
    endfunction

    // CELL STREAM PARSER
    function sys_stream get_stream(int src, int dst, int cls);
      int unsigned k;
      k = stream_key(src, dst, cls);
      if (!streams.exists(k)) begin
        streams[k] = new(src, dst, cls);
        streams[k].started = 1'b1;
        streams[k].next_seq = 0;
        streams[k].cum_known = 1'b1;
        streams[k].cum = '0;
      end
      return streams[k];
    endfunction

    function void tx_data_cell(int a, int plane, cell_t frame, longint t_start, bit fault);
      cell_hdr_t h;
      sys_stream s;
      int d;
      bit behind, was_offered;
      h = frame[127:0];
      if (int'(h.dest) == pace_dst) begin
        pace_sent_at.push_back(t_start);
        pace_sent_bytes.push_back(cell_charge(frame));
      end
      s = get_stream(a, h.dest, h.cls);
      was_offered = s.offered_seq.exists(int'(h.seq)) && s.offered_seq[int'(h.seq)][plane];
      if (!s.handed_seq.exists(int'(h.seq))) begin
        behind = 1'b0;
        if (s.last_on_link[plane] >= 0) begin
          d = (int'(h.seq) - s.last_on_link[plane] + SeqMod) % SeqMod;
          behind = d == 0 || d >= SeqMod / 2;
        end
        if (behind && !was_offered)
          fail($sformatf("flow %0d->%0d class %0d sent sequence %0d after %0d on link %0d", a,
                         h.dest, h.cls, h.seq, s.last_on_link[plane], plane));
        if (!behind) s.last_on_link[plane] = h.seq;
        if (s.last_evidence_on_link[plane] >= 0) begin
          d = (int'(h.seq) - s.last_evidence_on_link[plane] + SeqMod) % SeqMod;
          if (d == 0 || d >= SeqMod / 2)
            fail($sformatf("flow %0d->%0d class %0d sent sequence %0d on link %0d behind %0d, sent without no_evidence",
                           a, h.dest, h.cls, h.seq, plane, s.last_evidence_on_link[plane]));
          else if (!h.no_evidence) s.last_evidence_on_link[plane] = h.seq;
        end else if (!h.no_evidence) begin
          s.last_evidence_on_link[plane] = h.seq;
        end
      end else begin
        s.handed_seq.delete(int'(h.seq));
      end
      s.offered_seq.delete(int'(h.seq));
      if (s.started) begin
        d = (int'(h.seq) - s.next_seq + SeqMod) % SeqMod;
        if (d >= SeqMod / 2) begin
          fail($sformatf("flow %0d->%0d class %0d sent sequence %0d, already past (next %0d)", a,
                         h.dest, h.cls, h.seq, s.next_seq));
          return;
        end
      end
      if (s.cells.exists(h.seq)) begin
        fail($sformatf("flow %0d->%0d class %0d sent sequence %0d twice", a, h.dest, h.cls, h.seq));
        return;
      end
      if (s.cells.size() == 0) s.stall_since = now;
      if (!s.started && s.settle_until < 0) s.settle_until = now + SettleCycles;
      s.cells[h.seq] = frame;
      s.times[h.seq] = t_start;
      s.faults[h.seq] = fault;
      s.planes[h.seq] = plane;
      advance(s, 1'b0);
    endfunction

    // Packet bytes of a data cell, without its in-cell headers and pad
    function int cell_charge(cell_t frame);
      cell_hdr_t h;
      ich_t ich;
      int pos, n, bytes;
      h = frame[127:0];
      bytes = (h.first_offset == OffsetNone) ? int'(h.fill) : int'(h.first_offset);
      pos = h.first_offset;
      while (h.first_offset != OffsetNone && pos + IchBytes <= int'(h.fill)) begin
        ich = frame[128+8*pos+:64];
        pos += IchBytes;
        n = (int'(ich.len) < int'(h.fill) - pos) ? int'(ich.len) : int'(h.fill) - pos;
        bytes += n;
        pos += n;
      end
      return bytes;
    endfunction

    // Logged bytes whose cells entered a plane in [first, last)
    function longint pace_bytes(longint first, longint last);
      longint sum;
      sum = 0;
      foreach (pace_sent_at[i]) if (pace_sent_at[i] >= first && pace_sent_at[i] < last) sum += pace_sent_bytes[i];
      return sum;
    endfunction

    function void advance(sys_stream s, bit flush);
      int best, bestd, base, idx;
      if (!s.started) begin
        if (!flush && now < s.settle_until) return;
        if (s.cells.size() == 0) return;
        void'(s.cells.first(idx));
        base = (idx + SeqMod - SeqMod / 4) % SeqMod;
        bestd = SeqMod;
        foreach (s.cells[q]) begin
          if ((q - base + SeqMod) % SeqMod < bestd) begin
            bestd = (q - base + SeqMod) % SeqMod;
            best = q;
          end
        end
        s.next_seq = best;
        s.started = 1'b1;
        s.open = 1'b0;
        s.blind = 1'b1;
        s.cum_known = 1'b0;
        foreach (s.on_plane[q]) s.on_plane[q] = 0;
        s.handed = 0;
        s.live_changes = 1;
      end
      while (1) begin
        while (s.cells.exists(s.next_seq)) begin
          process(s, s.cells[s.next_seq], s.times[s.next_seq], s.faults[s.next_seq],
                  s.planes[s.next_seq]);
          s.cells.delete(s.next_seq);
          s.times.delete(s.next_seq);
          s.faults.delete(s.next_seq);
          s.planes.delete(s.next_seq);
          s.next_seq = (s.next_seq + 1) % SeqMod;
          s.stall_since = now;
        end
        if (s.cells.size() == 0) return;
        if (!flush && now - s.stall_since <= StallLimit) return;
        skip_gap(s);
      end
    endfunction

    // A sequence number that never reached a plane: a flush, or a cell dropped in a link
    // that went down. Either is a counted loss at the source.
    function void skip_gap(sys_stream s);
      int bestd;
      bestd = SeqMod;
      foreach (s.cells[q]) if ((q - s.next_seq + SeqMod) % SeqMod < bestd) bestd = (q - s.next_seq + SeqMod) % SeqMod;
      if (!allow_src_gap)
        fail($sformatf("flow %0d->%0d class %0d never sent sequences %0d to %0d", s.src, s.dst,
                       s.cls, s.next_seq, (s.next_seq + bestd - 1) % SeqMod));
      if (s.open && s.pkt != null) lose(s.pkt, "a cell of it never reached a plane");
      if (s.open && s.pkt == null) lost_source_gap++;
      src_gap_cells[s.dst] += bestd;
      s.open = 1'b0;
      s.pkt = null;
      s.blind = 1'b1;
      s.cum_known = 1'b0;
      foreach (s.on_plane[q]) s.on_plane[q] = 0;
      s.handed = 0;
      s.live_changes = 1;
      s.next_seq = (s.next_seq + bestd) % SeqMod;
    endfunction

    // The packets sent during init may find a plane not yet reachable and skip it, so
    // the balance check counts from the start of traffic.
    function void spray_restart();
      foreach (streams[k]) begin
        foreach (streams[k].on_plane[q]) streams[k].on_plane[q] = 0;
        streams[k].handed = 0;
        streams[k].live_changes = 1;
      end
    endfunction

    // A change of a source's live set by a long stall of one of its links
    function void live_changed(int a);
      foreach (streams[k]) if (streams[k].src == a) streams[k].live_changes++;
    endfunction

    function void flush_streams();
      foreach (streams[k]) advance(streams[k], 1'b1);
    endfunction

    // Cells that reached a plane before the reset are still delivered or lost at their
    // destination, so they are parsed across the sequences the reset cut off.
    function void source_reset(int a);
      foreach (streams[k]) begin
        sys_stream s = streams[k];
        if (s.src != a) continue;
        // Cells that reached a plane before the reset may still be delivered, because pair
        // resync skips the gaps below them, so their packets are bound before the stream restarts.
        advance(s, 1'b1);
        if (s.open && s.pkt != null) lose(s.pkt, "its source was reset");
        s.cells.delete();
        s.times.delete();
        s.faults.delete();
        s.planes.delete();
        s.started = 1'b0;
        s.settle_until = -1;
        s.open = 1'b0;
        s.pkt = null;
        foreach (s.last_on_link[p]) s.last_on_link[p] = -1;
        foreach (s.last_evidence_on_link[p]) s.last_evidence_on_link[p] = -1;
        s.offered_seq.delete();
      end
    endfunction

    // Reset clears the counters of the adapter with the rest of its control state, so
    // only packets taken and cells faulted from the first cycle after it are expected.
    function void counters_restart(int a, longint first_cycle);
      count_from[a] = first_cycle;
      for (int k = 0; k < NumKinds; k++) sent_pkts[a][k] = 0;
      cell_hdr_bad[a] = 0;
      cell_pay_bad[a] = 0;
      cell_misrouted[a] = 0;
      cell_dup[a] = 0;
      cell_lost_data[a] = 0;
      src_gap_cells[a] = 0;
      pulled_lost[a] = 0;
      mc_empty_sent[a] = 0;
      exp_add[a].delete();
    endfunction

    function void process(sys_stream s, cell_t frame, longint t, bit fault, int plane);
      cell_hdr_t h;
      logic [PayloadBits-1:0] pay;
      int fill, fo, cont, pos, n, nich;
      longint fewest;
      logic [31:0] step;
      ich_t ich;
      h = frame[127:0];
      pay = frame[128+:PayloadBits];
      fill = h.fill;
      fo = h.first_offset;
      nich = 0;
      if (fault) cell_lost_data[s.dst]++;
      s.on_plane[plane]++;
      fewest = s.on_plane[0];
      foreach (s.on_plane[q]) if (s.on_plane[q] < fewest) fewest = s.on_plane[q];
      // Only the first imbalance of a flow is reported, so that other errors stay visible.
      if (spray_check && s.on_plane[plane] > fewest + 1 + 2 * s.handed + s.live_changes) begin
        if (!s.imbalanced)
          fail($sformatf("flow %0d->%0d class %0d sequence %0d makes %0d cells on plane %0d, %0d on another",
                         s.src, s.dst, s.cls, h.seq, s.on_plane[plane], plane, fewest));
        s.imbalanced = 1'b1;
        imbalanced_cells++;
      end

      // continuing piece
      cont = (fo == OffsetNone) ? fill : fo;
      if (cont > 0) begin
        if (s.open) begin
          s.fault |= fault;
          if (track_cells) s.keys.push_back(cell_key(s.src, s.dst, s.cls, h.seq));
          n = cont;
          if (n > s.left) begin
            fail($sformatf("flow %0d->%0d class %0d sequence %0d continues %0d bytes, %0d left",
                           s.src, s.dst, s.cls, h.seq, n, s.left));
            n = s.left;
          end
          consume(s, pay, 0, n);
          if (s.left == 0 && n == PayloadBytes) edge_ends++;
          if (s.left == 0) finish(s, h.cont_bad);
          else if (fo != OffsetNone) begin
            fail($sformatf("flow %0d->%0d class %0d sequence %0d starts a packet %0d bytes early",
                           s.src, s.dst, s.cls, h.seq, s.left));
            s.open = 1'b0;
          end
        end else if (!s.blind) begin
          fail($sformatf("flow %0d->%0d class %0d sequence %0d continues no open packet", s.src,
                         s.dst, s.cls, h.seq));
        end
      end else if (s.open && s.pkt != null && s.pkt.tolerant && tol_stream.exists(stream_key(s.src, s.dst, s.cls))) begin
        // A flush drops the rest of the packet in progress and still sends its closed cells.
        lose(s.pkt, "a flush cut it short");
        s.open = 1'b0;
      end else if (s.open) begin
        fail($sformatf("flow %0d->%0d class %0d sequence %0d drops the open packet (%0d left)",
                       s.src, s.dst, s.cls, h.seq, s.left));
        s.open = 1'b0;
      end
      if (fo != OffsetNone) s.blind = 1'b0;

      // packets starting in the cell
      pos = fo;
      while (fo != OffsetNone && pos < fill) begin
        if (pos + IchBytes > fill) begin
          fail($sformatf("flow %0d->%0d class %0d sequence %0d has a header past fill", s.src,
                         s.dst, s.cls, h.seq));
          break;
        end
        ich = pay[8*pos+:64];
        pos += IchBytes;
        nich++;
        if (ich.reserved != 0 || ich.len == 0 || ich.cls != s.cls) begin
          fail($sformatf("flow %0d->%0d class %0d sequence %0d has in-cell header %h", s.src,
                         s.dst, s.cls, h.seq, ich));
          s.open = 1'b0;
          break;
        end
        s.open = 1'b1;
        s.ich = ich;
        s.left = ich.len;
        s.done = 0;
        s.tag = '0;
        s.pkt = null;
        s.mismatch = 1'b0;
        s.fault = fault;
        s.first = t;
        s.first_cum = h.credit_cum;
        s.keys.delete();
        if (track_cells) s.keys.push_back(cell_key(s.src, s.dst, s.cls, h.seq));
        n = (s.left < fill - pos) ? s.left : fill - pos;
        consume(s, pay, pos, n);
        pos += n;
        if (s.left == 0 && pos == PayloadBytes) edge_ends++;
        if (s.left == 0) finish(s, 1'b0);
      end

      // Without packing every packet starts a cell of its own and its last cell ends with it.
      data_cells++;
      if (!Packing && (nich > 1 || (fo != OffsetNone && fo != 0)))
        fail($sformatf("flow %0d->%0d class %0d sequence %0d holds %0d in-cell headers from offset %0d in the build without packing",
                       s.src, s.dst, s.cls, h.seq, nich, fo));

      // The count also takes credit returned in reports, so a step may exceed the charge.
      step = h.credit_cum - s.cum;
      if (s.cum_known && (step < 32'(fill - IchBytes * nich) || step[31]))
        fail($sformatf("flow %0d->%0d class %0d sequence %0d credit_cum %0d, at least %0d expected",
                       s.src, s.dst, s.cls, h.seq, h.credit_cum, s.cum + 32'(fill - IchBytes * nich)));
      s.cum = h.credit_cum;
      s.cum_known = 1'b1;
    endfunction

    function void consume(sys_stream s, logic [PayloadBits-1:0] pay, int pos, int n);
      logic [7:0] b;
      for (int i = 0; i < n; i++) begin
        b = pay[8*(pos+i)+:8];
        if (s.done < 4) begin
          s.tag[8*s.done+:8] = b;
          if (s.done == 3) bind_packet(s);
        end else if (s.pkt != null && s.pkt.kind == KindGood && !s.mismatch &&
                     b != data_byte(s.pkt.id, s.done)) begin
          fail($sformatf("packet %s byte %0d is %02h in its cell, expected %02h", s.pkt.name(),
                         s.done, b, data_byte(s.pkt.id, s.done)));
          s.mismatch = 1'b1;
        end
        s.done++;
        s.left--;
      end
    endfunction

    function void bind_packet(sys_stream s);
      sys_pkt p;
      if (!pkts.exists(s.tag)) begin
        fail($sformatf("flow %0d->%0d class %0d carries unknown packet %08h", s.src, s.dst, s.cls,
                       s.tag));
        return;
      end
      p = find_copy(s.tag, s.dst, "entered the fabric");
      if (p == null) return;
      if (p.src != s.src || p.dst != s.dst || p.cls != s.cls || p.port != s.ich.port ||
          p.decl_len != s.ich.len || p.kind == KindRunt)
        fail($sformatf("packet %s entered the fabric as flow %0d->%0d class %0d port %0d len %0d",
                       p.name(), s.src, s.dst, s.cls, s.ich.port, s.ich.len));
      if (p.seen) begin
        fail({"packet ", p.name(), " entered the fabric twice"});
        return;
      end
      p.seen = 1'b1;
      p.first_cell = s.first;
      p.first_cum = s.first_cum;
      s.pkt = p;
      fabric_order(p);
    endfunction

    function void fabric_order(sys_pkt p);
      sys_flow f;
      sys_pkt x;
      f = ingress_q[p.flow()];
      while (f.q.size() > 0 && f.q[0] != p) begin
        x = f.q.pop_front();
        ingress_drop(x);
      end
      if (f.q.size() == 0) fail({"packet ", p.name(), " entered the fabric out of host order"});
      else void'(f.q.pop_front());
    endfunction

    function void ingress_drop(sys_pkt x);
      if (x.seen || x.lost) return;
      if (x.unused()) begin
        x.lost = 1'b1;
        x.why = "not a destination of its group";
        return;
      end
      lose(x, "it was dropped at ingress");
      if (x.tolerant) begin
        lost_tolerant_ingress++;
        return;
      end
      if (x.sop_in >= count_from[x.src]) lost_ingress[x.src][x.cls]++;
      if (!allow_adm_drop) fail({"packet ", x.name(), " never entered the fabric (refused, or held in its VOQ)"});
    endfunction

    function void finish(sys_stream s, bit cont_bad);
      sys_pkt p;
      bit bad;
      p = s.pkt;
      bad = s.ich.bad | cont_bad;
      if (p != null) begin
        if (bad != (p.kind != KindGood))
          fail($sformatf("packet %s kind %s carried with bad flag %0d", p.name(), p.kind.name(), bad));
        if (p.kind != KindGood) bad_entered[p.dst]++;
        if (s.fault) lose(p, "a cell it touched was faulted in a plane");
        if (track_cells) p.cells = s.keys;
      end else if (s.done < 4) begin
        fail($sformatf("flow %0d->%0d class %0d carried a packet of %0d bytes", s.src, s.dst,
                       s.cls, s.done));
      end
      s.open = 1'b0;
      s.pkt = null;
    endfunction

    // FABRIC EXIT
    function void rx_cell(int d, int plane, cell_t frame);
      cell_hdr_t h;
      bit good;
      h = frame[127:0];
      good = h.hcrc == hdr_crc(h) && frame[8*(HeaderBytes+PayloadBytes)+:32] == pay_crc(frame);
      // Counts of a corrupted cell would set the counts that stale messages are forged from.
      if (h.ctype == CellControl && h.msg_count <= MaxMsgs && good) track_counts(d, frame);
      if (h.ctype == CellControl && h.msg_count <= MaxMsgs && h.dest == d && good) grants_delivered(d, frame);
      if (h.ctype == CellData && h.src == watch_src && h.dest == watch_dst && h.cls == watch_cls && real_grant_seen &&
          longint'(real_grant) * GrantBytes < longint'(h.credit_cum))
        forged_credit_cells++;
      if (h.ctype == CellData && track_cells) cell_arrival[cell_key(h.src, h.dest, h.cls, h.seq)] = now + 1;
      if (h.ctype == CellControl && track_cells && h.msg_count <= MaxMsgs) begin
        for (int m = 0; m < h.msg_count; m++) begin
          ctrl_msg_t msg;
          msg = frame[128+128*m+:128];
          if (msg.mtype == MsgGrant) begin
            grant_body_t grant;
            grant = msg.body;
            grant_seen[stream_key(d, msg.sender, msg.cls)].push_back(now + 1);
            grant_count_seen[stream_key(d, msg.sender, msg.cls)].push_back(grant.grant_cum);
          end
        end
      end
    endfunction

    function void expect_more(int a, string name, longint n);
      if (!exp_add[a].exists(name)) exp_add[a][name] = 0;
      exp_add[a][name] += n;
    endfunction

    // The newest grant and report counts seen leaving the planes, for forged messages.
    function void track_counts(int d, cell_t frame);
      cell_hdr_t h;
      ctrl_msg_t msg;
      grant_body_t grant;
      report_body_t report;
      int unsigned k;
      h = frame[127:0];
      for (int m = 0; m < h.msg_count; m++) begin
        msg = frame[128+128*m+:128];
        k = stream_key(d, msg.sender, msg.cls);
        if (msg.mtype == MsgGrant) begin
          grant = msg.body;
          if (!last_grant.exists(k) || count_ahead(grant.grant_cum, last_grant[k])) last_grant[k] = grant.grant_cum;
        end else if (msg.mtype == MsgReport) begin
          report = msg.body;
          if (!last_report.exists(k) || count_ahead(report.report_seq, last_report[k])) begin
            last_report[k] = report.report_seq;
            last_report_grant[k] = report.grant_cum;
          end
        end
      end
    endfunction

    function bit count_ahead(logic [15:0] a, logic [15:0] b);
      logic [15:0] diff;
      diff = a - b;
      return diff != 0 && !diff[15];
    endfunction

    // Flood cells hold one stale grant per class and six stale reports, all well formed,
    // so every message the engine checks is dropped and counted as stale. The counts lie
    // far enough behind to stay stale when the newest real ones are lost to overruns.
    function bit flooding(int d);
      return d == flood_to && now >= flood_from && now < flood_until;
    endfunction

    // Grants that left a plane's output queue were sent by their destination, unlike
    // the cells the test forges.
    function void real_cell(int d, cell_t frame);
      cell_hdr_t h;
      ctrl_msg_t msg;
      grant_body_t grant;
      h = frame[127:0];
      if (h.ctype != CellControl || d != watch_src || h.msg_count > MaxMsgs) return;
      for (int m = 0; m < h.msg_count; m++) begin
        msg = frame[128+128*m+:128];
        grant = msg.body;
        if (msg.mtype == MsgGrant && msg.sender == watch_dst && msg.cls == watch_cls &&
            (!real_grant_seen || count_ahead(grant.grant_cum, real_grant))) begin
          real_grant = grant.grant_cum;
          real_grant_seen = 1'b1;
        end
      end
    endfunction

    function void sent_cell(int a, cell_t frame);
      cell_hdr_t h;
      ctrl_msg_t msg;
      grant_body_t grant;
      h = frame[127:0];
      if (msg_check) entry_messages(a, frame);
      if (h.ctype != CellControl || a != watch_dst || h.dest != watch_src || h.msg_count > MaxMsgs) return;
      for (int m = 0; m < h.msg_count; m++) begin
        msg = frame[128+128*m+:128];
        grant = msg.body;
        if (msg.mtype == MsgGrant && msg.cls == watch_cls &&
            (!sent_grant_seen || count_ahead(grant.grant_cum, sent_grant))) begin
          sent_grant = grant.grant_cum;
          sent_grant_seen = 1'b1;
        end
      end
    endfunction

    function bit in_flood_drain(int d, cell_t frame);
      cell_hdr_t h;
      h = frame[127:0];
      return d == flood_to && now >= flood_from && now < flood_until + FloodDrain && h.ctype == CellControl;
    endfunction

    function cell_t flood_cell(int plane, int d);
      cell_hdr_t h;
      logic [PayloadBits-1:0] payload;
      ctrl_msg_t msg;
      grant_body_t grant;
      report_body_t report;
      int unsigned k;
      int s;
      s = (d + 1 + plane % (SysAdapters - 1)) % SysAdapters;
      h = '0;
      h.ctype = CellControl;
      h.dest = 8'(d);
      h.src = 8'(s);
      h.plane = 3'(plane);
      h.first_offset = OffsetNone;
      h.msg_count = 4'(MaxMsgs);
      payload = '0;
      for (int m = 0; m < MaxMsgs; m++) begin
        msg = '0;
        msg.sender = 8'(s);
        if (m < NumClasses) begin
          msg.cls = 3'(m);
          k = stream_key(d, s, m);
          grant = '0;
          grant.grant_cum = (last_grant.exists(k) ? last_grant[k] : 16'd0) - 16'd1000;
          msg.mtype = MsgGrant;
          msg.body = grant;
        end else begin
          msg.cls = 3'(m - NumClasses);
          k = stream_key(d, s, m - NumClasses);
          report = '0;
          report.report_seq = (last_report.exists(k) ? last_report[k] : 16'd0) - 16'd1000;
          msg.mtype = MsgReport;
          msg.body = report;
        end
        payload[128*m+:128] = msg;
      end
      return make_cell(h, payload);
    endfunction

    // CONTROL MESSAGE CHECKS
    // The newest grant count that reached each source on its links. A source applies no
    // other grant, so its credit_cum never passes this count's bytes.
    function void grants_delivered(int d, cell_t frame);
      cell_hdr_t h;
      ctrl_msg_t msg;
      grant_body_t grant;
      int unsigned k;
      h = frame[127:0];
      for (int m = 0; m < h.msg_count; m++) begin
        msg = frame[128+128*m+:128];
        if (msg.mtype != MsgGrant || msg.sender != h.src || msg.cls >= NumClasses) continue;
        grant = msg.body;
        k = stream_key(d, msg.sender, msg.cls);
        if (!rx_grant_last.exists(k)) begin
          rx_grant_last[k] = '0;
          rx_grant_total[k] = 0;
        end
        if (count_ahead(grant.grant_cum, rx_grant_last[k])) begin
          rx_grant_total[k] += longint'(16'(grant.grant_cum - rx_grant_last[k]));
          rx_grant_last[k] = grant.grant_cum;
        end
      end
    endfunction

    function longint grant_bytes_at(int src, int dst, int cls);
      int unsigned k;
      k = stream_key(src, dst, cls);
      return rx_grant_total.exists(k) ? rx_grant_total[k] * GrantBytes : 0;
    endfunction

    // Every cell that enters a plane: credit within the grants delivered, one report and
    // one grant per class in a control cell, and each report number of a VOQ once.
    function void entry_messages(int a, cell_t frame);
      cell_hdr_t h;
      ctrl_msg_t msg;
      grant_body_t grant;
      report_body_t report;
      bit has_report[NumClasses], has_grant[NumClasses];
      int unsigned k, pair;
      h = frame[127:0];
      if (h.hcrc != hdr_crc(h) || h.dest >= SysAdapters) return;
      if (h.ctype == CellData && h.cls < NumClasses) begin
        cells_credit_checked++;
        if (longint'(h.credit_cum) > grant_bytes_at(a, h.dest, h.cls))
          fail($sformatf("flow %0d->%0d class %0d sequence %0d has credit_cum %0d, beyond the %0d grant bytes delivered to its source",
                         a, h.dest, h.cls, h.seq, h.credit_cum, grant_bytes_at(a, h.dest, h.cls)));
        return;
      end
      if (h.ctype != CellControl || h.msg_count == 0 || h.msg_count > MaxMsgs) return;

      // Pair resync fills cells with answers, so cells are counted from the start of traffic.
      pair = stream_key(a, h.dest, 0);
      if (msg_from >= 0 && now >= msg_from) begin
        msg_cells[h.msg_count]++;
        if (h.msg_count == MaxMsgs) full_at[pair] = now;
        else if (h.msg_count <= 2 && full_at.exists(pair) && now - full_at[pair] <= SplitWindow) split_cells++;
      end
      foreach (has_report[c]) begin
        has_report[c] = 1'b0;
        has_grant[c] = 1'b0;
      end
      for (int m = 0; m < h.msg_count; m++) begin
        msg = frame[128+128*m+:128];
        if (msg.cls >= NumClasses) continue;
        if (msg.mtype == MsgReport) begin
          report = msg.body;
          if (has_report[msg.cls])
            fail($sformatf("adapter %0d control cell to %0d holds two reports of class %0d", a, h.dest, msg.cls));
          has_report[msg.cls] = 1'b1;
          k = stream_key(a, h.dest, msg.cls);
          if (rx_grant_last.exists(k) ? count_ahead(report.grant_cum, rx_grant_last[k]) : report.grant_cum != 0)
            fail($sformatf("adapter %0d report %0d of VOQ %0d class %0d acknowledges %0d grants, beyond those delivered",
                           a, report.report_seq, h.dest, msg.cls, report.grant_cum));
          if (longint'(report.credit_cum) > grant_bytes_at(a, h.dest, msg.cls))
            fail($sformatf("adapter %0d report %0d of VOQ %0d class %0d has credit_cum %0d, beyond the %0d grant bytes delivered",
                           a, report.report_seq, h.dest, msg.cls, report.credit_cum, grant_bytes_at(a, h.dest, msg.cls)));
          if (msg_from >= 0 && now >= msg_from) begin
            if (report_nums[k].exists(int'(report.report_seq)))
              fail($sformatf("adapter %0d sent report %0d of VOQ %0d class %0d twice", a, report.report_seq, h.dest,
                             msg.cls));
            report_nums[k][int'(report.report_seq)] = 1'b1;
          end
        end else if (msg.mtype == MsgGrant) begin
          grant = msg.body;
          if (has_grant[msg.cls])
            fail($sformatf("adapter %0d control cell to %0d holds two grants of class %0d", a, h.dest, msg.cls));
          has_grant[msg.cls] = 1'b1;
          k = stream_key(h.dest, a, msg.cls);
          if (grant.sync) begin
            sync_counts[k].push_back(int'(grant.grant_cum));
          end else begin
            // A grant issued as the engine reads its context may go out again in the next
            // message without sync, which the specification leaves open, so a repeat is
            // printed and counted, not failed.
            if (grant_counts[k].exists(int'(grant.grant_cum))) begin
              repeated_grants++;
              $display("RESULT ctrl_msgs cycle=%0d adapter %0d sent grant count %0d to %0d class %0d again without sync, first %s, now in slot %0d of %0d on link %0d",
                       now, a, grant.grant_cum, h.dest, msg.cls, grant_counts[k][int'(grant.grant_cum)], m,
                       h.msg_count, h.plane);
            end else begin
              grant_counts[k][int'(grant.grant_cum)] = $sformatf("in slot %0d of %0d on link %0d at cycle %0d", m,
                                                                 h.msg_count, h.plane, now);
            end
          end
        end
      end
    endfunction

    // Report numbers of a VOQ run without a gap, and a sync grant repeats a count already
    // sent to its context.
    function void msg_final_check();
      longint reports, gaps, syncs;
      reports = 0;
      gaps = 0;
      syncs = 0;
      foreach (report_nums[k]) begin
        int first, last;
        void'(report_nums[k].first(first));
        void'(report_nums[k].last(last));
        reports += report_nums[k].num();
        for (int n = first; n <= last; n++) begin
          if (!report_nums[k].exists(n)) begin
            gaps++;
            fail($sformatf("adapter %0d never sent report %0d of VOQ %0d class %0d, between %0d and %0d", k >> 16,
                           n, (k >> 8) & 8'hFF, k & 8'hFF, first, last));
          end
        end
      end
      foreach (sync_counts[k]) begin
        foreach (sync_counts[k][i]) begin
          syncs++;
          if (sync_counts[k][i] != 0 && !(grant_counts.exists(k) && grant_counts[k].exists(sync_counts[k][i])))
            fail($sformatf("adapter %0d sent a sync grant of count %0d to %0d class %0d that no grant message carried",
                           (k >> 8) & 8'hFF, sync_counts[k][i], k >> 16, k & 8'hFF));
        end
      end
      $display("RESULT ctrl_msgs reports=%0d report_gaps=%0d sync_grants=%0d repeated_grants=%0d data_cells_credit_checked=%0d full_cells=%0d split_cells=%0d",
               reports, gaps, syncs, repeated_grants, cells_credit_checked, msg_cells[MaxMsgs], split_cells);
      for (int n = 1; n <= MaxMsgs; n++)
        if (msg_cells[n] > 0) $display("RESULT ctrl_msgs cells_with_messages=%0d cells=%0d", n, msg_cells[n]);
    endfunction

    // CONTROL BURSTS
    function bit bursting(int d);
      return d == burst_to;
    endfunction

    // A message that the engine must drop and count as malformed, one of six kinds.
    function ctrl_msg_t malformed_msg(int kind, int s, int d);
      ctrl_msg_t msg;
      grant_body_t grant;
      report_body_t report;
      resync_body_t resync;
      msg = '0;
      msg.sender = 8'(s);
      case (kind % MalformedKinds)
        0: msg.mtype = msg_type_e'(4'd9);
        1: begin
          msg.mtype = MsgResyncReq;
          resync = '0;
          msg.body = resync;
        end
        2: begin
          msg.mtype = MsgGrant;
          msg.sender = 8'((s + 1) % SysAdapters);
          grant = '0;
          grant.grant_cum = 16'd1;
          msg.body = grant;
        end
        3: begin
          msg.mtype = MsgGrant;
          msg.cls = 3'd1;
          grant = '0;
          grant.grant_cum = stale_grant(d, s, 1);
          grant.reserved[0] = 1'b1;
          msg.body = grant;
        end
        4: begin
          msg.mtype = MsgReport;
          msg.cls = 3'd2;
          report = '0;
          report.report_seq = stale_report(d, s, 2);
          report.backlog = 24'hFF_FFFF;
          msg.body = report;
        end
        default: begin
          msg.mtype = MsgResyncReq;
          msg.cls = 3'd1;
          resync = '0;
          resync.step = StepHello;
          msg.body = resync;
        end
      endcase
      return msg;
    endfunction

    function logic [15:0] stale_grant(int d, int s, int cls);
      int unsigned k;
      k = stream_key(d, s, cls);
      return (last_grant.exists(k) ? last_grant[k] : 16'd0) - 16'd1000;
    endfunction

    function logic [15:0] stale_report(int d, int s, int cls);
      int unsigned k;
      k = stream_key(d, s, cls);
      return (last_report.exists(k) ? last_report[k] : 16'd0) - 16'd1000;
    endfunction

    // A burst cell of plane p holds a stale grant of every class. A rated burst adds 1 to
    // 6 malformed messages by plane, and a full one five stale reports and one malformed
    // message, so every cell the engine takes moves the malformed count by a known step.
    function cell_t burst_cell(int plane, int d, output int malformed);
      cell_hdr_t h;
      logic [PayloadBits-1:0] payload;
      ctrl_msg_t msgs[$];
      ctrl_msg_t msg;
      grant_body_t grant;
      report_body_t report;
      int s;
      s = (d + 1 + plane) % SysAdapters;
      malformed = burst_full ? 1 : 1 + plane % MalformedKinds;
      for (int c = 0; c < NumClasses; c++) begin
        if (c < malformed) msgs.push_back(malformed_msg(plane + c, s, d));
        msg = '0;
        msg.mtype = MsgGrant;
        msg.sender = 8'(s);
        msg.cls = 3'(c);
        grant = '0;
        grant.grant_cum = stale_grant(d, s, c);
        msg.body = grant;
        msgs.push_back(msg);
      end
      if (burst_full) begin
        for (int c = 0; c < MaxMsgs - NumClasses - 1; c++) begin
          msg = '0;
          msg.mtype = MsgReport;
          msg.sender = 8'(s);
          msg.cls = 3'(c);
          report = '0;
          report.report_seq = stale_report(d, s, c);
          msg.body = report;
          msgs.push_back(msg);
        end
      end
      h = '0;
      h.ctype = CellControl;
      h.dest = 8'(d);
      h.src = 8'(s);
      h.plane = 3'(plane);
      h.first_offset = OffsetNone;
      h.msg_count = 4'(msgs.size());
      payload = '0;
      foreach (msgs[m]) payload[128*m+:128] = msgs[m];
      return make_cell(h, payload);
    endfunction

    function void burst_delivered(int plane, longint started, bit bad, int malformed);
      if (!burst_at.exists(started)) burst_at[started] = 0;
      burst_at[started]++;
      if (bad) begin
        burst_bad++;
        return;
      end
      burst_good++;
      burst_malformed += malformed;
    endfunction

    // A grant the test holds back in its plane, so that it arrives after a flush.
    function bit hold_grant(int d, cell_t frame);
      cell_hdr_t h;
      ctrl_msg_t msg;
      h = frame[127:0];
      if (d == ctrl_hold_to && h.ctype == CellControl) return 1'b1;
      if (d != hold_grant_to || h.ctype != CellControl || h.msg_count > MaxMsgs) return 1'b0;
      for (int m = 0; m < h.msg_count; m++) begin
        msg = frame[128+128*m+:128];
        if (msg.mtype == MsgGrant && msg.sender == hold_grant_from && msg.cls == hold_grant_cls) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A cell lost when its plane was pulled is no longer expected at its destination
    // under the fault it carried.
    function void pulled_cell(int d, int fault);
      case (fault)
        FaultHeader: cell_hdr_bad[d]--;
        FaultPayload, FaultControl: cell_pay_bad[d]--;
        FaultDuplicate: cell_dup[d]--;
        FaultMisroute: cell_misrouted[d]--;
        FaultNone: pulled_lost[d]++;
        default: ;
      endcase
    endfunction

    // HOST EGRESS
    function void out_bytes(int d, int n);
      while (bin_bytes.size() <= now / BinCycles) bin_bytes.push_back(0);
      bin_bytes[now/BinCycles] += n;
      out_total[d] += n;
      if (in_window(now)) del_dst_bytes[d] += n;
    endfunction

    function longint bytes_between(longint first, longint last);
      longint sum;
      sum = 0;
      for (longint b = first / BinCycles; b < last / BinCycles && b < bin_bytes.size(); b++) sum += bin_bytes[b];
      return sum;
    endfunction
    function sys_pkt deliver_start(int d, logic [31:0] tag);
      if (!pkts.exists(tag)) begin
        fail($sformatf("adapter %0d delivered unknown packet %08h", d, tag));
        return null;
      end
      return find_copy(tag, d, "was delivered");
    endfunction

    function void deliver_end(int d, sys_pkt p, host_tx_meta_t meta, int bytes, bit data_ok);
      sys_flow f;
      sys_pkt x;
      if (p.delivered) begin
        fail({"packet ", p.name(), " delivered twice"});
        return;
      end
      if (meta.src != p.src || meta.port != p.port || meta.cls != p.cls || meta.len != p.decl_len ||
          d != p.dst || bytes != p.decl_len)
        fail($sformatf("packet %s delivered at adapter %0d as source %0d port %0d class %0d len %0d with %0d bytes",
                       p.name(), d, meta.src, meta.port, meta.cls, meta.len, bytes));
      if (!data_ok) fail({"packet ", p.name(), " delivered with wrong bytes"});
      if (p.kind != KindGood) fail({"bad packet ", p.name(), " was delivered"});
      if (p.lost) fail({"packet ", p.name(), " was delivered although ", p.why});
      p.delivered = 1'b1;
      p.eop_out = now;
      if (p.kind != KindGood || !deliver_q.exists(p.flow())) return;
      f = deliver_q[p.flow()];
      while (f.q.size() > 0 && f.q[0] != p) begin
        x = f.q.pop_front();
        missing(x, {"overtaken by ", p.name()});
      end
      if (f.q.size() == 0) begin
        fail({"packet ", p.name(), " delivered out of order"});
        return;
      end
      void'(f.q.pop_front());

      // statistics
      del_pkts++;
      del_bytes_all += p.decl_len;
      port_bytes[d][p.port] += p.decl_len;
      if (win_start >= 0 && p.sop_in >= win_start && p.sop_in < win_end) begin
        lat_sum += now - p.sop_in;
        lat_count++;
      end
      if (in_window(now)) begin
        if (!del_flow_bytes.exists(p.flow())) del_flow_bytes[p.flow()] = 0;
        del_flow_bytes[p.flow()] += p.decl_len;
      end
      if (win_start >= 0 && p.sop_in >= win_start && p.sop_in < win_end) begin
        excess[p.cls].push_back(ExcessBias + int'(real'(now) - p.ref_done));
        excess_taken[p.cls].push_back(ExcessBias + int'(real'(now) - p.ref_done_taken));
      end
    endfunction

    function void missing(sys_pkt x, string how);
      if (x.lost) return;
      if (x.unused()) begin
        x.lost = 1'b1;
        x.why = "not a destination of its group";
        return;
      end
      if (x.tolerant) begin
        x.lost = 1'b1;
        x.why = "lost while tolerated";
        lost_tolerant++;
        return;
      end
      fail({"packet ", x.name(), " was not delivered, ", how});
      x.lost = 1'b1;
      x.why = "missing";
    endfunction

    // END OF TEST
    function longint outstanding(bit with_tolerated);
      longint n;
      n = 0;
      foreach (deliver_q[f])
        foreach (deliver_q[f].q[i])
          if (!deliver_q[f].q[i].lost && !deliver_q[f].q[i].unused() &&
              (with_tolerated || !deliver_q[f].q[i].tolerant))
            n++;
      return n;
    endfunction

    function void final_check();
      flush_streams();
      foreach (ingress_q[f]) begin
        while (ingress_q[f].q.size() > 0) ingress_drop(ingress_q[f].q.pop_front());
      end
      foreach (deliver_q[f]) begin
        while (deliver_q[f].q.size() > 0) missing(deliver_q[f].q.pop_front(), "missing at the end");
      end
      foreach (pkts[id]) begin
        sys_pkt p = pkts[id];
        if (p.sop_in >= count_from[p.src]) taken_from[p.src]++;
        if (!p.mcast) tally(p);
        else foreach (p.copies[d]) if (p.copies[d] != null && !p.copies[d].unused()) tally(p.copies[d]);
      end
      mc_final_check();
      if (msg_check) msg_final_check();
    endfunction

    function void tally(sys_pkt p);
      if (p.seen && p.kind != KindGood && !p.lost && p.sop_in >= count_from[p.dst]) bad_discard_exp[p.dst]++;
      if (p.seen && p.sop_in >= count_from[p.src]) seen_from[p.src]++;
      if (!(p.lost && p.why == "it was dropped at ingress") && p.sop_in >= count_from[p.src])
        placed[p.src][p.kind]++;
      if (p.lost && p.why == "a cell it touched was faulted in a plane") lost_fault[p.dst]++;
    endfunction

    // Expected values of the loss counters, by adapter and name.
    function void expected_counts(ref longint exp[SysAdapters][string]);
      foreach (exp[a]) begin
        longint tail;
        longint more[string];
        tail = 0;
        for (int c = 0; c < NumClasses; c++) tail += lost_ingress[a][c];
        exp[a]["runt"] = sent_pkts[a][KindRunt];
        exp[a]["len_mismatch"] = placed[a][KindShort] + placed[a][KindLong];
        exp[a]["missing_eop"] = placed[a][KindNoEop];
        exp[a]["host_err"] = placed[a][KindHostErr];
        exp[a]["ingress_drop"] = tail;
        exp[a]["pkts"] = seen_from[a];
        exp[a]["hdr_crc"] = cell_hdr_bad[a];
        exp[a]["pay_crc"] = cell_pay_bad[a];
        exp[a]["not_self"] = cell_misrouted[a];
        exp[a]["dup_late"] = cell_dup[a];
        exp[a]["gap_skip"] = cell_lost_data[a];
        exp[a]["bad_discard"] = bad_discard_exp[a];
        exp[a]["mc_empty"] = mc_empty_sent[a];
        foreach (ZeroCounts[k]) exp[a][ZeroCounts[k]] = 0;
        more = exp_add[a];
        foreach (more[name]) exp[a][name] += more[name];
      end
    endfunction

    function void compare_counts(bit exact);
      longint exp[SysAdapters][string];
      longint want[string];
      expected_counts(exp);
      for (int a = 0; a < SysAdapters; a++) begin
        if (!counters_read[a]) begin
          fail($sformatf("adapter %0d loss counters were not read, so no loss is shown counted", a));
          continue;
        end
        want = exp[a];
        foreach (want[name]) begin
          if (!got_cnt[a].exists(name)) begin
            fail($sformatf("adapter %0d counter %s was not read", a, name));
          end else begin
            $display("RESULT counter adapter=%0d name=%s expected=%0d read=%0d", a, name,
                     want[name], got_cnt[a][name]);
            if ((exact && !count_floor[a].exists(name)) ? got_cnt[a][name] != want[name] :
                got_cnt[a][name] < want[name])
              fail($sformatf("adapter %0d counter %s reads %0d, expected %0d%s", a, name,
                             got_cnt[a][name], want[name], exact ? "" : " or more"));
          end
        end
        // Accepted packets of a reset adapter are also bounded by the packets taken since.
        if (count_from[a] >= 0 && got_cnt[a].exists("pkts")) begin
          $display("RESULT counter adapter=%0d name=pkts taken_since_reset=%0d read=%0d", a,
                   taken_from[a], got_cnt[a]["pkts"]);
          if (got_cnt[a]["pkts"] > taken_from[a])
            fail($sformatf("adapter %0d counts %0d packets accepted, but only %0d were taken since its reset",
                           a, got_cnt[a]["pkts"], taken_from[a]));
        end
      end
    endfunction

    // RESULTS
    function void report_throughput();
      longint cycles;
      cycles = win_end - win_start;
      foreach (del_flow_bytes[f]) begin
        $display("RESULT throughput flow=%0d>%0d.p%0d.c%0d gbps=%.2f", f >> 16, (f >> 8) & 8'hFF,
                 (f >> 4) & 4'hF, f & 3'h7, gbps(del_flow_bytes[f], cycles));
      end
      for (int a = 0; a < SysAdapters; a++) begin
        $display("RESULT throughput source=%0d offered_gbps=%.2f accepted_gbps=%.2f offers_refused=%0d", a,
                 src_on_rate(a), gbps(acc_bytes[a], cycles), offer_lost[a]);
        $display("RESULT throughput dest=%0d delivered_gbps=%.2f", a, gbps(del_dst_bytes[a], cycles));
      end
    endfunction

    function real src_on_rate(int a);
      return src_dests[a].size() > 0 ? src_gbps[a] : 0.0;
    endfunction

    // Egress is measured over the window shifted by the mean packet delay, so packets
    // in flight at either edge do not bias it.
    function void check_throughput(real fraction);
      longint cycles, shift;
      real offered_total, delivered_total;
      cycles = win_end - win_start;
      shift = (lat_count > 0) ? lat_sum / lat_count : 0;
      offered_total = 0.0;
      delivered_total = gbps(bytes_between(win_start + shift, win_end + shift), cycles);
      for (int a = 0; a < SysAdapters; a++) begin
        real want;
        want = src_on_rate(a);
        offered_total += want;
        if (want > 0.0 && gbps(acc_bytes[a], cycles) < fraction * want)
          miss("throughput", $sformatf("source %0d accepted %.2f Gb/s of %.2f offered", a,
                                       gbps(acc_bytes[a], cycles), want));
      end
      $display("RESULT throughput total_offered_gbps=%.2f total_delivered_gbps=%.2f mean_delay_cycles=%0d",
               offered_total, delivered_total, shift);
      if (delivered_total < fraction * offered_total)
        miss("throughput", $sformatf("delivered %.2f Gb/s of %.2f offered", delivered_total, offered_total));
    endfunction

    function void report_p99(real target_us);
      for (int c = 0; c < NumClasses; c++) begin
        int n, idx, v;
        n = excess[c].size();
        if (n == 0) continue;
        excess[c].sort();
        excess_taken[c].sort();
        idx = (n * 99 + 99) / 100 - 1;
        v = excess[c][idx] - ExcessBias;
        $display("RESULT p99 class=%0d packets=%0d excess_cycles=%0d excess_us=%.3f target_us=%.1f from_taken_us=%.3f",
                 c, n, v, real'(v) / CyclesPerUs, target_us,
                 real'(excess_taken[c][idx] - ExcessBias) / CyclesPerUs);
        if (target_us > 0.0 && real'(v) / CyclesPerUs > target_us)
          miss("p99", $sformatf("class %0d p99 delay above the ideal switch is %.3f us, over %.1f us", c,
                                real'(v) / CyclesPerUs, target_us));
      end
    endfunction

    // Delivered rate over the whole bins from first to last
    function real delivered_gbps(longint first, longint last);
      longint first_bin, last_bin, sum;
      first_bin = (first + BinCycles - 1) / BinCycles;
      last_bin = last / BinCycles;
      if (last_bin <= first_bin) return 0.0;
      sum = 0;
      for (longint b = first_bin; b < last_bin && b < bin_bytes.size(); b++) sum += bin_bytes[b];
      return gbps(sum, (last_bin - first_bin) * BinCycles);
    endfunction

    function void report_losses();
      longint lf, li, nb;
      lf = 0;
      li = 0;
      nb = 0;
      for (int a = 0; a < SysAdapters; a++) begin
        lf += lost_fault[a];
        nb += bad_entered[a];
        for (int c = 0; c < NumClasses; c++) li += lost_ingress[a][c];
      end
      $display("RESULT packets delivered=%0d bytes=%0d", del_pkts, del_bytes_all);
      $display("RESULT losses fault=%0d ingress=%0d tolerated=%0d tolerated_never_entered=%0d source_gap=%0d bad_carried=%0d",
               lf, li, lost_tolerant, lost_tolerant_ingress, lost_source_gap, nb);
      $display("RESULT xoff rises=%0d worst_start_cycles=%0d bound=%0d", xoff_rises, xoff_worst, XoffBound);
      $display("RESULT pause rises=%0d worst_start_cycles=%0d bound=%0d", pause_rises, pause_worst, PauseBound);
      $display("RESULT packing packets_ending_on_last_payload_byte=%0d", edge_ends);
      $display("RESULT spray cells_past_balance=%0d", imbalanced_cells);
      foreach (lane_order_breaks[a])
        if (lane_order_breaks[a] > 0)
          $display("RESULT host_tx adapter=%0d segments_start_before_end=%0d", a, lane_order_breaks[a]);
      foreach (faults_injected[kind]) $display("RESULT fault kind=%s cells=%0d", kind, faults_injected[kind]);
    endfunction
  endclass

  sys_env env;

endpackage
