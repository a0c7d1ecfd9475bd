module sys_plane
  import chb_pkg::*;
  import sys_pkg::*;
#(
  parameter int unsigned Plane = 0
) (
  input logic clk_i,
  input logic [SysAdapters-1:0] rst_ni,
  input logic [SysAdapters-1:0] tx_valid_i,
  input logic [SysAdapters-1:0] tx_start_i,
  input logic [SysAdapters-1:0][BeatBits-1:0] tx_data_i,
  output logic [SysAdapters-1:0] tx_ready_o,
  output logic [SysAdapters-1:0] rx_valid_o,
  output logic [SysAdapters-1:0] rx_start_o,
  output logic [SysAdapters-1:0][BeatBits-1:0] rx_data_o,
  output logic [SysAdapters-1:0] link_up_o,
  output logic [SysAdapters-1:0][NumClasses-1:0] xoff_o
);

  typedef struct packed {
    cell_t frame;
    longint ready;
    logic data;
    logic [ClassIdW-1:0] cls;
    logic [2:0] fault;
  } entry_t;

  entry_t queue[SysAdapters][$];  // output queue per adapter
  entry_t late_q[SysAdapters][$];  // late duplicates, joining the output queue when due
  cell_t local_q[SysAdapters][$];  // keepalive and fabric cells
  cell_t in_cell[SysAdapters];
  int in_beat[SysAdapters];
  longint in_start[SysAdapters];
  bit start_seen[SysAdapters];
  cell_t out_cell[SysAdapters];
  int out_beat[SysAdapters];
  int depth[SysAdapters][NumClasses];
  int matured[SysAdapters];
  bit congested[SysAdapters][NumClasses];
  longint xoff_since[NumClasses];
  longint ka_next[SysAdapters];
  longint fabric_next[SysAdapters];
  bit was_pulled;
  entry_t out_entry[SysAdapters];  // queued cell on the receive link
  bit out_queued[SysAdapters];
  bit out_cut[SysAdapters];  // a cell was cut short on the receive link by the pull
  bit await_start[SysAdapters];  // transmit beats are discarded until a start after a pull
  bit out_flood[SysAdapters];
  bit out_burst[SysAdapters];
  bit out_burst_bad[SysAdapters];
  int out_malformed[SysAdapters];
  longint out_started[SysAdapters];
  longint burst_slots[SysAdapters];  // slots since the burst began

  // CELL BUILDING
  function automatic cell_t local_cell(cell_type_e ctype, int dest);
    cell_hdr_t h;
    logic [PayloadBits-1:0] payload;
    h = '0;
    h.ctype = ctype;
    h.dest = 8'(dest);
    h.plane = 3'(Plane);
    h.first_offset = OffsetNone;
    payload = '0;
    if (ctype == CellFabric) begin
      for (int a = 0; a < SysAdapters; a++) payload[a] = rst_ni[a] && !env.pulled[Plane] && !env.link_down[Plane][a];
    end
    return make_cell(h, payload);
  endfunction

  function automatic void enqueue(int dest, cell_t frame, bit data, int cls, int fault = FaultNone);
    entry_t e;
    e.frame = frame;
    e.ready = env.now + env.plane_delay[Plane];
    e.data = data;
    e.cls = 3'(cls);
    e.fault = 3'(fault);
    queue[dest].push_back(e);
  endfunction

  // Cells still in the plane delay are in flight, not queued, so they do not count
  // toward xoff.
  function automatic void mature(int d);
    while (matured[d] < queue[d].size() && queue[d][matured[d]].ready <= env.now) begin
      if (queue[d][matured[d]].data) depth[d][queue[d][matured[d]].cls]++;
      matured[d]++;
    end
  endfunction

  // FAULTS AND SWITCHING
  // Each flipped bit index is drawn into a variable first. A compound assignment with
  // $urandom in its index can draw twice and leave the cell unchanged.
  function automatic void switch_cell(int a, cell_t frame, longint t_start);
    cell_hdr_t h;
    int r, d, other, flip, kind;
    bit lost;
    h = frame[127:0];
    if (!env.check_tx_cell(a, Plane, frame)) return;
    d = h.dest;
    r = int'($urandom % 1000000000);

    // a pair cut off by the test
    if ((h.ctype == CellData || h.ctype == CellControl) && d < SysAdapters && env.cut[a][d]) begin
      if (h.ctype == CellData) env.tx_data_cell(a, Plane, frame, t_start, 1'b1);
      env.injected("cut");
      return;
    end
    if (h.ctype == CellControl) begin
      if (!env.ctrl_fault_plane[Plane]) r = 1000000000;
      if (r < env.ctrl_drop_ppb) begin
        env.injected("control_drop");
        return;
      end
      if (r < env.ctrl_drop_ppb + env.ctrl_bad_ppb) begin
        env.injected("control_payload");
        flip = 128 + int'($urandom % (CellBits - 128));
        frame[flip] = !frame[flip];
        env.cell_pay_bad[d]++;
        enqueue(d, frame, 1'b0, 0, FaultControl);
        return;
      end
      enqueue(d, frame, 1'b0, 0);
      return;
    end
    if (h.ctype != CellData) return;

    // targeted faults of one flow, each taken once across the planes
    if (h.src == env.target_src && h.dest == env.target_dst && h.cls == env.target_cls) begin
      int hit[$];
      if (int'(h.seq) >= env.drop_arm_seq) env.drop_armed = 1'b1;
      hit = env.drop_seqs.find_first_index(x) with (x == int'(h.seq));
      if (env.drop_armed && hit.size() > 0) begin
        env.drop_seqs.delete(hit[0]);
        env.tx_data_cell(a, Plane, frame, t_start, 1'b1);
        env.injected("targeted_drop");
        return;
      end
      if (h.seq == env.late_dup_seq) begin
        entry_t late;
        env.late_dup_seq = -1;
        late.frame = frame;
        late.ready = env.now + env.plane_delay[Plane] + env.late_dup_extra;
        late.data = 1'b1;
        late.cls = h.cls;
        late_q[d].push_back(late);
        env.cell_dup[d]++;
        env.injected("late_duplicate");
      end
    end

    lost = r < env.hdr_ppb + env.pay_ppb + env.drop_ppb;
    if (r >= env.hdr_ppb + env.pay_ppb + env.drop_ppb + env.dup_ppb &&
        r < env.hdr_ppb + env.pay_ppb + env.drop_ppb + env.dup_ppb + env.mis_ppb)
      lost = 1'b1;
    env.tx_data_cell(a, Plane, frame, t_start, lost);
    kind = FaultNone;
    if (r < env.hdr_ppb) begin
      kind = FaultHeader;
      flip = int'($urandom % 128);
      frame[flip] = !frame[flip];
      env.cell_hdr_bad[d]++;
      env.injected("header");
    end else if (r < env.hdr_ppb + env.pay_ppb) begin
      kind = FaultPayload;
      flip = 128 + int'($urandom % (CellBits - 128));
      frame[flip] = !frame[flip];
      env.cell_pay_bad[d]++;
      env.injected("payload");
    end else if (r < env.hdr_ppb + env.pay_ppb + env.drop_ppb) begin
      env.injected("drop");
      return;
    end else if (r < env.hdr_ppb + env.pay_ppb + env.drop_ppb + env.dup_ppb) begin
      enqueue(d, frame, 1'b1, h.cls, FaultDuplicate);
      env.cell_dup[d]++;
      env.injected("duplicate");
    end else if (r < env.hdr_ppb + env.pay_ppb + env.drop_ppb + env.dup_ppb + env.mis_ppb) begin
      other = (d + 1 + int'($urandom % (SysAdapters - 1))) % SysAdapters;
      env.cell_misrouted[other]++;
      env.injected("misroute");
      d = other;
      kind = FaultMisroute;
    end
    enqueue(d, frame, 1'b1, h.cls, kind);
  endfunction

  // INGRESS
  function automatic void ingress(int a);
    cell_hdr_t h;
    longint delta;
    // Ready still shows high in the cycle of a pull, so a cell starting then is lost.
    if (rst_ni[a] && env.pulled[Plane] && tx_ready_o[a] && tx_valid_i[a] && tx_start_i[a]) begin
      h = tx_data_i[a];
      if (h.ctype == CellData) env.partial_in++;
    end
    if (!rst_ni[a] || env.pulled[Plane]) begin
      in_beat[a] = 0;
      start_seen[a] = 1'b0;
      return;
    end
    if ($isunknown(tx_valid_i[a]) || (tx_valid_i[a] && $isunknown(tx_start_i[a]))) begin
      env.fail($sformatf("adapter %0d link %0d valid or start unknown", a, Plane));
      return;
    end
    if (!tx_valid_i[a]) return;

    // xoff bound, checked when a start beat is first shown
    if (tx_start_i[a] && !start_seen[a]) begin
      h = tx_data_i[a];
      if (h.ctype == CellData && xoff_o[a][h.cls] && xoff_since[h.cls] >= 0) begin
        delta = env.now - 1 - xoff_since[h.cls];
        if (delta > env.xoff_worst) env.xoff_worst = delta;
        if (delta > XoffBound)
          env.fail($sformatf("adapter %0d link %0d started class %0d data %0d cycles into xoff", a,
                             Plane, h.cls, delta));
      end
    end
    start_seen[a] = tx_start_i[a] && !tx_ready_o[a];
    if (!tx_ready_o[a]) return;
    if (await_start[a] && !tx_start_i[a]) return;
    await_start[a] = 1'b0;

    if (tx_start_i[a]) begin
      if (in_beat[a] != 0)
        env.fail($sformatf("adapter %0d link %0d started a cell after %0d beats", a, Plane, in_beat[a]));
      in_beat[a] = 0;
      in_start[a] = env.now;
    end else if (in_beat[a] == 0) begin
      env.fail($sformatf("adapter %0d link %0d sent a beat outside a cell", a, Plane));
      return;
    end
    in_cell[a][BeatBits*in_beat[a]+:BeatBits] = tx_data_i[a];
    in_beat[a]++;
    if (in_beat[a] == CellBeats) begin
      in_beat[a] = 0;
      env.sent_cell(a, in_cell[a]);
      switch_cell(a, in_cell[a], in_start[a]);
    end
  endfunction

  // EGRESS
  function automatic void egress(int d);
    entry_t e;
    if (env.pulled[Plane]) begin
      rx_valid_o[d] <= 1'b0;
      rx_start_o[d] <= 1'b0;
      return;
    end
    while (env.forge_q[Plane][d].size() > 0) local_q[d].push_back(env.forge_q[Plane][d].pop_front());
    if (env.now >= ka_next[d]) begin
      if (local_q[d].size() < 4) local_q[d].push_back(local_cell(CellKeepalive, d));
      ka_next[d] = env.now + env.ka_interval;
    end
    if (env.now >= fabric_next[d]) begin
      if (local_q[d].size() < 4) local_q[d].push_back(local_cell(CellFabric, d));
      fabric_next[d] = env.now + env.fabric_interval;
    end
    while (late_q[d].size() > 0 && late_q[d][0].ready <= env.now) begin
      entry_t late;
      late = late_q[d].pop_front();
      late.ready = env.now;
      queue[d].push_back(late);
    end
    mature(d);

    // Control cells held back leave the queue without taking a slot, so the planes stay
    // in step.
    while (matured[d] > 0 && !queue[d][0].data && env.hold_grant(d, queue[d][0].frame)) begin
      e = queue[d].pop_front();
      env.held_q[Plane][d].push_back(e.frame);
      matured[d]--;
    end

    // A link held down sends nothing after the cell in progress, and its cells wait.
    // Burst cells go ahead of every other cell, so that all planes, which run in step,
    // deliver them in the same cycles.
    if (!env.bursting(d)) burst_slots[d] = 0;
    if (out_beat[d] >= CellBeats && !env.link_down[Plane][d]) begin
      out_flood[d] = 1'b0;
      out_burst[d] = 1'b0;
      if (env.bursting(d) && burst_slots[d]++ % env.burst_every == 0) begin
        out_cell[d] = env.burst_cell(Plane, d, out_malformed[d]);
        out_burst_bad[d] = env.burst_bad_plane[Plane] && env.burst_made[Plane] % 16 == 7;
        env.burst_made[Plane]++;
        if (out_burst_bad[d]) begin
          int flip;
          flip = 128 + int'($urandom % (CellBits - 128));
          out_cell[d][flip] = !out_cell[d][flip];
          env.cell_pay_bad[d]++;
          env.injected("burst_payload");
        end
        out_beat[d] = 0;
        out_queued[d] = 1'b0;
        out_burst[d] = 1'b1;
        out_started[d] = env.now;
      end else if (local_q[d].size() > 0) begin
        out_cell[d] = local_q[d].pop_front();
        out_beat[d] = 0;
        out_queued[d] = 1'b0;
      end else if (matured[d] > 0) begin
        e = queue[d].pop_front();
        matured[d]--;
        if (e.data) depth[d][e.cls]--;
        out_cell[d] = e.frame;
        out_beat[d] = 0;
        out_entry[d] = e;
        out_queued[d] = 1'b1;
      end else if (env.flooding(d)) begin
        out_cell[d] = env.flood_cell(Plane, d);
        out_beat[d] = 0;
        out_queued[d] = 1'b0;
        out_flood[d] = 1'b1;
      end else if (env.idle_cells) begin
        out_cell[d] = local_cell(CellIdle, d);
        out_beat[d] = 0;
        out_queued[d] = 1'b0;
      end
    end
    if (out_beat[d] < CellBeats && ($urandom % 1000) >= env.bubble_permille[Plane]) begin
      rx_valid_o[d] <= 1'b1;
      rx_start_o[d] <= (out_beat[d] == 0);
      rx_data_o[d] <= out_cell[d][BeatBits*out_beat[d]+:BeatBits];
      out_beat[d]++;
      if (out_beat[d] == CellBeats) begin
        if (out_burst[d]) env.burst_delivered(Plane, out_started[d], out_burst_bad[d], out_malformed[d]);
        else env.rx_cell(d, Plane, out_cell[d]);
        if (out_queued[d]) env.real_cell(d, out_cell[d]);
        if (out_flood[d]) env.flood_sent[d]++;
        else if (env.in_flood_drain(d, out_cell[d])) env.ctrl_during[d]++;
      end
    end else begin
      rx_valid_o[d] <= 1'b0;
      rx_start_o[d] <= 1'b0;
      rx_data_o[d] <= {$urandom, $urandom, $urandom, $urandom};
    end
  endfunction

  // XOFF FROM OUTPUT QUEUE DEPTH
  function automatic void update_xoff();
    bit any;
    for (int c = 0; c < NumClasses; c++) begin
      any = env.xoff_forced[Plane][c];
      for (int d = 0; d < SysAdapters; d++) begin
        if (!congested[d][c] && depth[d][c] >= env.xoff_on) congested[d][c] = 1'b1;
        else if (congested[d][c] && depth[d][c] <= env.xoff_off) congested[d][c] = 1'b0;
        any |= congested[d][c];
      end
      if (!any) begin
        xoff_since[c] = -1;
      end else if (xoff_since[c] < 0) begin
        xoff_since[c] = env.now;
        env.xoff_rises++;
      end
      for (int a = 0; a < SysAdapters; a++) xoff_o[a][c] <= any;
    end
  endfunction

  // A pulled plane loses every cell inside it and drops its links.
  function automatic void pull();
    cell_hdr_t h;
    for (int d = 0; d < SysAdapters; d++) begin
      for (int i = 0; i < queue[d].size(); i++)
        if (queue[d][i].data || queue[d][i].fault != FaultNone) env.pulled_cell(d, queue[d][i].fault);
      out_cut[d] = out_beat[d] > 0 && out_beat[d] < CellBeats;
      if (out_cut[d] && out_queued[d] && (out_entry[d].data || out_entry[d].fault != FaultNone))
        env.pulled_cell(d, out_entry[d].fault);
      h = in_cell[d][127:0];
      if (in_beat[d] > 0 && h.ctype == CellData) env.partial_in++;
      await_start[d] = 1'b1;
      queue[d].delete();
      late_q[d].delete();
      local_q[d].delete();
      out_beat[d] = CellBeats;
      in_beat[d] = 0;
      matured[d] = 0;
      for (int c = 0; c < NumClasses; c++) depth[d][c] = 0;
    end
  endfunction

  initial begin
    tx_ready_o = '0;
    rx_valid_o = '0;
    rx_start_o = '0;
    rx_data_o = '0;
    link_up_o = '0;
    xoff_o = '0;
    for (int d = 0; d < SysAdapters; d++) begin
      out_beat[d] = CellBeats;
      ka_next[d] = 0;
      fabric_next[d] = 0;
    end
    foreach (xoff_since[c]) xoff_since[c] = -1;
  end

  always @(posedge clk_i) begin
    if (env.pulled[Plane] && !was_pulled) pull();
    if (!env.pulled[Plane] && was_pulled) begin
      for (int d = 0; d < SysAdapters; d++) if (out_cut[d]) env.expect_more(d, "framing", 1);
    end
    was_pulled = env.pulled[Plane];
    for (int a = 0; a < SysAdapters; a++) ingress(a);
    for (int d = 0; d < SysAdapters; d++) egress(d);
    update_xoff();
    for (int a = 0; a < SysAdapters; a++) begin
      link_up_o[a] <= !env.pulled[Plane] && !env.link_down[Plane][a];
      tx_ready_o[a] <= !env.pulled[Plane] && !env.tx_hold[Plane][a] && ($urandom % 1000) >= env.tx_stall_permille;
    end
  end

endmodule
