// Control-cell engine with 255 destinations pending and one hot pair.
module tb_ctrl_engine;
  import chb_pkg::*;

  localparam int unsigned Hot = 7;
  localparam int unsigned Hold = 32;
  localparam int unsigned SlotCycles = 16;  // one cell per 16 beats on a link
  localparam int unsigned CtrlShare = 16;  // control owed one slot in 16 under full data load
  localparam int unsigned StreamDelay = 2;
  localparam int unsigned SpacingRun = 64;  // spacing of the spacing run, 16 cycles
  localparam int unsigned SpacingSpan = 24;  // destinations kept pending in the spacing run
  // Hot pair bound: the hold, two cell builds (one in progress, then its own), one control
  // share period for a link buffer to free, since a buffer frees when its link has just
  // used its control slot, and one more period for that link's next slot.
  localparam int unsigned BuildCycles = 20;
  localparam int unsigned HotBound = Hold + 2 * BuildCycles + 2 * CtrlShare * SlotCycles
                                   + SlotCycles;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  glb_cfg_t glb;
  ctrl_cfg_t cfg;
  logic [AdapterIdW-1:0] self_id;
  logic [NumPlanes-1:0] spray_mask;
  logic [NumAdapters-1:0][NumPlanes-1:0] reach;
  logic [NumPlanes-1:0] rx_valid;
  logic [NumPlanes-1:0] rx_ready;
  rxcell_t [NumPlanes-1:0] rx_cell;
  logic [NumPlanes-1:0] tx_valid;
  logic [NumPlanes-1:0] tx_ready;
  logic [NumPlanes-1:0] tx_owed;
  ctrl_cell_t [NumPlanes-1:0] tx_cell;
  logic grant_valid;
  ctrl_msg_t grant_msg;
  logic rpt_pend_valid;
  logic [AdapterW-1:0] rpt_pend_dest;
  logic rpt_pend_urgent;
  logic rpt_rd_valid;
  logic [AdapterW-1:0] rpt_rd_dest;
  logic rpt_msg_valid;
  logic rpt_msg_last;
  ctrl_msg_t rpt_msg;
  logic report_valid;
  ctrl_msg_t report_msg;
  logic report_room;
  logic gnt_pend_valid;
  logic [AdapterW-1:0] gnt_pend_src;
  logic gnt_pend_urgent;
  logic gnt_rd_valid;
  logic [AdapterW-1:0] gnt_rd_src;
  logic gnt_msg_valid;
  logic gnt_msg_last;
  ctrl_msg_t gnt_msg;
  logic [3:0] malformed;
  logic ctrl_overrun;
  logic rsy_rd_valid;
  logic rsy_msg_valid;

  chb_ctrl_engine u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .glb_i            (glb),
    .cfg_i            (cfg),
    .self_id_i        (self_id),
    .spray_mask_i     (spray_mask),
    .reach_i          (reach),
    .rx_valid_i       (rx_valid),
    .rx_ready_o       (rx_ready),
    .rx_cell_i        (rx_cell),
    .tx_valid_o       (tx_valid),
    .tx_ready_i       (tx_ready),
    .tx_cell_o        (tx_cell),
    .tx_owed_i        (tx_owed),
    .grant_valid_o    (grant_valid),
    .grant_msg_o      (grant_msg),
    .rpt_pend_valid_i (rpt_pend_valid),
    .rpt_pend_dest_i  (rpt_pend_dest),
    .rpt_pend_urgent_i(rpt_pend_urgent),
    .rpt_rd_valid_o   (rpt_rd_valid),
    .rpt_rd_dest_o    (rpt_rd_dest),
    .rpt_msg_valid_i  (rpt_msg_valid),
    .rpt_msg_last_i   (rpt_msg_last),
    .rpt_msg_i        (rpt_msg),
    .report_valid_o   (report_valid),
    .report_msg_o     (report_msg),
    .report_room_i    (report_room),
    .gnt_pend_valid_i (gnt_pend_valid),
    .gnt_pend_src_i   (gnt_pend_src),
    .gnt_pend_urgent_i(gnt_pend_urgent),
    .gnt_rd_valid_o   (gnt_rd_valid),
    .gnt_rd_src_o     (gnt_rd_src),
    .gnt_msg_valid_i  (gnt_msg_valid),
    .gnt_msg_last_i   (gnt_msg_last),
    .gnt_msg_i        (gnt_msg),
    .pair_synced_i    ('1),
    .rsy_valid_o      (),
    .rsy_msg_o        (),
    .rsy_pend_valid_i (1'b0),
    .rsy_pend_dest_i  ('0),
    .rsy_rd_valid_o   (rsy_rd_valid),
    .rsy_rd_dest_o    (),
    .rsy_msg_valid_i  (rsy_msg_valid),
    .rsy_msg_last_i   (rsy_msg_valid),
    .rsy_msg_i        ('0),
    .msg_malformed_o  (malformed),
    .msg_ignored_o    (),
    .ctrl_overrun_o   (ctrl_overrun)
  );

  // No resync messages: every read is closed by one null message.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rsy_msg_valid <= 1'b0;
    else rsy_msg_valid <= rsy_rd_valid;
  end

  // MESSAGE SOURCE MODEL
  // Each destination owes some report and grant messages. A message is identified by its
  // destination and a serial number in the body, so delivery can be checked exactly.
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned rpt_owed[NumAdapters];
  int unsigned gnt_owed[NumAdapters];
  int unsigned serial = 0;
  int unsigned sent_cells = 0;
  int unsigned sent_msgs = 0;
  int unsigned made_msgs = 0;
  bit delivered[int unsigned];
  int unsigned made_dest[int unsigned];
  int unsigned made_time[int unsigned];
  int unsigned build_of_msg[int unsigned];  // read cycle of each message, plus one
  bit hot_msg[int unsigned];
  int unsigned hot_count = 0;
  int unsigned hot_max = 0;
  longint unsigned hot_sum = 0;
  bit background_on = 1'b0;
  int unsigned background_span = NumAdapters;  // destinations the background pends to
  bit hot_on = 1'b0;

  // pend requests waiting for the one-per-cycle port
  int unsigned rpt_pend_q[$];
  bit rpt_pend_urg_q[$];
  int unsigned gnt_pend_q[$];
  bit gnt_pend_urg_q[$];

  function automatic ctrl_msg_t make_msg(input msg_type_e t, input int unsigned dest,
                                         input int unsigned cls, input int unsigned id);
    ctrl_msg_t m;
    report_body_t rb;
    grant_body_t gb;
    m = '0;
    m.mtype = t;
    m.sender = self_id;
    m.cls = ClassIdW'(cls);
    if (t == MsgReport) begin
      rb = '0;
      rb.credit_cum = id;
      rb.backlog = 24'(dest);
      m.body = rb;
    end else begin
      gb = '0;
      gb.grant_cum = 16'(dest);
      gb.reserved = 96'(id);
      m.body = gb;
    end
    return m;
  endfunction

  function automatic int unsigned msg_id(input ctrl_msg_t m);
    report_body_t rb;
    grant_body_t gb;
    rb = report_body_t'(m.body);
    gb = grant_body_t'(m.body);
    return (m.mtype == MsgReport) ? rb.credit_cum : int'(gb.reserved[31:0]);
  endfunction

  task automatic owe(input int unsigned dest, input bit urgent, input bit is_grant);
    if (is_grant) begin
      if (gnt_owed[dest] < NumClasses) gnt_owed[dest]++;
      gnt_pend_q.push_back(dest);
      gnt_pend_urg_q.push_back(urgent);
    end else begin
      if (rpt_owed[dest] < NumClasses) rpt_owed[dest]++;
      rpt_pend_q.push_back(dest);
      rpt_pend_urg_q.push_back(urgent);
    end
  endtask

  // STREAMS
  // A read answers with every message owed at that time, created then, as the credit
  // units build messages from current state at read time.
  ctrl_msg_t rpt_stream[$];
  ctrl_msg_t gnt_stream[$];
  int unsigned rpt_wait = 0;
  int unsigned gnt_wait = 0;
  bit rpt_hot_owed = 0;

  task automatic build_stream(input int unsigned dest, input bit is_grant);
    int unsigned n;
    n = is_grant ? gnt_owed[dest] : rpt_owed[dest];
    for (int unsigned k = 0; k < n; k++) begin
      ctrl_msg_t m;
      serial++;
      m = make_msg(is_grant ? MsgGrant : MsgReport, dest, k, serial);
      made_dest[serial] = dest;
      made_time[serial] = cycle;
      build_of_msg[serial] = cycle + 1;
      delivered[serial] = 1'b0;
      made_msgs++;
      if (is_grant) gnt_stream.push_back(m);
      else rpt_stream.push_back(m);
    end
    if (is_grant) gnt_owed[dest] = 0;
    else rpt_owed[dest] = 0;
  endtask

  // HOT PAIR LATENCY
  int unsigned hot_pend_time[$];
  int unsigned hot_open = 0;

  // LINK MODEL
  // Data is always waiting, so a link offers control one slot after 15 data cells.
  int unsigned slots_since_ctrl[NumPlanes];

  always_comb begin
    for (int l = 0; l < NumPlanes; l++) begin
      tx_ready[l] = rst_ni && ((cycle + l * 37) % SlotCycles == 0)
                  && (slots_since_ctrl[l] >= CtrlShare - 1);
      tx_owed[l] = slots_since_ctrl[l] >= CtrlShare - 1;
    end
  end

  // CHECK A SENT CELL
  task automatic check_cell(input int unsigned link, input ctrl_cell_t c);
    int unsigned n;
    n = c.msg_count;
    sent_cells++;
    if (n == 0 || n > MaxMsgs) begin
      $error("link %0d: cell with %0d messages", link, n);
      errors++;
    end
    for (int i = 0; i < MaxMsgs; i++) begin
      ctrl_msg_t m;
      int unsigned id;
      m = c.payload[128*i+:128];
      if (i >= n) begin
        if (m != '0) begin
          $error("link %0d: unused slot %0d not zero", link, i);
          errors++;
        end
        continue;
      end
      id = msg_id(m);
      if (!made_dest.exists(id)) begin
        $error("link %0d: unknown message %0d", link, id);
        errors++;
      end else if (made_dest[id] != c.dest) begin
        $error("message %0d for %0d sent in a cell for %0d", id, made_dest[id], c.dest);
        errors++;
      end else if (delivered[id]) begin
        $error("message %0d sent twice", id);
        errors++;
      end else begin
        delivered[id] = 1'b1;
        sent_msgs++;
        if (hot_msg.exists(id)) begin
          int unsigned lat;
          lat = cycle - made_time[id];
          hot_count++;
          hot_sum += lat;
          if (lat > hot_max) hot_max = lat;
        end
      end
    end
    if (c.payload[PayloadBits-1:MaxMsgs*128] != '0) begin
      $error("link %0d: payload bytes 224 to 235 not zero", link);
      errors++;
    end
  endtask

  // Hot latency counts from the urgent pend, so the message creation time is moved
  // back to the pend that asked for it.
  int unsigned hot_first_pend = 0;

  // A cell is placed only on a plane live to its destination at that time.
  logic [NumPlanes-1:0] tx_valid_seen;

  always @(posedge clk_i) begin
    tx_valid_seen <= rst_ni ? tx_valid : '0;
    for (int l = 0; l < NumPlanes; l++) begin
      if (rst_ni && tx_valid[l] && !tx_valid_seen[l]
          && (!spray_mask[l] || !reach[tx_cell[l].dest][l])) begin
        $error("link %0d: cell for %0d placed on a plane that is not live", l, tx_cell[l].dest);
        errors++;
      end
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) begin
      for (int l = 0; l < NumPlanes; l++) slots_since_ctrl[l] <= 0;
    end else begin
      // link acceptance
      for (int l = 0; l < NumPlanes; l++) begin
        if ((cycle + l * 37) % SlotCycles == 0) begin
          if (tx_valid[l] && tx_ready[l]) begin
            check_cell(l, tx_cell[l]);
            slots_since_ctrl[l] <= 0;
          end else begin
            slots_since_ctrl[l] <= slots_since_ctrl[l] + 1;
          end
        end
      end

      // reads from the engine
      if (rpt_rd_valid) begin
        if (rpt_stream.size() != 0) begin
          $error("report read while a stream is open");
          errors++;
        end
        if (rpt_rd_dest == AdapterW'(Hot) && rpt_owed[Hot] != 0) begin
          int unsigned first;
          first = serial + 1;
          build_stream(rpt_rd_dest, 1'b0);
          for (int unsigned id = first; id <= serial; id++) begin
            hot_msg[id] = 1'b1;
            made_time[id] = hot_first_pend;
          end
          hot_open = 0;
        end else begin
          build_stream(rpt_rd_dest, 1'b0);
        end
        rpt_wait = StreamDelay;
        if (rpt_stream.size() == 0) rpt_stream.push_back('0);
      end
      if (gnt_rd_valid) begin
        if (gnt_stream.size() != 0) begin
          $error("grant read while a stream is open");
          errors++;
        end
        build_stream(gnt_rd_src, 1'b1);
        gnt_wait = StreamDelay;
        if (gnt_stream.size() == 0) gnt_stream.push_back('0);
      end
    end
  end

  // STREAM AND PEND DRIVERS
  always @(posedge clk_i) begin
    rpt_msg_valid <= 1'b0;
    gnt_msg_valid <= 1'b0;
    rpt_pend_valid <= 1'b0;
    gnt_pend_valid <= 1'b0;
    if (rst_ni) begin
      if (rpt_wait > 0) rpt_wait--;
      else if (rpt_stream.size() != 0) begin
        rpt_msg_valid <= 1'b1;
        rpt_msg <= rpt_stream.pop_front();
        rpt_msg_last <= (rpt_stream.size() == 0);
      end
      if (gnt_wait > 0) gnt_wait--;
      else if (gnt_stream.size() != 0 && $urandom_range(0, 3) != 0) begin
        gnt_msg_valid <= 1'b1;
        gnt_msg <= gnt_stream.pop_front();
        gnt_msg_last <= (gnt_stream.size() == 0);
      end
      if (rpt_pend_q.size() != 0) begin
        rpt_pend_valid <= 1'b1;
        rpt_pend_dest <= AdapterW'(rpt_pend_q.pop_front());
        rpt_pend_urgent <= rpt_pend_urg_q.pop_front();
      end
      if (gnt_pend_q.size() != 0) begin
        gnt_pend_valid <= 1'b1;
        gnt_pend_src <= AdapterW'(gnt_pend_q.pop_front());
        gnt_pend_urgent <= gnt_pend_urg_q.pop_front();
      end
    end
  end

  // TRAFFIC
  // Background: every destination but the hot one always owes messages at the normal
  // level. Hot pair: a new urgent report at random intervals.
  always @(posedge clk_i) begin
    if (rst_ni && background_on && (cycle % 4 == 0)) begin
      int unsigned d;
      d = $urandom_range(0, background_span - 1);
      if (d != Hot) owe(d, 1'b0, $urandom_range(0, 1) == 1);
    end
    if (rst_ni && hot_on && hot_open == 0 && $urandom_range(0, 199) == 0) begin
      hot_first_pend = cycle;
      hot_open = 1;
      owe(Hot, 1'b1, 1'b0);
    end
  end

  // RECEIVE SIDE: MALFORMED MESSAGES OF EVERY KIND
  typedef enum int {
    KindGoodReport,
    KindGoodGrant,
    KindNone,
    KindResyncReq,
    KindResyncAck,
    KindUnknownType,
    KindBadSender,
    KindReportReserved,
    KindGrantReserved,
    KindBacklogRange,
    KindCount
  } kind_e;

  int unsigned exp_malformed = 0;
  int unsigned seen_malformed = 0;
  int unsigned exp_grants = 0;
  int unsigned exp_reports = 0;
  int unsigned seen_grants = 0;
  int unsigned seen_reports = 0;
  ctrl_msg_t exp_delivery[$];
  int unsigned kind_seen[KindCount];

  function automatic ctrl_msg_t make_rx_msg(input kind_e k, input logic [7:0] src);
    ctrl_msg_t m;
    report_body_t rb;
    grant_body_t gb;
    m = '0;
    m.sender = src;
    m.cls = ClassIdW'($urandom_range(0, NumClasses - 1));
    rb = '0;
    rb.backlog = 24'($urandom_range(0, IngressCells * PayloadBytes));
    rb.grant_cum = 16'($urandom);
    rb.report_seq = 16'($urandom);
    rb.credit_cum = $urandom;
    rb.next_seq = SeqW'($urandom);
    gb = '0;
    gb.grant_cum = 16'($urandom);
    gb.sync = 1'($urandom);
    unique case (k)
      KindGoodReport: begin
        m.mtype = MsgReport;
        m.body = rb;
      end
      KindGoodGrant: begin
        m.mtype = MsgGrant;
        m.body = gb;
      end
      KindNone: m.mtype = MsgNone;
      KindResyncReq: m.mtype = MsgResyncReq;
      KindResyncAck: begin
        m.mtype = MsgResyncAck;
        m.body = 113'(1) << $urandom_range(0, 5);
      end
      KindUnknownType: begin
        m.mtype = msg_type_e'($urandom_range(5, 15));
        m.body = gb;
      end
      KindBadSender: begin
        m.mtype = MsgGrant;
        m.sender = src ^ 8'(1 << $urandom_range(0, 7));
        m.body = gb;
      end
      KindReportReserved: begin
        m.mtype = MsgReport;
        rb.reserved = 11'(1 << $urandom_range(0, 10));
        m.body = rb;
      end
      KindGrantReserved: begin
        m.mtype = MsgGrant;
        gb.reserved = 96'(1) << $urandom_range(0, 95);
        m.body = gb;
      end
      KindBacklogRange: begin
        m.mtype = MsgReport;
        rb.backlog = 24'(IngressCells * PayloadBytes + 1 + $urandom_range(0, 1000));
        m.body = rb;
      end
      default: ;
    endcase
    return m;
  endfunction

  rxcell_t rx_q[NumPlanes][$];

  task automatic inject_cell(input int unsigned link, input bit bad_count);
    rxcell_t c;
    int unsigned n;
    logic [7:0] src;
    c = '0;
    src = 8'($urandom_range(0, NumAdapters - 1));
    c.hdr.ctype = CellControl;
    c.hdr.src = src;
    c.hdr.dest = self_id;
    if (bad_count) begin
      n = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(MaxMsgs + 1, 15);
      c.hdr.msg_count = 4'(n);
      for (int i = 0; i < MaxMsgs; i++) c.payload[128*i+:128] = make_rx_msg(KindGoodGrant, src);
      exp_malformed++;
    end else begin
      n = $urandom_range(1, MaxMsgs);
      c.hdr.msg_count = 4'(n);
      for (int i = 0; i < int'(n); i++) begin
        kind_e k;
        ctrl_msg_t m;
        k = kind_e'($urandom_range(0, KindCount - 1));
        kind_seen[k]++;
        m = make_rx_msg(k, src);
        c.payload[128*i+:128] = m;
        if (k == KindGoodReport || k == KindGoodGrant) exp_delivery.push_back(m);
        else exp_malformed++;
      end
    end
    rx_q[link].push_back(c);
  endtask

  // RECEIVE SIDE: CONTROL FLOOD
  // Every message carries a serial, so each one maps back to its cell. A cell must be
  // delivered whole or dropped whole, and the drops must equal the overrun count.
  localparam int unsigned FloodGrants = NumClasses;  // a built cell has one grant per class
  bit flood_mode = 1'b0;
  int unsigned flood_cell_of[ctrl_msg_t];
  int unsigned flood_size[$];
  int unsigned flood_got[$];
  int unsigned flood_overruns = 0;
  int unsigned flood_link_late = 0;
  int unsigned flood_serial = 0;

  task automatic inject_full_cell(input int unsigned link);
    rxcell_t c;
    logic [7:0] src;
    int unsigned cell_id;
    bit grant_slot[MaxMsgs];
    int unsigned placed;
    c = '0;
    src = 8'($urandom_range(0, NumAdapters - 1));
    c.hdr.ctype = CellControl;
    c.hdr.src = src;
    c.hdr.dest = self_id;
    c.hdr.msg_count = 4'(MaxMsgs);
    // The grants of the cell take random slots and the reports the rest.
    foreach (grant_slot[i]) grant_slot[i] = 1'b0;
    placed = 0;
    while (placed < FloodGrants) begin
      int unsigned i;
      i = $urandom_range(0, MaxMsgs - 1);
      if (!grant_slot[i]) begin
        grant_slot[i] = 1'b1;
        placed++;
      end
    end
    cell_id = flood_size.size();
    flood_size.push_back(MaxMsgs);
    flood_got.push_back(0);
    placed = 0;
    for (int i = 0; i < MaxMsgs; i++) begin
      ctrl_msg_t m;
      if (grant_slot[i]) begin
        grant_body_t gb;
        m = make_rx_msg(KindGoodGrant, src);
        m.cls = ClassIdW'(placed);
        placed++;
        gb = grant_body_t'(m.body);
        gb.grant_cum = 16'(flood_serial);
        m.body = gb;
      end else begin
        report_body_t rb;
        m = make_rx_msg(KindGoodReport, src);
        rb = report_body_t'(m.body);
        rb.credit_cum = flood_serial;
        m.body = rb;
      end
      flood_serial++;
      flood_cell_of[m] = cell_id;
      c.payload[128*i+:128] = m;
    end
    // The link holds one control cell while the next is received, so the one before must
    // have been taken by the time this one arrives.
    if (rx_q[link].size() != 0) flood_link_late++;
    rx_q[link].push_back(c);
  endtask

  task automatic flood_phase(input int unsigned period, input int unsigned rounds);
    for (int r = 0; r < int'(rounds); r++) begin
      for (int l = 0; l < NumPlanes; l++) inject_full_cell(l);
      wait_cycles(period);
    end
  endtask

  function automatic void flood_reset();
    flood_cell_of.delete();
    flood_size.delete();
    flood_got.delete();
    flood_overruns = 0;
    flood_link_late = 0;
  endfunction

  function automatic void flood_check(input string phase, input bit overruns_allowed);
    int unsigned whole;
    int unsigned dropped;
    int unsigned partial;
    whole = 0;
    dropped = 0;
    partial = 0;
    foreach (flood_size[c]) begin
      if (flood_got[c] == flood_size[c]) whole++;
      else if (flood_got[c] == 0) dropped++;
      else partial++;
    end
    $display("%s: cells %0d delivered whole %0d dropped %0d partial %0d, overruns %0d", phase,
             flood_size.size(), whole, dropped, partial, flood_overruns);
    if (partial != 0) begin
      $error("%s: %0d cells delivered in part", phase, partial);
      errors++;
    end
    if (dropped != flood_overruns) begin
      $error("%s: %0d cells dropped against %0d overruns counted", phase, dropped,
             flood_overruns);
      errors++;
    end
    if (!overruns_allowed && dropped != 0) begin
      $error("%s: %0d cells dropped within the stated rate", phase, dropped);
      errors++;
    end
    if (overruns_allowed && dropped == 0) begin
      $error("%s: the flood overran nothing", phase);
      errors++;
    end
    if (flood_link_late != 0) begin
      $error("%s: %0d cells still waiting at their link when the next arrived", phase,
             flood_link_late);
      errors++;
    end
  endfunction

  // REPORT ROOM
  // With +room_low=N the resequencer's room is low for N cycles of every 32, and a report
  // may be delivered only in the cycle after room was seen high.
  int unsigned room_low = 0;
  int unsigned room_phase = 0;
  logic room_seen;

  always @(posedge clk_i) begin
    room_phase <= (room_phase + 1) % 32;
    report_room <= (room_phase + 1) % 32 >= room_low;
    room_seen <= report_room;
    if (rst_ni && report_valid && !room_seen) begin
      $error("report delivered while the resequencer had no room");
      errors++;
    end
  end

  // Receive inputs change only on the clock edge, after the design has sampled them.
  always @(posedge clk_i) begin
    for (int l = 0; l < NumPlanes; l++) begin
      if (rx_valid[l] && rx_ready[l]) void'(rx_q[l].pop_front());
      rx_valid[l] <= rx_q[l].size() != 0;
      rx_cell[l] <= (rx_q[l].size() != 0) ? rx_q[l][0] : '0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && flood_mode) begin
      seen_malformed += malformed;
      flood_overruns += 32'(ctrl_overrun);
      if (grant_valid || report_valid) begin
        ctrl_msg_t m;
        m = grant_valid ? grant_msg : report_msg;
        if (!flood_cell_of.exists(m)) begin
          $error("delivered %h, which was not sent", m);
          errors++;
        end else begin
          flood_got[flood_cell_of[m]]++;
          flood_cell_of.delete(m);
        end
      end
    end else if (rst_ni) begin
      seen_malformed += malformed;
      if (ctrl_overrun) begin
        $error("control overrun outside the flood test");
        errors++;
      end
      if (grant_valid || report_valid) begin
        ctrl_msg_t m;
        ctrl_msg_t e;
        m = grant_valid ? grant_msg : report_msg;
        if (grant_valid) seen_grants++;
        else seen_reports++;
        if (grant_valid && report_valid) begin
          $error("grant and report delivered in one cycle");
          errors++;
        end
        // Cells of different links may be taken in any order, so the message is looked up.
        begin
          int found[$];
          found = exp_delivery.find_first_index(x) with (x == m);
          if (found.size() == 0) begin
            $error("delivered %h, which was not expected", m);
            errors++;
            e = m;
          end else begin
            e = exp_delivery[found[0]];
            exp_delivery.delete(found[0]);
          end
        end
        if (grant_valid != (e.mtype == MsgGrant)) begin
          $error("message delivered to the wrong unit");
          errors++;
        end
      end
    end
  end

  // SPACING MODEL
  // The destinations in their spacing, in order of placement, at most SpacingSlots of
  // them. A build starts a cycle before its reads, and its first cell is placed a cycle
  // before the cell shows on its link. A destination leaves the queue in the cycle after
  // its spacing ends. Cells of one build carry messages of the same read.
  localparam int unsigned SpacingSlots = 16;
  bit spacing_mode = 1'b0;
  int unsigned spacing_cycles = 0;
  int unsigned space_dest[$];
  int unsigned space_due[$];
  int unsigned space_full = 0;
  int unsigned space_early = 0;
  int unsigned space_builds = 0;
  int unsigned space_last[NumAdapters];

  function automatic void space_expire(input int unsigned now);
    while (space_due.size() != 0 && space_due[0] < now) begin
      void'(space_due.pop_front());
      void'(space_dest.pop_front());
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni && spacing_mode && rpt_rd_valid) begin
      int unsigned d;
      d = rpt_rd_dest;
      space_expire(cycle - 1);
      foreach (space_dest[i]) begin
        if (space_dest[i] == d) begin
          $error("build for %0d started %0d cycles before its spacing ends", d,
                 space_due[i] - cycle + 2);
          space_early++;
          errors++;
        end
      end
    end
  end

  // The first cell of a build on any link starts its spacing.
  always @(posedge clk_i) begin
    if (rst_ni && spacing_mode) begin
      for (int l = 0; l < NumPlanes; l++) begin
        if (tx_valid[l] && !tx_valid_seen[l]) begin
          int unsigned d;
          int unsigned first_msg;
          int unsigned build;
          d = tx_cell[l].dest;
          first_msg = msg_id(tx_cell[l].payload[127:0]);
          build = build_of_msg.exists(first_msg) ? build_of_msg[first_msg] : 0;
          if (build != 0 && build != space_last[d]) begin
            space_last[d] = build;
            space_builds++;
            space_expire(cycle - 1);
            if (space_dest.size() >= SpacingSlots) begin
              space_full++;
            end else begin
              space_dest.push_back(d);
              space_due.push_back(cycle - 1 + spacing_cycles);
            end
          end
        end
      end
    end
  end

  // WATCHDOG
  int unsigned max_cycles = 400000;
  always @(posedge clk_i) begin
    if (cycle > max_cycles) $fatal(1, "watchdog: test did not finish in %0d cycles", max_cycles);
  end

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic do_reset();
    rst_ni <= 1'b0;
    wait_cycles(5);
    rpt_stream.delete();
    gnt_stream.delete();
    rpt_pend_q.delete();
    rpt_pend_urg_q.delete();
    gnt_pend_q.delete();
    gnt_pend_urg_q.delete();
    for (int l = 0; l < NumPlanes; l++) rx_q[l].delete();
    for (int d = 0; d < NumAdapters; d++) begin
      rpt_owed[d] = 0;
      gnt_owed[d] = 0;
    end
    exp_delivery.delete();
    hot_open = 0;
    // Messages built before the reset are lost with it.
    foreach (delivered[id]) delivered[id] = 1'b1;
    rst_ni <= 1'b1;
    @(posedge clk_i);
  endtask

  int unsigned seed;
  string test;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "hot_pair";
    if (!$value$plusargs("room_low=%d", room_low)) room_low = 0;
    report_room = room_low == 0;
    room_seen = report_room;
    void'($urandom(seed));
    glb = '0;
    glb.enable = 1'b1;
    glb.adapter_count = 9'(NumAdapters);
    cfg = '0;
    cfg.hold = 8'(Hold);
    self_id = 8'd3;
    spray_mask = '1;
    reach = '1;
    rpt_msg_last = 1'b0;
    gnt_msg_last = 1'b0;
    rpt_msg = '0;
    gnt_msg = '0;
    rpt_pend_dest = '0;
    rpt_pend_urgent = 1'b0;
    gnt_pend_src = '0;
    gnt_pend_urgent = 1'b0;
    for (int d = 0; d < NumAdapters; d++) begin
      rpt_owed[d] = 0;
      gnt_owed[d] = 0;
    end
    wait_cycles(4);
    rst_ni <= 1'b1;
    wait_cycles(2);

    if (test == "hot_pair") begin
      // Load every other destination, then run the hot pair beside it.
      for (int d = 0; d < NumAdapters; d++) if (d != Hot) owe(d, 1'b0, d % 2 == 1);
      background_on = 1'b1;
      hot_on = 1'b1;
      wait_cycles(60000);
      // Planes down for a while: cells only on the live ones.
      spray_mask = 8'b1010_0101 & '1;
      for (int d = 0; d < NumAdapters; d += 5) reach[d] = '0;
      wait_cycles(20000);
      spray_mask = '1;
      reach = '1;
      wait_cycles(10000);
      // Reset in mid-traffic, then the same load again.
      do_reset();
      for (int d = 0; d < NumAdapters; d++) if (d != Hot) owe(d, 1'b0, d % 2 == 0);
      wait_cycles(40000);
      background_on = 1'b0;
      hot_on = 1'b0;
      wait_cycles(20000);
    end else if (test == "spacing") begin
      // Spacing long enough that more destinations are in it than the queue holds. First
      // every destination is pending, then a few more than the queue holds, so that
      // round robin comes back to a destination within its spacing.
      cfg.spacing = 8'(SpacingRun);
      spacing_cycles = SpacingRun * SlotCycles;
      spacing_mode = 1'b1;
      for (int d = 0; d < NumAdapters; d++) owe(d, 1'b0, d % 2 == 1);
      background_on = 1'b1;
      wait_cycles(15000);
      background_span = SpacingSpan;
      wait_cycles(15000);
      background_on = 1'b0;
      wait_cycles(30000);
    end else if (test == "malformed") begin
      for (int k = 0; k < 400; k++) begin
        inject_cell($urandom_range(0, NumPlanes - 1), $urandom_range(0, 9) == 0);
        wait_cycles($urandom_range(0, 12));
        if (k == 200) begin
          // Reset with cells still waiting: what was queued is dropped on both sides.
          do_reset();
          seen_malformed = 0;
          exp_malformed = 0;
        end
      end
      wait_cycles(2000);
    end else if (test == "flood") begin
      // Twice the guaranteed share of every link in full cells, all links at once, then
      // every link sending full cells back to back.
      flood_mode = 1'b1;
      flood_phase(SlotCycles * CtrlShare / 2, 200);
      wait_cycles(400);
      flood_check("twice the share", 1'b0);
      flood_reset();
      flood_phase(SlotCycles, 300);
      wait_cycles(2000);
      flood_check("flood", 1'b1);
      if (seen_malformed != 0) begin
        $error("%0d good messages counted as malformed", seen_malformed);
        errors++;
      end
    end else begin
      $fatal(1, "unknown test %s", test);
    end

    // END CHECKS
    if (test == "hot_pair") begin
      int unsigned lost;
      lost = 0;
      foreach (delivered[id]) if (!delivered[id]) lost++;
      $display("hot pair: %0d messages, latency max %0d mean %0d cycles, bound %0d", hot_count,
               hot_max, (hot_count != 0) ? int'(hot_sum / hot_count) : 0, HotBound);
      $display("cells %0d, messages %0d built %0d, not delivered %0d", sent_cells, sent_msgs,
               made_msgs, lost);
      if (hot_count < 100) begin
        $error("hot pair measured only %0d messages", hot_count);
        errors++;
      end
      if (hot_max > HotBound) begin
        $error("hot pair latency %0d above the bound %0d", hot_max, HotBound);
        errors++;
      end
      if (lost != 0) begin
        $error("%0d messages never sent", lost);
        errors++;
      end
    end else if (test == "spacing") begin
      int unsigned lost;
      lost = 0;
      foreach (delivered[id]) if (!delivered[id]) lost++;
      $display("spacing %0d cycles: %0d builds placed, %0d with the queue full, %0d early", spacing_cycles,
               space_builds, space_full, space_early);
      $display("cells %0d, messages %0d built %0d, not delivered %0d", sent_cells, sent_msgs,
               made_msgs, lost);
      if (lost != 0) begin
        $error("%0d messages never sent", lost);
        errors++;
      end
      if (space_full == 0) begin
        $error("the spacing queue never filled");
        errors++;
      end
    end else if (test == "malformed") begin
      $display("malformed expected %0d counted %0d; grants %0d reports %0d delivered", exp_malformed,
               seen_malformed, seen_grants, seen_reports);
      for (int k = 0; k < KindCount; k++) begin
        if (kind_seen[k] == 0) begin
          $error("message kind %0d never injected", k);
          errors++;
        end
      end
      if (seen_malformed != exp_malformed) begin
        $error("malformed count %0d, expected %0d", seen_malformed, exp_malformed);
        errors++;
      end
      if (exp_delivery.size() != 0) begin
        $error("%0d good messages not delivered", exp_delivery.size());
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
