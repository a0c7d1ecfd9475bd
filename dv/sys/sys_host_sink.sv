module sys_host_sink
  import chb_pkg::*;
  import sys_pkg::*;
#(
  parameter int unsigned Adapter = 0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic valid_i,
  output logic ready_o,
  input logic [HostBits-1:0] data_i,
  input host_tx_seg_t [HostSegs-1:0] seg_i,
  output logic [NumPorts-1:0] pause_o
);

  bit held;
  logic [HostBits-1:0] held_data;
  host_tx_seg_t [HostSegs-1:0] held_seg;
  bit open, data_ok;
  sys_pkt pkt;
  host_tx_meta_t meta;
  int got;
  longint pause_since[NumPorts];
  int pause_left[NumPorts];

  function automatic void open_packet(host_tx_meta_t m, logic [127:0] lane);
    meta = m;
    pkt = env.deliver_start(Adapter, lane[31:0]);
    got = 0;
    data_ok = 1'b1;
    open = 1'b1;
  endfunction

  function automatic void take_beat();
    host_tx_seg_t sg;
    logic [127:0] lane, want;
    int n;
    bit last;
    for (int s = 0; s < HostSegs; s++) begin
      sg = seg_i[s];
      if (sg.sop && sg.eop && sg.eop_lane >= sg.sop_lane) begin
        if (env.lane_order_breaks[Adapter] == 0)
          env.fail($sformatf("adapter %0d host transmit segment %0d has its start at lane %0d before its end at lane %0d",
                             Adapter, s, sg.sop_lane, sg.eop_lane));
        env.lane_order_breaks[Adapter]++;
      end
      for (int l = 0; l < SegLanes; l++) begin
        lane = data_i[128*(s*SegLanes+l)+:128];
        last = sg.eop && sg.eop_lane == l;
        if (sg.sop && sg.sop_lane == l) begin
          if (open) begin
            env.fail($sformatf("adapter %0d host transmit starts a packet while %s is open",
                               Adapter, pkt == null ? "a packet" : pkt.name()));
          end
          open_packet(sg.meta, lane);
        end else if (!open) begin
          if (last) env.fail($sformatf("adapter %0d host transmit ends no packet", Adapter));
          continue;
        end
        n = last ? int'(sg.eop_bytes) + 1 : LaneBytes;
        if (pkt != null && data_ok) begin
          want = lane_bytes(pkt.id, got, n);
          for (int k = 0; k < n; k++) if (lane[8*k+:8] != want[8*k+:8]) data_ok = 1'b0;
        end
        got += n;
        env.out_bytes(Adapter, n);
        if (got > MaxPktBytes + LaneBytes) begin
          env.fail($sformatf("adapter %0d host transmit packet runs past %0d bytes", Adapter, got));
          open = 1'b0;
        end
        if (last) begin
          if (pkt != null) env.deliver_end(Adapter, pkt, meta, got, data_ok);
          open = 1'b0;
        end
      end
    end
  endfunction

  function automatic void check_pause();
    int port;
    longint delta;
    for (int s = 0; s < HostSegs; s++) begin
      if (!seg_i[s].sop) continue;
      port = seg_i[s].meta.port;
      if (!pause_o[port]) continue;
      delta = env.now - 1 - pause_since[port];
      if (delta > env.pause_worst) env.pause_worst = delta;
      if (delta > PauseBound)
        env.fail($sformatf("adapter %0d port %0d started a packet %0d cycles into its pause",
                           Adapter, port, delta));
    end
  endfunction

  initial begin
    ready_o = 1'b0;
    pause_o = '0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (valid_i === 1'b1) env.fail($sformatf("adapter %0d host transmit valid in reset", Adapter));
      open = 1'b0;
      held = 1'b0;
    end else begin
      if ($isunknown(valid_i)) env.fail($sformatf("adapter %0d host transmit valid unknown", Adapter));
      if (held && (!valid_i || data_i !== held_data || seg_i !== held_seg))
        env.fail($sformatf("adapter %0d host transmit beat changed while ready was low", Adapter));
      if (valid_i) begin
        if ($isunknown(seg_i)) env.fail($sformatf("adapter %0d host transmit sideband unknown", Adapter));
        if (!held) check_pause();
        if (ready_o) take_beat();
        held = !ready_o;
        held_data = data_i;
        held_seg = seg_i;
      end else begin
        held = 1'b0;
      end
    end

    // READY AND PAUSE
    ready_o <= !env.ready_held[Adapter] && ($urandom % 1000) < env.ready_permille;
    for (int p = 0; p < NumPorts; p++) begin
      if (env.held_port[Adapter][p]) begin
        if (!pause_o[p]) pause_since[p] = env.now;
        pause_o[p] <= 1'b1;
      end else if (pause_left[p] > 0) begin
        pause_left[p]--;
        if (pause_left[p] == 0) pause_o[p] <= 1'b0;
      end else if (pause_o[p]) begin
        pause_o[p] <= 1'b0;
      end else if (env.pause_ppm > 0 && ($urandom % 1000000) < env.pause_ppm) begin
        pause_left[p] = env.pause_min + $urandom % (env.pause_max - env.pause_min + 1);
        pause_since[p] = env.now;
        env.pause_rises++;
        pause_o[p] <= 1'b1;
      end
    end
  end

endmodule
