// APB4 register block: configuration, status, counters and interrupts.
module chb_regs
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB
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
  output logic irq_o,

  // CONFIGURATION AND COMMANDS
  output cfg_t cfg_o,
  output logic sw_flush_valid_o,
  output logic [VoqW-1:0] sw_flush_voq_o,
  output logic mcg_req_valid_o,
  output mcg_req_t mcg_req_o,
  input logic mcg_rsp_valid_i,
  input logic [31:0] mcg_rsp_rdata_i,

  // STATUS
  input logic init_done_i,
  input logic pairs_synced_i,
  input logic [NumPlanes-1:0] spray_mask_i,
  input logic [NumPlanes-1:0] rx_live_i,
  input logic [NumPlanes-1:0] link_up_i,

  // EVENTS
  input seg_ev_t seg_ev_i,
  input voq_ev_t voq_ev_i,
  input link_ev_t [NumPlanes-1:0] link_ev_i,
  input ctrl_ev_t ctrl_ev_i,
  input rsq_ev_t rsq_ev_i,
  input reasm_ev_t reasm_ev_i,
  input ph_ev_t ph_ev_i
);
  `include "chb_assert.svh"

  // ADDRESS MAP
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrStatus = 16'h0004;
  localparam logic [15:0] AddrIrqStatus = 16'h0008;
  localparam logic [15:0] AddrIrqEnable = 16'h000C;
  localparam logic [15:0] AddrFlush = 16'h0010;
  localparam logic [15:0] AddrMcgAddr = 16'h0020;
  localparam logic [15:0] AddrMcgData = 16'h0024;
  localparam logic [15:0] AddrMcgCmd = 16'h0028;
  localparam logic [15:0] AddrMcgRdata = 16'h002C;
  localparam logic [15:0] AddrGlb = 16'h0100;
  localparam logic [15:0] AddrSeg = 16'h0104;
  localparam logic [15:0] AddrVoqShared = 16'h0108;
  localparam logic [15:0] AddrVoqLimit = 16'h010C;
  localparam logic [15:0] AddrSpray = 16'h0110;
  localparam logic [15:0] AddrLink = 16'h0114;
  localparam logic [15:0] AddrCtrl = 16'h0118;
  localparam logic [15:0] AddrCtrlRefresh = 16'h011C;
  localparam logic [15:0] AddrEcs = 16'h0120;
  localparam logic [15:0] AddrEcsSync = 16'h0124;
  localparam logic [15:0] AddrRsq = 16'h0128;
  localparam logic [15:0] AddrEgr = 16'h012C;
  localparam logic [15:0] AddrPh = 16'h0130;
  localparam logic [15:0] AddrPhWindow = 16'h0134;
  localparam logic [15:0] AddrPhKeepalive = 16'h0138;
  localparam logic [15:0] AddrPhClean = 16'h013C;
  localparam logic [15:0] AddrPhFlap = 16'h0140;
  localparam logic [15:0] AddrPhAge = 16'h0144;
  localparam logic [15:0] AddrPhUnreach = 16'h0148;
  localparam logic [15:0] AddrResync = 16'h014C;
  localparam logic [15:0] AddrSilent = 16'h0150;
  localparam logic [15:0] AddrVoqReserve = 16'h0180;  // one word per class
  localparam logic [15:0] AddrEcsWeight = 16'h01A0;  // one word per class
  localparam logic [15:0] AddrEgrWeight = 16'h01C0;  // one word per class
  localparam logic [15:0] AddrEcsRate = 16'h0200;  // one word per port
  localparam logic [15:0] AddrEgrRate = 16'h0240;  // one word per port
  localparam logic [15:0] AddrEcsLowWater = 16'h0280;
  localparam logic [15:0] AddrCounters = 16'h1000;
  localparam logic [31:0] IdValue = 32'h4348_4201;

  // COUNTER SLOTS (word index from AddrCounters)
  localparam int unsigned SlotSeg = 0;  // 9 counters
  localparam int unsigned SlotTailDrop = 16;  // one per class
  localparam int unsigned SlotFlushCells = 24;
  localparam int unsigned SlotCtrl = 32;  // 14 counters
  localparam int unsigned SlotRsq = 48;  // 7 counters
  localparam int unsigned SlotReasm = 64;  // 4 counters
  localparam int unsigned SlotPlaneDown = 80;  // one per plane
  localparam int unsigned SlotPlaneUp = 88;  // one per plane
  localparam int unsigned SlotLink = 128;  // 16 words per link, 9 used
  localparam int unsigned SlotPhCause = 256;  // 8 words per cause, one per plane
  localparam int unsigned SlotUnreachFlush = SlotPhCause + 24;
  localparam int unsigned NumSlots = 1 << $clog2(SlotUnreachFlush + 1);  // power of two
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned LinkCauses = 9;

  // INTERRUPT GROUPS
  localparam int unsigned IrqHost = 0;
  localparam int unsigned IrqVoq = 1;
  localparam int unsigned IrqLink = 2;
  localparam int unsigned IrqCtrl = 3;
  localparam int unsigned IrqRsq = 4;
  localparam int unsigned IrqReasm = 5;
  localparam int unsigned IrqPlane = 6;
  localparam int unsigned NumIrqs = 7;

  cfg_t cfg_q;
  cfg_t cfg_reset;
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [NumIrqs-1:0] irq_set;
  logic [McGroupW-1:0] mcg_group_q;
  logic [2:0] mcg_word_q;
  logic [31:0] mcg_wdata_q;
  logic [31:0] mcg_rdata_q;
  logic mcg_busy_q;
  logic sw_flush_valid_q;
  logic [VoqW-1:0] sw_flush_voq_q;
  logic [NumSlots-1:0][15:0] increment;
  logic [NumSlots-1:0] slot_used;
  logic [NumSlots-1:0][31:0] counter_q;
  logic access;
  logic write;
  logic read;
  logic [31:0] wmask;
  logic [31:0] rdata;
  logic [31:0] rdata_q;
  logic mapped_q;
  logic read_only_q;
  logic [31:0] written;  // register value after a write with the strobes applied
  logic mapped;
  logic read_only;
  logic counter_hit;
  logic [SlotW-1:0] counter_slot;

  // RESET VALUES
  always_comb begin
    cfg_reset = '0;
    cfg_reset.glb.enable = 1'b1;
    cfg_reset.glb.adapter_count = 9'd256;
    cfg_reset.seg.pack_hold = 12'd64;
    cfg_reset.seg.pack_idle = 12'd256;
    for (int c = 0; c < NumClasses; c++) begin
      cfg_reset.voq.class_reserve[c] = (IcellW + 1)'(IngressCells / 32);
      cfg_reset.ecs.class_weight[c] = 8'd1;
      cfg_reset.egr.class_weight[c] = 8'd1;
    end
    cfg_reset.voq.shared_limit = (IcellW + 1)'(IngressCells * 3 / 4);
    cfg_reset.voq.voq_limit = (IcellW + 1)'(IngressCells / 4);
    cfg_reset.spray.threshold_shift = 4'd2;
    cfg_reset.link.keepalive_interval = 16'd1024;
    cfg_reset.link.ctrl_share = 5'd16;
    cfg_reset.ctrl.hold = 8'd8;
    cfg_reset.ctrl.refresh = 16'd4096;
    cfg_reset.ctrl.report_gap = 8'd3;
    cfg_reset.ctrl.grant_cap = 8'd160;
    cfg_reset.ctrl.spacing = 8'd22;
    cfg_reset.ctrl.resync_quiet = 16'd4600;
    cfg_reset.ecs.class_strict = NumClasses'(1);
    for (int p = 0; p < NumPorts; p++) begin
      cfg_reset.ecs.port_rate[p] = 14'd5565;
      cfg_reset.egr.port_rate[p] = 14'd5565;
    end
    cfg_reset.ecs.source_cap = 8'd160;
    cfg_reset.ecs.sync_interval = 16'd8192;
    cfg_reset.ecs.low_water = 16'(LowWaterGranules);
    cfg_reset.rsq.gap_timeout = 16'd2300;
    cfg_reset.egr.class_strict = NumClasses'(1);
    cfg_reset.ph.plane_enable = '1;
    cfg_reset.ph.err_window = 16'd4096;
    cfg_reset.ph.err_threshold = 8'd16;
    cfg_reset.ph.keepalive_timeout = 16'd4096;
    cfg_reset.ph.clean_interval = 20'd65536;
    cfg_reset.ph.flap_hold = 20'd262144;
    cfg_reset.ph.reach_age = 20'd65536;
    cfg_reset.ph.unreach_flush_time = 16'd16384;
  end

  // APB DECODE
  assign access = psel_i && penable_i;
  assign write = access && pwrite_i;
  assign read = access && !pwrite_i;
  assign pready_o = 1'b1;

  always_comb begin
    for (int b = 0; b < 4; b++) wmask[8*b+:8] = {8{pstrb_i[b]}};
  end

  assign counter_hit = (paddr_i >= AddrCounters) &&
      (32'(paddr_i - AddrCounters) < 32'(4 * NumSlots)) && (paddr_i[1:0] == 2'b00);
  assign counter_slot = SlotW'((paddr_i - AddrCounters) >> 2);

  // Byte lanes not strobed keep the register's current value.
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  assign written = merge(rdata, pwdata_i, wmask);

  // CONFIGURATION WRITES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= cfg_reset;
    end else if (write) begin
      // Bits above each register's fields are reserved and dropped.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [31:0] word;
      /* verilator lint_on UNUSEDSIGNAL */
      word = written;
      unique case (paddr_i)
        AddrGlb: begin
          cfg_q.glb.enable <= word[0];
          cfg_q.glb.adapter_count <= word[24:16];
        end
        AddrSeg: begin
          cfg_q.seg.pack_hold <= word[11:0];
          cfg_q.seg.pack_idle <= word[27:16];
        end
        AddrVoqShared: cfg_q.voq.shared_limit <= word[IcellW:0];
        AddrVoqLimit: cfg_q.voq.voq_limit <= word[IcellW:0];
        AddrSpray: cfg_q.spray.threshold_shift <= word[3:0];
        AddrLink: begin
          cfg_q.link.keepalive_interval <= word[15:0];
          cfg_q.link.ctrl_share <= word[20:16];
        end
        AddrCtrl: begin
          cfg_q.ctrl.hold <= word[7:0];
          cfg_q.ctrl.report_gap <= word[15:8];
          cfg_q.ctrl.grant_cap <= word[23:16];
          cfg_q.ctrl.spacing <= word[31:24];
        end
        AddrCtrlRefresh: cfg_q.ctrl.refresh <= word[15:0];
        AddrEcs: begin
          cfg_q.ecs.class_strict <= word[NumClasses-1:0];
          cfg_q.ecs.source_cap <= word[15:8];
        end
        AddrEcsSync: cfg_q.ecs.sync_interval <= word[15:0];
        AddrRsq: cfg_q.rsq.gap_timeout <= word[15:0];
        AddrEgr: cfg_q.egr.class_strict <= word[NumClasses-1:0];
        AddrPh: begin
          cfg_q.ph.plane_enable <= word[NumPlanes-1:0];
          cfg_q.ph.err_threshold <= word[15:8];
        end
        AddrPhWindow: cfg_q.ph.err_window <= word[15:0];
        AddrPhKeepalive: cfg_q.ph.keepalive_timeout <= word[15:0];
        AddrPhClean: cfg_q.ph.clean_interval <= word[19:0];
        AddrPhFlap: cfg_q.ph.flap_hold <= word[19:0];
        AddrPhAge: cfg_q.ph.reach_age <= word[19:0];
        AddrPhUnreach: cfg_q.ph.unreach_flush_time <= word[15:0];
        AddrEcsLowWater: cfg_q.ecs.low_water <= word[15:0];
        AddrResync: cfg_q.ctrl.resync_quiet <= word[15:0];
        AddrSilent: cfg_q.ctrl.silent_time <= word[19:0];
        default: begin
          for (int c = 0; c < NumClasses; c++) begin
            if (paddr_i == AddrVoqReserve + 16'(4 * c)) begin
              cfg_q.voq.class_reserve[c] <= word[IcellW:0];
            end
            if (paddr_i == AddrEcsWeight + 16'(4 * c)) cfg_q.ecs.class_weight[c] <= word[7:0];
            if (paddr_i == AddrEgrWeight + 16'(4 * c)) cfg_q.egr.class_weight[c] <= word[7:0];
          end
          for (int p = 0; p < NumPorts; p++) begin
            if (paddr_i == AddrEcsRate + 16'(4 * p)) cfg_q.ecs.port_rate[p] <= word[13:0];
            if (paddr_i == AddrEgrRate + 16'(4 * p)) cfg_q.egr.port_rate[p] <= word[13:0];
          end
        end
      endcase
    end
  end

  assign cfg_o = cfg_q;

  // COMMANDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_flush_valid_q <= 1'b0;
      sw_flush_voq_q <= '0;
      mcg_group_q <= '0;
      mcg_word_q <= '0;
      mcg_wdata_q <= '0;
      mcg_rdata_q <= '0;
      mcg_busy_q <= 1'b0;
    end else begin
      sw_flush_valid_q <= write && (paddr_i == AddrFlush) && pstrb_i[3] && pwdata_i[31];
      if (write && (paddr_i == AddrFlush)) sw_flush_voq_q <= VoqW'(written);
      if (write && (paddr_i == AddrMcgAddr)) begin
        mcg_group_q <= McGroupW'(written[McGroupW+2:3]);
        mcg_word_q <= written[2:0];
      end
      if (write && (paddr_i == AddrMcgData)) mcg_wdata_q <= merge(mcg_wdata_q, pwdata_i, wmask);
      if (mcg_req_valid_o && !mcg_req_o.write) mcg_busy_q <= 1'b1;
      if (mcg_rsp_valid_i) begin
        mcg_busy_q <= 1'b0;
        mcg_rdata_q <= mcg_rsp_rdata_i;
      end
    end
  end

  assign sw_flush_valid_o = sw_flush_valid_q;
  assign sw_flush_voq_o = sw_flush_voq_q;

  // A command write starts one table access; bit 0 reads, bit 1 writes.
  assign mcg_req_valid_o = write && (paddr_i == AddrMcgCmd) && pstrb_i[0] &&
      (pwdata_i[1:0] != 2'b00) && !mcg_busy_q;
  always_comb begin
    mcg_req_o = '0;
    mcg_req_o.write = pwdata_i[1];
    mcg_req_o.group = mcg_group_q;
    mcg_req_o.word = mcg_word_q;
    mcg_req_o.wdata = mcg_wdata_q;
  end

  // COUNTER INCREMENTS
  always_comb begin
    increment = '0;
    slot_used = '0;
    increment[SlotSeg+0] = 16'(seg_ev_i.pkts);
    increment[SlotSeg+1] = 16'(seg_ev_i.runt);
    increment[SlotSeg+2] = 16'(seg_ev_i.bad_dest);
    increment[SlotSeg+3] = 16'(seg_ev_i.len_mismatch);
    increment[SlotSeg+4] = 16'(seg_ev_i.missing_eop);
    increment[SlotSeg+5] = 16'(seg_ev_i.host_err);
    increment[SlotSeg+6] = 16'(seg_ev_i.adm_drop);
    increment[SlotSeg+7] = 16'(seg_ev_i.flush_cut);
    increment[SlotSeg+8] = 16'(seg_ev_i.mc_empty);
    for (int i = 0; i < 9; i++) slot_used[SlotSeg+i] = 1'b1;
    for (int c = 0; c < NumClasses; c++) begin
      increment[SlotTailDrop+c] = 16'(voq_ev_i.tail_drop[c]);
      slot_used[SlotTailDrop+c] = 1'b1;
    end
    increment[SlotFlushCells] = voq_ev_i.flush_cells;
    slot_used[SlotFlushCells] = 1'b1;
    increment[SlotCtrl+0] = 16'(ctrl_ev_i.msg_malformed);
    increment[SlotCtrl+1] = 16'(ctrl_ev_i.grant_stale);
    increment[SlotCtrl+2] = 16'(ctrl_ev_i.grant_over_cap);
    increment[SlotCtrl+3] = 16'(ctrl_ev_i.report_stale);
    increment[SlotCtrl+4] = 16'(ctrl_ev_i.report_bad);
    increment[SlotCtrl+5] = 16'(ctrl_ev_i.release_bad);
    increment[SlotCtrl+6] = 16'(ctrl_ev_i.focus_grant);
    increment[SlotCtrl+7] = 16'(ctrl_ev_i.resync_served);
    increment[SlotCtrl+8] = 16'(ctrl_ev_i.resync_adopted);
    increment[SlotCtrl+9] = 16'(ctrl_ev_i.resync_ignored);
    increment[SlotCtrl+10] = 16'(ctrl_ev_i.silent_source);
    increment[SlotCtrl+11] = 16'(ctrl_ev_i.ctrl_overrun);
    increment[SlotCtrl+12] = 16'(ctrl_ev_i.grant_drop);
    increment[SlotCtrl+13] = 16'(ctrl_ev_i.far_resync);
    for (int i = 0; i < 14; i++) slot_used[SlotCtrl+i] = 1'b1;
    increment[SlotRsq+0] = 16'(rsq_ev_i.duplicate);
    increment[SlotRsq+1] = 16'(rsq_ev_i.late);
    increment[SlotRsq+2] = 16'(rsq_ev_i.out_of_window);
    increment[SlotRsq+3] = 16'(rsq_ev_i.ahead_drop);
    increment[SlotRsq+4] = 16'(rsq_ev_i.unsynced);
    increment[SlotRsq+5] = 16'(rsq_ev_i.stash_full);
    increment[SlotRsq+6] = 16'(rsq_ev_i.gap_skip);
    for (int i = 0; i < 7; i++) slot_used[SlotRsq+i] = 1'b1;
    increment[SlotReasm+0] = 16'(reasm_ev_i.no_buffer);
    increment[SlotReasm+1] = 16'(reasm_ev_i.no_handle);
    increment[SlotReasm+2] = 16'(reasm_ev_i.bad_discard);
    increment[SlotReasm+3] = 16'(reasm_ev_i.gap_discard);
    for (int i = 0; i < 4; i++) slot_used[SlotReasm+i] = 1'b1;
    for (int p = 0; p < NumPlanes; p++) begin
      increment[SlotPlaneDown+p] = 16'(ph_ev_i.plane_down[p]);
      increment[SlotPlaneUp+p] = 16'(ph_ev_i.plane_up[p]);
      slot_used[SlotPlaneDown+p] = 1'b1;
      slot_used[SlotPlaneUp+p] = 1'b1;
      increment[SlotLink+16*p+0] = 16'(link_ev_i[p].framing);
      increment[SlotLink+16*p+1] = 16'(link_ev_i[p].hdr_crc);
      increment[SlotLink+16*p+2] = 16'(link_ev_i[p].pay_crc);
      increment[SlotLink+16*p+3] = 16'(link_ev_i[p].bad_type);
      increment[SlotLink+16*p+4] = 16'(link_ev_i[p].not_self);
      increment[SlotLink+16*p+5] = 16'(link_ev_i[p].bad_src);
      increment[SlotLink+16*p+6] = 16'(link_ev_i[p].bad_plane);
      increment[SlotLink+16*p+7] = 16'(link_ev_i[p].rx_overrun);
      increment[SlotLink+16*p+8] = 16'(link_ev_i[p].tx_down_drop);
      for (int i = 0; i < LinkCauses; i++) slot_used[SlotLink+16*p+i] = 1'b1;
      increment[SlotPhCause+p] = 16'(ph_ev_i.down_errors[p]);
      increment[SlotPhCause+8+p] = 16'(ph_ev_i.down_keepalive[p]);
      increment[SlotPhCause+16+p] = 16'(ph_ev_i.down_link[p]);
      slot_used[SlotPhCause+p] = 1'b1;
      slot_used[SlotPhCause+8+p] = 1'b1;
      slot_used[SlotPhCause+16+p] = 1'b1;
    end
    increment[SlotUnreachFlush] = 16'(ph_ev_i.unreach_flush);
    slot_used[SlotUnreachFlush] = 1'b1;
  end

  // COUNTERS
  // A write clears a counter, and an event in the same cycle is counted after the clear.
  for (genvar s = 0; s < NumSlots; s++) begin : g_counter
    logic clear;
    logic [32:0] sum;

    assign clear = write && counter_hit && (counter_slot == SlotW'(s));
    assign sum = (clear ? 33'd0 : {1'b0, counter_q[s]}) + 33'(increment[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) counter_q[s] <= '0;
      else if (slot_used[s]) counter_q[s] <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
    end
  end

  // INTERRUPTS
  always_comb begin
    irq_set = '0;
    irq_set[IrqHost] = |{seg_ev_i.runt, seg_ev_i.bad_dest, seg_ev_i.len_mismatch,
                         seg_ev_i.missing_eop, seg_ev_i.host_err, seg_ev_i.mc_empty};
    irq_set[IrqVoq] = (|voq_ev_i.tail_drop) || (|voq_ev_i.flush_cells) || (|seg_ev_i.flush_cut);
    // Grants below the low-buffer watermark are counted but raise no interrupt.
    irq_set[IrqCtrl] = |{ctrl_ev_i.msg_malformed, ctrl_ev_i.grant_stale, ctrl_ev_i.grant_over_cap,
                         ctrl_ev_i.report_stale, ctrl_ev_i.report_bad, ctrl_ev_i.release_bad,
                         ctrl_ev_i.resync_served, ctrl_ev_i.resync_adopted,
                         ctrl_ev_i.resync_ignored, ctrl_ev_i.silent_source,
                         ctrl_ev_i.ctrl_overrun, ctrl_ev_i.grant_drop, ctrl_ev_i.far_resync};
    irq_set[IrqRsq] = |rsq_ev_i;
    irq_set[IrqReasm] = |reasm_ev_i;
    irq_set[IrqPlane] = |ph_ev_i;
    for (int p = 0; p < NumPlanes; p++) irq_set[IrqLink] |= |link_ev_i[p];
  end

  // Write-one-to-clear loses to a new event in the same cycle, so no event goes unseen.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~((write && paddr_i == AddrIrqStatus && pstrb_i[0]) ?
          pwdata_i[NumIrqs-1:0] : '0)) | irq_set;
      if (write && paddr_i == AddrIrqEnable && pstrb_i[0]) irq_enable_q <= pwdata_i[NumIrqs-1:0];
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // READ MUX
  always_comb begin
    rdata = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    unique case (paddr_i)
      AddrId: begin
        rdata = IdValue;
        read_only = 1'b1;
      end
      AddrStatus: begin
        rdata[0] = init_done_i;
        rdata[1] = pairs_synced_i;
        rdata[8+:NumPlanes] = spray_mask_i;
        rdata[16+:NumPlanes] = rx_live_i;
        rdata[24+:NumPlanes] = link_up_i;
        read_only = 1'b1;
      end
      AddrIrqStatus: rdata[NumIrqs-1:0] = irq_status_q;
      AddrIrqEnable: rdata[NumIrqs-1:0] = irq_enable_q;
      AddrFlush: rdata = 32'(sw_flush_voq_q);
      AddrMcgAddr: rdata = {17'd0, mcg_group_q, mcg_word_q};
      AddrMcgData: rdata = mcg_wdata_q;
      AddrMcgCmd: rdata[0] = mcg_busy_q;
      AddrMcgRdata: begin
        rdata = mcg_rdata_q;
        read_only = 1'b1;
      end
      AddrGlb: begin
        rdata[0] = cfg_q.glb.enable;
        rdata[24:16] = cfg_q.glb.adapter_count;
      end
      AddrSeg: begin
        rdata[11:0] = cfg_q.seg.pack_hold;
        rdata[27:16] = cfg_q.seg.pack_idle;
      end
      AddrVoqShared: rdata[IcellW:0] = cfg_q.voq.shared_limit;
      AddrVoqLimit: rdata[IcellW:0] = cfg_q.voq.voq_limit;
      AddrSpray: rdata[3:0] = cfg_q.spray.threshold_shift;
      AddrLink: begin
        rdata[15:0] = cfg_q.link.keepalive_interval;
        rdata[20:16] = cfg_q.link.ctrl_share;
      end
      AddrCtrl: begin
        rdata[7:0] = cfg_q.ctrl.hold;
        rdata[15:8] = cfg_q.ctrl.report_gap;
        rdata[23:16] = cfg_q.ctrl.grant_cap;
        rdata[31:24] = cfg_q.ctrl.spacing;
      end
      AddrCtrlRefresh: rdata[15:0] = cfg_q.ctrl.refresh;
      AddrEcs: begin
        rdata[NumClasses-1:0] = cfg_q.ecs.class_strict;
        rdata[15:8] = cfg_q.ecs.source_cap;
      end
      AddrEcsSync: rdata[15:0] = cfg_q.ecs.sync_interval;
      AddrRsq: rdata[15:0] = cfg_q.rsq.gap_timeout;
      AddrEgr: rdata[NumClasses-1:0] = cfg_q.egr.class_strict;
      AddrPh: begin
        rdata[NumPlanes-1:0] = cfg_q.ph.plane_enable;
        rdata[15:8] = cfg_q.ph.err_threshold;
      end
      AddrPhWindow: rdata[15:0] = cfg_q.ph.err_window;
      AddrPhKeepalive: rdata[15:0] = cfg_q.ph.keepalive_timeout;
      AddrPhClean: rdata[19:0] = cfg_q.ph.clean_interval;
      AddrPhFlap: rdata[19:0] = cfg_q.ph.flap_hold;
      AddrPhAge: rdata[19:0] = cfg_q.ph.reach_age;
      AddrPhUnreach: rdata[15:0] = cfg_q.ph.unreach_flush_time;
      AddrEcsLowWater: rdata[15:0] = cfg_q.ecs.low_water;
      AddrResync: rdata[15:0] = cfg_q.ctrl.resync_quiet;
      AddrSilent: rdata[19:0] = cfg_q.ctrl.silent_time;
      default: begin
        mapped = 1'b0;
        for (int c = 0; c < NumClasses; c++) begin
          if (paddr_i == AddrVoqReserve + 16'(4 * c)) begin
            rdata[IcellW:0] = cfg_q.voq.class_reserve[c];
            mapped = 1'b1;
          end
          if (paddr_i == AddrEcsWeight + 16'(4 * c)) begin
            rdata[7:0] = cfg_q.ecs.class_weight[c];
            mapped = 1'b1;
          end
          if (paddr_i == AddrEgrWeight + 16'(4 * c)) begin
            rdata[7:0] = cfg_q.egr.class_weight[c];
            mapped = 1'b1;
          end
        end
        for (int p = 0; p < NumPorts; p++) begin
          if (paddr_i == AddrEcsRate + 16'(4 * p)) begin
            rdata[13:0] = cfg_q.ecs.port_rate[p];
            mapped = 1'b1;
          end
          if (paddr_i == AddrEgrRate + 16'(4 * p)) begin
            rdata[13:0] = cfg_q.egr.port_rate[p];
            mapped = 1'b1;
          end
        end
        if (counter_hit && slot_used[counter_slot]) begin
          rdata = counter_q[counter_slot];
          mapped = 1'b1;
        end
      end
    endcase
  end

  // READ DATA
  // The read data is taken at the end of the setup phase, where the address is already
  // stable, so that no path runs from the address to prdata_o. A read therefore returns
  // the value of the setup cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      mapped_q <= 1'b0;
      read_only_q <= 1'b0;
    end else if (psel_i && !penable_i) begin
      rdata_q <= rdata;
      mapped_q <= mapped;
      read_only_q <= read_only;
    end
  end

  assign prdata_o  = read ? rdata_q : '0;
  assign pslverr_o = access && (!mapped_q || (pwrite_i && read_only_q));

  // pprot is accepted and ignored: every access is allowed.
  logic unused_prot;
  assign unused_prot = ^pprot_i;

  `CHB_ASSERT(a_penable_needs_psel, penable_i |-> psel_i)
  `CHB_ASSERT(a_apb_stable, psel_i && !penable_i |=> penable_i && $stable(paddr_i) &&
              $stable(pwrite_i))
  `CHB_ASSERT_KNOWN(a_psel_known, psel_i)
  `CHB_ASSERT(a_mcg_one_read, mcg_busy_q |-> !(mcg_req_valid_o && !mcg_req_o.write))

endmodule
