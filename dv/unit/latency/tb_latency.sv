// Sub-system testbench of the transmit path, from the host bus to the first beat on a link.
module tb_latency;
  import chb_pkg::*;

  localparam int Bound = 48;  // start of packet in to first cell on a link, credit held
  localparam int PktBytes = 1500;
  localparam int GrantLead = 60;  // grants applied at least this long before the start
  localparam int IdleGap = 32;  // after the last cell of a packet starts on its link
  localparam int MaxCycles = 200000;
  localparam int SlotPeriod = 2 * NumPlanes;  // one turn of the spray's link rotation
  localparam int Kinds = NumPlanes + 1;  // fresh VOQ, then 1 to NumPlanes links left
  localparam int CellsPerPkt = (PktBytes + IchBytes + PayloadBytes - 1) / PayloadBytes;
  localparam int MaxCopies = 5;  // copies of one multicast packet below the adapter count
  localparam int McAdapterCount = 250;  // group members from here up get no copy
  localparam int McRspLatency = 3;  // group table read to its answer

  // CLOCK AND CONFIGURATION
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  glb_cfg_t glb;
  seg_cfg_t seg_cfg;
  voq_cfg_t voq_cfg;
  spray_cfg_t spray_cfg;
  link_cfg_t link_cfg;
  ctrl_cfg_t ctrl_cfg;
  logic [AdapterIdW-1:0] self_id;

  always #1 clk = ~clk;

  // HOST RECEIVE
  logic host_valid;
  logic host_ready;
  logic [HostBits-1:0] host_data;
  host_rx_seg_t [HostSegs-1:0] host_seg;

  // SEGMENTER TO VOQ MANAGER
  logic [1:0] adm_req_valid;
  adm_req_t [1:0] adm_req;
  logic [1:0] adm_rsp_valid;
  logic [1:0] adm_rsp_ok;
  logic adm_ret_valid;
  adm_ret_t adm_ret;
  logic icell_valid;
  logic icell_ready;
  icell_t icell;
  logic voq_flush_valid;
  logic [VoqW-1:0] voq_flush_voq;
  logic voq_init_done;
  voq_ev_t voq_ev;
  seg_ev_t seg_ev;
  logic mcg_req_valid;
  mcg_req_t mcg_req;
  logic mcg_rsp_valid;
  logic [31:0] mcg_rsp_rdata;

  // VOQ MANAGER, CREDIT AND SPRAY
  logic voq_upd_valid;
  voq_upd_t voq_upd;
  logic deq_valid;
  logic [VoqW-1:0] deq_voq;
  logic deq_rsp_valid;
  icell_t deq_rsp;
  logic elig_valid;
  elig_upd_t elig;
  logic [NumVoqs-1:0] credit_idle;
  logic dep_valid;
  departure_t dep;
  logic stamp_valid;
  stamp_t stamp;
  logic grant_valid;
  ctrl_msg_t grant_msg;
  logic rpt_pend_valid;
  logic [AdapterW-1:0] rpt_pend_dest;
  logic rpt_pend_urgent;
  logic rpt_msg_valid;
  logic rpt_msg_last;
  ctrl_msg_t rpt_msg;
  logic rsy_op_ready;
  logic rsy_res_valid;
  rsy_credit_res_t rsy_res;
  logic grant_stale;
  logic grant_over_cap;

  // LINKS
  logic [NumPlanes-1:0] tx_data_valid;
  logic [NumPlanes-1:0] tx_data_ready;
  txcell_t tx_data_cell;
  logic [NumPlanes-1:0] link_valid;
  logic [NumPlanes-1:0] link_start;
  logic [NumPlanes-1:0][BeatBits-1:0] link_data;
  logic [NumPlanes-1:0] link_ctrl_ready;
  logic [NumPlanes-1:0] link_ctrl_owed;
  logic [NumPlanes-1:0] tx_data_open;
  logic [NumPlanes-1:0] tx_ret_valid;
  logic [NumPlanes-1:0] tx_ret_ready;
  txcell_t [NumPlanes-1:0] tx_ret_cell;
  logic [NumAdapters-1:0][NumPlanes-1:0] reach;

  assign reach = '1;

  // UNITS, WIRED AS IN THE TOP LEVEL
  chb_segmenter u_segmenter (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .glb_i          (glb),
    .cfg_i          (seg_cfg),
    .init_done_i    (voq_init_done),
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
    .cell_valid_o   (icell_valid),
    .cell_ready_i   (icell_ready),
    .cell_o         (icell),
    .flush_valid_i  (voq_flush_valid),
    .flush_voq_i    (voq_flush_voq),
    .credit_idle_i  (credit_idle),
    .mcg_req_valid_i(mcg_req_valid),
    .mcg_req_i      (mcg_req),
    .mcg_rsp_valid_o(mcg_rsp_valid),
    .mcg_rsp_rdata_o(mcg_rsp_rdata),
    .ev_o           (seg_ev)
  );

  chb_voq_mgr u_voq_mgr (
    .clk_i           (clk),
    .rst_ni          (rst_ni),
    .cfg_i           (voq_cfg),
    .adm_req_valid_i (adm_req_valid),
    .adm_req_i       (adm_req),
    .adm_rsp_valid_o (adm_rsp_valid),
    .adm_rsp_ok_o    (adm_rsp_ok),
    .adm_ret_valid_i (adm_ret_valid),
    .adm_ret_i       (adm_ret),
    .cell_valid_i    (icell_valid),
    .cell_ready_o    (icell_ready),
    .cell_i          (icell),
    .deq_valid_i     (deq_valid),
    .deq_voq_i       (deq_voq),
    .deq_rsp_valid_o (deq_rsp_valid),
    .deq_rsp_o       (deq_rsp),
    .upd_valid_o     (voq_upd_valid),
    .upd_o           (voq_upd),
    .ph_flush_valid_i(1'b0),
    .ph_flush_dest_i ('0),
    .sw_flush_valid_i(1'b0),
    .sw_flush_voq_i  ('0),
    .flush_valid_o   (voq_flush_valid),
    .flush_voq_o     (voq_flush_voq),
    .init_done_o     (voq_init_done),
    .ev_o            (voq_ev)
  );

  chb_req_credit #(
    .DepLag(2)
  ) u_req_credit (
    .clk_i            (clk),
    .rst_ni           (rst_ni),
    .glb_i            (glb),
    .cfg_i            (ctrl_cfg),
    .self_id_i        (self_id),
    .voq_upd_valid_i  (voq_upd_valid),
    .voq_upd_i        (voq_upd),
    .flush_valid_i    (voq_flush_valid),
    .flush_voq_i      (voq_flush_voq),
    .dep_valid_i      (dep_valid),
    .dep_i            (dep),
    .stamp_valid_o    (stamp_valid),
    .stamp_o          (stamp),
    .elig_valid_o     (elig_valid),
    .elig_o           (elig),
    .credit_idle_o    (credit_idle),
    .grant_valid_i    (grant_valid),
    .grant_msg_i      (grant_msg),
    .rpt_pend_valid_o (rpt_pend_valid),
    .rpt_pend_dest_o  (rpt_pend_dest),
    .rpt_pend_urgent_o(rpt_pend_urgent),
    .rpt_rd_valid_i   (1'b0),
    .rpt_rd_dest_i    ('0),
    .rpt_msg_valid_o  (rpt_msg_valid),
    .rpt_msg_last_o   (rpt_msg_last),
    .rpt_msg_o        (rpt_msg),
    .rsy_op_valid_i   (1'b0),
    .rsy_op_ready_o   (rsy_op_ready),
    .rsy_op_i         ('0),
    .rsy_res_valid_o  (rsy_res_valid),
    .rsy_res_o        (rsy_res),
    .grant_stale_o    (grant_stale),
    .grant_over_cap_o (grant_over_cap)
  );

  chb_spray u_spray (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .cfg_i          (spray_cfg),
    .self_id_i      (self_id),
    .voq_upd_valid_i(voq_upd_valid),
    .voq_upd_i      (voq_upd),
    .elig_valid_i   (elig_valid),
    .elig_i         (elig),
    .flush_valid_i  (voq_flush_valid),
    .flush_voq_i    (voq_flush_voq),
    .spray_mask_i   ('1),
    .reach_i        (reach),
    .xoff_i         ('0),
    .deq_valid_o    (deq_valid),
    .deq_voq_o      (deq_voq),
    .deq_rsp_valid_i(deq_rsp_valid),
    .deq_rsp_i      (deq_rsp),
    .dep_valid_o    (dep_valid),
    .dep_o          (dep),
    .stamp_valid_i  (stamp_valid),
    .stamp_i        (stamp),
    .tx_valid_o     (tx_data_valid),
    .tx_cell_o      (tx_data_cell),
    .tx_ready_i     (tx_data_ready),
    .tx_open_i      (tx_data_open),
    .ret_valid_i    (tx_ret_valid),
    .ret_ready_o    (tx_ret_ready),
    .ret_cell_i     (tx_ret_cell)
  );

  for (genvar l = 0; l < NumPlanes; l++) begin : g_link
    chb_link_tx #(
      .LinkId(l)
    ) u_link_tx (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .cfg_i       (link_cfg),
      .self_id_i   (self_id),
      .init_done_i (voq_init_done),
      .data_valid_i(tx_data_valid[l]),
      .data_ready_o(tx_data_ready[l]),
      .data_cell_i (tx_data_cell),
      .ctrl_valid_i(1'b0),
      .ctrl_ready_o(link_ctrl_ready[l]),
      .ctrl_cell_i ('0),
      .ctrl_owed_o (link_ctrl_owed[l]),
      .xoff_i      ('0),
      .plane_live_i(1'b1),
      .gap_timeout_i(16'd2300),
      .data_open_o (tx_data_open[l]),
      .ret_valid_o (tx_ret_valid[l]),
      .ret_ready_i (tx_ret_ready[l]),
      .ret_cell_o  (tx_ret_cell[l]),
      .tx_valid_o  (link_valid[l]),
      .tx_start_o  (link_start[l]),
      .tx_data_o   (link_data[l]),
      .tx_ready_i  (1'b1)
    );
  end

  // TEST STATE
  int cyc;
  int errors;
  int misses;
  int worst;
  int best;
  longint total;
  int count;
  int hist[int];
  int stage_min[6];
  int stage_max[6];
  string stage_name[6] = '{"start to cell at the VOQ manager", "cell to VOQ update",
                           "update to dequeue token", "token to dequeue", "dequeue to push",
                           "push to first beat on a link"};
  bit watch;
  logic [VoqW-1:0] watch_voq;
  int sop_cyc;
  int t_cell, t_upd, t_elig, t_deq, t_push, t_beat;
  int beat_link;
  int cells_out;
  bit trace;

  // Per VOQ: cells seen on the links, links of the current plane round, grants applied
  int sent[NumVoqs];
  logic [NumPlanes-1:0] round[NumVoqs];
  int granted[NumVoqs];

  // Copies of the packet in flight, the first of them on the watched VOQ
  int copies;
  logic [VoqW-1:0] copy_voq[MaxCopies];
  int copy_seq[MaxCopies];  // sequence number of the copy's first cell
  int cell_link[MaxCopies][CellsPerPkt];  // link of each cell of a copy, by sequence offset

  // Group table: bitmaps of the groups used, the table's expected contents, reads in flight
  bit [NumAdapters-1:0] group_map[int];
  bit [NumAdapters-1:0] table_words[int];
  int group_count;
  logic [31:0] read_expect[$];
  int read_due[$];
  int reads_checked;
  int table_errors;
  int stray_cells;
  int copy_total;

  // Segmenter counters
  int seg_pkts;
  int seg_drops;

  // Per kind of packet
  int kind_count[Kinds];
  int kind_best[Kinds];
  int kind_worst[Kinds];
  int kind_misses[Kinds];
  bit seen_phase[Kinds][SlotPeriod];

  // Per group size: unicast, one member, several members
  int size_count[3];
  int size_best[3];
  int size_worst[3];
  int size_misses[3];

  // Stage times of the watched VOQ, each the first of its kind after the start.
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (watch) begin
      if (t_cell < 0 && icell_valid && icell_ready && icell.voq == watch_voq) t_cell = cyc;
      if (t_upd < 0 && voq_upd_valid && voq_upd.voq == watch_voq && voq_upd.cells != '0)
        t_upd = cyc;
      if (t_elig < 0 && elig_valid && elig.voq == watch_voq) t_elig = cyc;
      if (t_deq < 0 && deq_valid && deq_voq == watch_voq) t_deq = cyc;
      if (t_push < 0 && tx_data_valid != '0
          && tx_data_cell.hdr.dest == AdapterIdW'(watch_voq[VoqW-1:ClassW])
          && tx_data_cell.hdr.cls == ClassIdW'(watch_voq[ClassW-1:0]))
        t_push = cyc;
    end
  end

  // Cells into the VOQ manager, each of a copy of the packet. A copy to a destination
  // outside the group holds no credit and never reaches a link, so it is caught here.
  always @(posedge clk) begin
    bit known;
    known = 1'b0;
    for (int c = 0; c < copies; c++) if (icell.voq == copy_voq[c]) known = 1'b1;
    if (rst_ni && icell_valid && icell_ready && !(watch && known)) begin
      $display("ERROR: cycle %0d: cell into VOQ %0d, not of the packet sent", cyc, icell.voq);
      stray_cells++;
    end
  end

  // Cells of the packet's copies on the links, several of which may start in one cycle.
  // The first cell of the first copy to start is its first cell on a link, whatever its
  // sequence number.
  always @(posedge clk) begin
    int started;
    started = 0;
    for (int l = 0; l < NumPlanes; l++) begin
      cell_hdr_t hdr;
      int offset;
      int owner;
      hdr = cell_hdr_t'(link_data[l]);
      owner = -1;
      if (rst_ni && link_valid[l] && link_start[l] && hdr.ctype == CellData) begin
        for (int c = 0; c < copies; c++) begin
          if (watch && hdr.dest == AdapterIdW'(copy_voq[c][VoqW-1:ClassW])
              && hdr.cls == ClassIdW'(copy_voq[c][ClassW-1:0]))
            owner = c;
        end
        if (owner < 0) begin
          $display("ERROR: cycle %0d: data cell to %0d class %0d on link %0d, not of the packet sent",
                   cyc, hdr.dest, hdr.cls, l);
          errors++;
        end else begin
          started++;
          offset = int'(SeqW'(hdr.seq - SeqW'(copy_seq[owner])));
          if (offset >= CellsPerPkt || cell_link[owner][offset] >= 0) begin
            $display("ERROR: cycle %0d: cell %0d to %0d on link %0d is not a new cell of the packet",
                     cyc, hdr.seq, hdr.dest, l);
            errors++;
          end else begin
            cell_link[owner][offset] = l;
          end
          if (trace)
            $display("cycle %0d: link %0d dest %0d seq %0d fill %0d offset %0d", cyc, l, hdr.dest,
                     hdr.seq, hdr.fill, hdr.first_offset);
          if (owner == 0 && t_beat < 0) begin
            t_beat = cyc;
            beat_link = l;
          end
          if (hdr.plane != PlaneIdW'(l)
              || (hdr.seq == SeqW'(copy_seq[owner])) != (hdr.first_offset == 8'd0)) begin
            $display("ERROR: cell %0d to %0d has offset %0d and plane %0d on link %0d", hdr.seq,
                     hdr.dest, hdr.first_offset, hdr.plane, l);
            errors++;
          end
        end
      end
    end
    cells_out += started;
  end

  // Group table answers, each against the words written before its read
  always @(posedge clk) begin
    if (read_due.size() > 0 && read_due[0] == cyc) begin
      if (!mcg_rsp_valid) begin
        $display("ERROR: cycle %0d: group table answer missing", cyc);
        table_errors++;
      end else if (mcg_rsp_rdata !== read_expect[0]) begin
        $display("ERROR: cycle %0d: group table read %h, expected %h", cyc, mcg_rsp_rdata,
                 read_expect[0]);
        table_errors++;
      end
      void'(read_due.pop_front());
      void'(read_expect.pop_front());
      reads_checked++;
    end else if (rst_ni && mcg_rsp_valid) begin
      $display("ERROR: cycle %0d: group table answer with no read", cyc);
      table_errors++;
    end
    if (rst_ni && mcg_req_valid && !mcg_req.write) begin
      int group;
      group = int'(mcg_req.group);
      read_due.push_back(cyc + McRspLatency);
      read_expect.push_back(table_words.exists(group) ? table_words[group][32*mcg_req.word+:32] : '0);
    end
  end

  // Copies that left the segmenter, and copies it dropped
  always @(posedge clk) begin
    if (rst_ni) begin
      seg_pkts += int'(seg_ev.pkts);
      seg_drops += int'(seg_ev.runt) + int'(seg_ev.bad_dest) + int'(seg_ev.len_mismatch)
          + int'(seg_ev.missing_eop) + int'(seg_ev.host_err) + int'(seg_ev.adm_drop)
          + int'(seg_ev.flush_cut) + int'(seg_ev.mc_empty);
    end
  end

  // STIMULUS
  task automatic tick(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_grant(int dest, int cls, int count);
    grant_body_t body;
    @(negedge clk);
    body = '0;
    body.grant_cum = 16'(count);
    grant_msg = '0;
    grant_msg.mtype = MsgGrant;
    grant_msg.sender = AdapterIdW'(dest);
    grant_msg.cls = ClassIdW'(cls);
    grant_msg.body = body;
    grant_valid = 1'b1;
    @(negedge clk);
    grant_valid = 1'b0;
  endtask

  // One packet from lane 0, 16 bytes a lane and 8 lanes a beat, to a group when group is
  // not negative. The start beat is taken in the cycle sop_cyc.
  task automatic send_packet(int dest, int cls, int port, int group);
    int lanes;
    int beats;
    lanes = (PktBytes + 15) / 16;
    beats = (lanes + 7) / 8;
    @(negedge clk);
    for (int b = 0; b < beats; b++) begin
      host_data = '0;
      for (int k = 0; k < HostBytes; k++) host_data[8*k+:8] = 8'($urandom);
      host_seg = '0;
      if (b == 0) begin
        host_seg[0].sop = 1'b1;
        host_seg[0].sop_lane = 2'd0;
        host_seg[0].meta.dest = AdapterIdW'(dest);
        host_seg[0].meta.port = PortW'(port);
        host_seg[0].meta.cls = ClassIdW'(cls);
        host_seg[0].meta.len = LenW'(PktBytes);
        host_seg[0].meta.mcast = group >= 0;
        host_seg[0].meta.group = McGroupW'(group >= 0 ? group : 0);
      end
      if (b == beats - 1) begin
        int last;
        last = (lanes - 1) % 8;
        host_seg[last/4].eop = 1'b1;
        host_seg[last/4].eop_lane = 2'(last % 4);
        host_seg[last/4].eop_bytes = 4'((PktBytes - 1) % 16);
      end
      host_valid = 1'b1;
      #0.1;
      while (!host_ready) @(negedge clk);
      if (b == 0) sop_cyc = cyc;
      @(negedge clk);
    end
    host_valid = 1'b0;
    host_seg = '0;
  endtask

  // One packet, started at a slot phase once every copy's VOQ holds its grants. A unicast
  // packet has one destination and a group of -1. The copies of a multicast packet go to
  // dests, in ascending order, and the first of them is measured.
  task automatic measure(int index, int dests[$], int cls, int group, int phase);
    logic [VoqW-1:0] voq;
    int kind;
    int size;
    int took;
    int limit;
    int at[7];
    copies = dests.size();
    for (int c = 0; c < copies; c++) begin
      copy_voq[c] = VoqW'({AdapterW'(dests[c]), ClassW'(cls)});
      granted[copy_voq[c]] += 2;
      apply_grant(dests[c], cls, granted[copy_voq[c]]);
    end
    voq = copy_voq[0];
    watch_voq = voq;
    tick(GrantLead - 1);
    @(negedge clk);
    while (cyc % SlotPeriod != phase) @(negedge clk);

    kind = sent[voq] == 0 ? 0 : NumPlanes - $countones(round[voq]);
    size = group < 0 ? 0 : copies == 1 ? 1 : 2;
    for (int c = 0; c < copies; c++) begin
      copy_seq[c] = sent[copy_voq[c]];
      for (int i = 0; i < CellsPerPkt; i++) cell_link[c][i] = -1;
    end
    t_cell = -1;
    t_upd = -1;
    t_elig = -1;
    t_deq = -1;
    t_push = -1;
    t_beat = -1;
    cells_out = 0;
    watch = 1'b1;
    send_packet(group < 0 ? dests[0] : 0, cls, index % NumPorts, group);
    limit = cyc + 2000 * copies;
    while ((t_beat < 0 || cells_out < copies * CellsPerPkt) && cyc < limit) tick(1);
    if (t_beat < 0 || cells_out != copies * CellsPerPkt) begin
      $display("ERROR: packet %0d to %0d class %0d: %0d of %0d cells on the links, %0d copies",
               index, dests[0], cls, cells_out, copies * CellsPerPkt, copies);
      errors++;
      watch = 1'b0;
      return;
    end

    // Plane round of each copy's VOQ, in sequence order, every plane live
    for (int c = 0; c < copies; c++) begin
      for (int i = 0; i < CellsPerPkt; i++) begin
        if (cell_link[c][i] < 0) continue;
        if (round[copy_voq[c]][cell_link[c][i]]) begin
          $display("ERROR: packet %0d: cell %0d to %0d on link %0d, which its VOQ used before in this round",
                   index, copy_seq[c] + i, dests[c], cell_link[c][i]);
          errors++;
        end
        round[copy_voq[c]][cell_link[c][i]] = 1'b1;
        if (round[copy_voq[c]] == '1) round[copy_voq[c]] = '0;
      end
      sent[copy_voq[c]] += CellsPerPkt;
    end

    took = t_beat - sop_cyc;
    $display("packet %0d: %0d cycles, %s, %s, phase %0d, link %0d (cell %0d, update %0d, token %0d, dequeue %0d, push %0d, beat %0d after the start)",
             index, took, size_name(size), kind_name(kind), sop_cyc % SlotPeriod, beat_link,
             t_cell - sop_cyc, t_upd - sop_cyc, t_elig - sop_cyc, t_deq - sop_cyc,
             t_push - sop_cyc, took);
    at = '{sop_cyc, t_cell, t_upd, t_elig, t_deq, t_push, t_beat};
    for (int i = 0; i < 6; i++) begin
      if (at[i+1] < at[i]) begin
        $display("ERROR: packet %0d: %s not seen in order", index, stage_name[i]);
        errors++;
      end
      if (count == 0 || at[i+1] - at[i] < stage_min[i]) stage_min[i] = at[i+1] - at[i];
      if (count == 0 || at[i+1] - at[i] > stage_max[i]) stage_max[i] = at[i+1] - at[i];
    end

    // Figures
    if (took > worst) worst = took;
    if (took < best) best = took;
    total += took;
    count++;
    if (hist.exists(took)) hist[took]++;
    else hist[took] = 1;
    if (kind_count[kind] == 0 || took < kind_best[kind]) kind_best[kind] = took;
    if (kind_count[kind] == 0 || took > kind_worst[kind]) kind_worst[kind] = took;
    kind_count[kind]++;
    seen_phase[kind][sop_cyc%SlotPeriod] = 1'b1;
    if (size_count[size] == 0 || took < size_best[size]) size_best[size] = took;
    if (size_count[size] == 0 || took > size_worst[size]) size_worst[size] = took;
    size_count[size]++;
    if (took > Bound) begin
      $display("TARGET MISS: start_latency at cycle %0d: packet %0d (%s, %s) took %0d cycles from start to first cell on a link (bound %0d)",
               cyc, index, size_name(size), kind_name(kind), took, Bound);
      misses++;
      kind_misses[kind]++;
      size_misses[size]++;
    end
    copy_total += copies;
    tick(IdleGap);
    watch = 1'b0;
  endtask

  // GROUP TABLE
  // One access a cycle, from a negedge. The first write to a group clears its other words.
  task automatic table_access(bit write, int group, int word);
    mcg_req = '0;
    mcg_req.write = write;
    mcg_req.group = McGroupW'(group);
    mcg_req.word = 3'(word);
    if (write) begin
      mcg_req.wdata = group_map[group][32*word+:32];
      if (!table_words.exists(group)) table_words[group] = '0;
      table_words[group][32*word+:32] = mcg_req.wdata;
    end
    mcg_req_valid = 1'b1;
    @(negedge clk);
    mcg_req_valid = 1'b0;
  endtask

  // A new group of the given members, at a group number spread over the table
  function automatic int new_group(bit [NumAdapters-1:0] members);
    int group;
    group = (263 * group_count + 5) % McGroups;
    group_count++;
    group_map[group] = members;
    return group;
  endfunction

  // Members of a group whose lowest member is first. A group of several adds members in
  // words 4 and 7 of the bitmap, some of them at or above the adapter count.
  function automatic bit [NumAdapters-1:0] members_of(int first, bit several, int variant);
    bit [NumAdapters-1:0] members;
    int others[$];
    members = '0;
    members[first] = 1'b1;
    if (several) begin
      case (variant % 3)
        0: others = {246};
        1: others = {140, 231, 252};
        default: others = {140, 231, 232, 246, 252, 255};
      endcase
      foreach (others[i]) if (others[i] > first) members[others[i]] = 1'b1;
    end
    return members;
  endfunction

  // Destinations of a group's copies, below the adapter count and in ascending order
  function automatic void copies_of(int group, output int dests[$]);
    dests = {};
    for (int d = 0; d < int'(glb.adapter_count) && d < NumAdapters; d++)
      if (group_map[group][d]) dests.push_back(d);
  endfunction

  // Writes the words that hold members, each read back in the next cycle, then reads
  // every word of every group and of one group never written.
  task automatic program_groups();
    int unused;
    @(negedge clk);
    foreach (group_map[g]) begin
      for (int w = 0; w < NumAdapters / 32; w++) begin
        if (group_map[g][32*w+:32] == '0) continue;
        table_access(1'b1, g, w);
        table_access(1'b0, g, w);
      end
    end
    unused = McGroups - 1;
    while (group_map.exists(unused)) unused--;
    foreach (group_map[g]) for (int w = 0; w < NumAdapters / 32; w++) table_access(1'b0, g, w);
    for (int w = 0; w < NumAdapters / 32; w++) table_access(1'b0, unused, w);
    tick(McRspLatency + 1);
  endtask

  function automatic string size_name(int size);
    case (size)
      0: return "unicast";
      1: return "group of one";
      default: return "group of several";
    endcase
  endfunction

  function automatic string kind_name(int kind);
    if (kind == 0) return "fresh VOQ";
    return $sformatf("%0d of %0d links left in the round", kind, NumPlanes);
  endfunction

  // MAIN
  initial begin
    int packets;
    int flows;
    int seed;
    int keepalive;
    int index;
    bit multicast;
    int dests[$];
    int fresh_group[int];
    int one_group[int];
    int several_group[int];
    if (!$value$plusargs("packets=%d", packets)) packets = 64;
    if (!$value$plusargs("flows=%d", flows)) flows = SlotPeriod;
    if (!$value$plusargs("keepalive=%d", keepalive)) keepalive = 1024;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    multicast = $test$plusargs("multicast");

    cyc = 0;
    errors = 0;
    misses = 0;
    worst = 0;
    best = 1 << 30;
    total = 0;
    count = 0;
    watch = 1'b0;
    watch_voq = '0;
    copies = 0;
    group_count = 0;
    reads_checked = 0;
    table_errors = 0;
    stray_cells = 0;
    copy_total = 0;
    seg_pkts = 0;
    seg_drops = 0;
    host_valid = 1'b0;
    host_data = '0;
    host_seg = '0;
    grant_valid = 1'b0;
    grant_msg = '0;
    mcg_req_valid = 1'b0;
    mcg_req = '0;
    self_id = '0;
    for (int v = 0; v < NumVoqs; v++) begin
      sent[v] = 0;
      round[v] = '0;
      granted[v] = 0;
    end
    for (int k = 0; k < Kinds; k++) begin
      kind_count[k] = 0;
      kind_misses[k] = 0;
      for (int p = 0; p < SlotPeriod; p++) seen_phase[k][p] = 1'b0;
    end
    for (int z = 0; z < 3; z++) begin
      size_count[z] = 0;
      size_misses[z] = 0;
    end

    glb = '0;
    glb.enable = 1'b1;
    glb.adapter_count = multicast ? 9'(McAdapterCount) : 9'd256;
    seg_cfg.pack_hold = 12'd16;
    seg_cfg.pack_idle = 12'd256;
    for (int c = 0; c < NumClasses; c++) voq_cfg.class_reserve[c] = (IcellW + 1)'(IngressCells / 32);
    voq_cfg.shared_limit = (IcellW + 1)'(IngressCells * 3 / 4);
    voq_cfg.voq_limit = (IcellW + 1)'(IngressCells / 4);
    spray_cfg.threshold_shift = 4'd2;
    link_cfg.keepalive_interval = 16'(keepalive);
    link_cfg.ctrl_share = 5'd16;
    ctrl_cfg = '0;
    ctrl_cfg.hold = 8'd8;
    ctrl_cfg.refresh = 16'd4096;
    ctrl_cfg.report_gap = 8'd3;
    ctrl_cfg.grant_cap = 8'd160;
    ctrl_cfg.spacing = 8'd22;
    ctrl_cfg.resync_quiet = 16'd4600;

    // Multicast groups. The first copies of the fresh packets go to 10 + 7k and those of
    // flow f to 2 + 14f, and the other members are in neither set, so replayed copies
    // leave the round of every measured VOQ alone.
    if (multicast) begin
      if (packets > 32) begin
        $display("ERROR: at most 32 fresh multicast packets, %0d asked", packets);
        errors++;
        packets = 32;
      end
      if (flows > SlotPeriod) begin
        $display("ERROR: at most %0d multicast flows, %0d asked", SlotPeriod, flows);
        errors++;
        flows = SlotPeriod;
      end
      for (int k = 0; k < packets; k++)
        fresh_group[k] = new_group(members_of(10 + 7 * k, (k / SlotPeriod) % 2 == 1, k));
      for (int f = 0; f < flows; f++) begin
        one_group[f] = new_group(members_of(2 + 14 * f, 1'b0, 0));
        several_group[f] = new_group(members_of(2 + 14 * f, 1'b1, f));
      end
    end

    tick(5);
    rst_ni = 1'b1;
    if (multicast) program_groups();
    while (!voq_init_done) tick(1);
    tick(100);

    // Fresh VOQs, at random slot phases for unicast packets and at every phase in turn
    // for multicast packets, whose groups of one member come before those of several
    index = 0;
    for (int k = 0; k < packets && cyc <= MaxCycles; k++) begin
      if (multicast) begin
        copies_of(fresh_group[k], dests);
        measure(index, dests, k % NumClasses, fresh_group[k], k % SlotPeriod);
      end else begin
        dests = {1 + (k % 127)};
        measure(index, dests, k % NumClasses, -1, int'($unsigned($random(seed)) % SlotPeriod));
      end
      index++;
    end

    // Partly used rounds. Each flow sends NumPlanes + 1 packets in turn, each packet one
    // cell short of a whole round, so its rounds have every count of links left. The
    // links left follow from where the flow's first packet met the rotation, so every
    // flow starts that packet at phase 0, and packet j of flow f at phase f + 5j. Over
    // SlotPeriod flows each count then meets every phase, against the links left as well
    // as against the rotation. A multicast flow alternates between its group of one and
    // its group of several, both with the flow's VOQ as the first copy.
    for (int f = 0; f < flows && cyc <= MaxCycles; f++) begin
      for (int j = 0; j <= NumPlanes && cyc <= MaxCycles; j++) begin
        int phase;
        phase = j == 0 ? 0 : (f + 5 * j) % SlotPeriod;
        if (multicast) begin
          int group;
          group = (f + j) % 2 == 0 ? one_group[f] : several_group[f];
          copies_of(group, dests);
          measure(index, dests, f % NumClasses, group, phase);
        end else begin
          dests = {255 - (f % 128)};
          measure(index, dests, f % NumClasses, -1, phase);
        end
        index++;
      end
    end

    // RESULTS
    if (count != packets + flows * (NumPlanes + 1)) begin
      $display("ERROR: %0d of %0d packets measured", count, packets + flows * (NumPlanes + 1));
      errors++;
    end
    tick(IdleGap);
    if (seg_pkts != copy_total || seg_drops != 0) begin
      $display("ERROR: the segmenter counted %0d copies sent and %0d dropped, %0d sent",
               seg_pkts, seg_drops, copy_total);
      errors++;
    end
    errors += table_errors + stray_cells;
    if (multicast && (reads_checked == 0 || read_due.size() != 0)) begin
      $display("ERROR: %0d group table reads checked, %0d unanswered", reads_checked,
               read_due.size());
      errors++;
    end
    foreach (hist[t]) $display("LATENCY: %0d cycles, %0d packets", t, hist[t]);
    if (count > 0) begin
      for (int i = 0; i < 6; i++)
        $display("LATENCY: %s, %0d to %0d cycles", stage_name[i], stage_min[i], stage_max[i]);
    end
    for (int k = 0; k < Kinds; k++) begin
      int phases;
      phases = 0;
      for (int p = 0; p < SlotPeriod; p++) phases += seen_phase[k][p];
      if (kind_count[k] > 0)
        $display("LATENCY: %s, %0d packets at %0d of %0d phases: %0d to %0d cycles, %0d above %0d",
                 kind_name(k), kind_count[k], phases, SlotPeriod, kind_best[k], kind_worst[k],
                 kind_misses[k], Bound);
      if (((k > 0 && flows >= SlotPeriod) || (k == 0 && multicast && packets >= SlotPeriod))
          && phases != SlotPeriod) begin
        $display("ERROR: %s seen at %0d of %0d slot phases", kind_name(k), phases, SlotPeriod);
        errors++;
      end
    end
    for (int z = 0; z < 3; z++) begin
      if (size_count[z] > 0)
        $display("LATENCY: %s, %0d packets: %0d to %0d cycles, %0d above %0d", size_name(z),
                 size_count[z], size_best[z], size_worst[z], size_misses[z], Bound);
    end
    if (multicast)
      $display("LATENCY: %0d copies of %0d multicast packets sent, %0d group table reads checked",
               copy_total, count, reads_checked);
    if (count > 0)
      $display("LATENCY: start of packet to first cell on a link, %0d packets: %0d to %0d cycles, mean %0.1f, %0d above %0d",
               count, best, worst, real'(total) / count, misses, Bound);
    if (errors == 0 && misses == 0) begin
      $display("TEST PASSED");
      $finish;
    end else if (errors == 0) begin
      $display("%0d target misses", misses);
      $display("TEST FAILED: target misses only");
      $fatal(1, "TEST FAILED: target misses only");
    end else begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
