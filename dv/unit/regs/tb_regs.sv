// Register block checked against the register map.
module tb_regs;
  import chb_pkg::*;
  timeunit 1ns;
  timeprecision 1ps;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [15:0] paddr_i = '0;
  logic [31:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  logic pready_o;
  logic [31:0] prdata_o;
  logic pslverr_o;
  logic irq_o;
  cfg_t cfg_o;
  logic sw_flush_valid_o;
  logic [VoqW-1:0] sw_flush_voq_o;
  logic mcg_req_valid_o;
  mcg_req_t mcg_req_o;
  logic mcg_rsp_valid_i = 1'b0;
  logic [31:0] mcg_rsp_rdata_i = '0;
  logic init_done_i = 1'b0;
  logic pairs_synced_i = 1'b0;
  logic [NumPlanes-1:0] spray_mask_i = '0;
  logic [NumPlanes-1:0] rx_live_i = '0;
  logic [NumPlanes-1:0] link_up_i = '0;
  seg_ev_t seg_ev_i = '0;
  voq_ev_t voq_ev_i = '0;
  link_ev_t [NumPlanes-1:0] link_ev_i = '0;
  ctrl_ev_t ctrl_ev_i = '0;
  rsq_ev_t rsq_ev_i = '0;
  reasm_ev_t reasm_ev_i = '0;
  ph_ev_t ph_ev_i = '0;

  int errors = 0;
  longint cycle = 0;

  always #1 clk_i = ~clk_i;
  always @(posedge clk_i) cycle++;

  // WATCHDOG
  initial begin
    wait (cycle == 400000);
    $fatal(1, "watchdog: test hung");
  end

  chb_regs u_dut (.*);

  // REFERENCE MAP: address, writable mask, reset value
  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_t;
  reg_t regs[$];
  logic [31:0] model_word[logic [15:0]];  // configuration words as the map says they read

  function automatic logic [31:0] bits(int n);
    return (n >= 32) ? 32'hFFFF_FFFF : (32'd1 << n) - 1;
  endfunction

  task automatic build_map();
    int cell_w;
    cell_w = IcellW + 1;
    regs.push_back('{16'h0100, 32'h01FF_0001, 32'h0100_0001});
    regs.push_back('{16'h0104, 32'h0FFF_0FFF, 32'h0100_0040});
    regs.push_back('{16'h0108, bits(cell_w), IngressCells * 3 / 4});
    regs.push_back('{16'h010C, bits(cell_w), IngressCells / 4});
    regs.push_back('{16'h0110, 32'h0000_000F, 32'd2});
    regs.push_back('{16'h0114, 32'h001F_FFFF, 32'h0010_0400});
    regs.push_back('{16'h0118, 32'hFFFF_FFFF, 32'h16A0_0308});
    regs.push_back('{16'h011C, 32'h0000_FFFF, 32'd4096});
    regs.push_back('{16'h0120, 32'h0000_FF00 | bits(NumClasses), 32'h0000_A001});
    regs.push_back('{16'h0124, 32'h0000_FFFF, 32'd8192});
    regs.push_back('{16'h0128, 32'h0000_FFFF, 32'd2300});
    regs.push_back('{16'h012C, bits(NumClasses), 32'd1});
    regs.push_back('{16'h0130, 32'h0000_FF00 | bits(NumPlanes), 32'h0000_1000 | bits(NumPlanes)});
    regs.push_back('{16'h0134, 32'h0000_FFFF, 32'd4096});
    regs.push_back('{16'h0138, 32'h0000_FFFF, 32'd4096});
    regs.push_back('{16'h013C, 32'h000F_FFFF, 32'd65536});
    regs.push_back('{16'h0140, 32'h000F_FFFF, 32'd262144});
    regs.push_back('{16'h0144, 32'h000F_FFFF, 32'd65536});
    regs.push_back('{16'h0148, 32'h0000_FFFF, 32'd16384});
    regs.push_back('{16'h014C, 32'h0000_FFFF, 32'd4600});
    regs.push_back('{16'h0150, 32'h000F_FFFF, 32'd0});
    for (int c = 0; c < NumClasses; c++) begin
      regs.push_back('{16'h0180 + 16'(4 * c), bits(cell_w), IngressCells / 32});
      regs.push_back('{16'h01A0 + 16'(4 * c), 32'h0000_00FF, 32'd1});
      regs.push_back('{16'h01C0 + 16'(4 * c), 32'h0000_00FF, 32'd1});
    end
    for (int p = 0; p < NumPorts; p++) begin
      regs.push_back('{16'h0200 + 16'(4 * p), 32'h0000_3FFF, 32'd5565});
      regs.push_back('{16'h0240 + 16'(4 * p), 32'h0000_3FFF, 32'd5565});
    end
    regs.push_back('{16'h0280, 32'h0000_FFFF, 32'd330});
  endtask

  // APB MASTER
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    @(negedge clk_i);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = addr;
    pwdata_i = data;
    pstrb_i = write ? strb : 4'h0;
    @(negedge clk_i);
    penable_i = 1'b1;
    #0.5;
    if (pready_o !== 1'b1) begin
      errors++;
      $error("pready low at 0x%04h", addr);
    end
    rdata = prdata_o;
    slverr = pslverr_o;
    @(posedge clk_i);
    #0.1;
    psel_i = 1'b0;
    penable_i = 1'b0;
  endtask

  task automatic write32(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b1, addr, data, 4'hF, rdata, slverr);
    if (slverr) begin
      errors++;
      $error("unexpected pslverr on write to 0x%04h", addr);
    end
  endtask

  task automatic read32(input logic [15:0] addr, output logic [31:0] data);
    logic slverr;
    apb(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr) begin
      errors++;
      $error("unexpected pslverr on read of 0x%04h", addr);
    end
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    read32(addr, data);
    if (data !== value) begin
      errors++;
      $error("%s: 0x%04h read 0x%08h, expected 0x%08h", what, addr, data, value);
    end
  endtask

  // COUNTER SLOTS FROM THE MAP
  function automatic int link_slot(int link, int cause);
    return 128 + 16 * link + cause;
  endfunction

  // Every event field: its unit, index within the unit, counter slot and interrupt group.
  typedef enum {
    EvSeg,
    EvTail,
    EvFlush,
    EvCtrl,
    EvRsq,
    EvReasm,
    EvDown,
    EvUp,
    EvLink
  } ev_kind_e;

  typedef struct {
    ev_kind_e kind;
    int index;
    int slot;
    int group;  // -1 for none
  } event_t;
  event_t events[$];

  task automatic build_events();
    int seg_group[9] = '{-1, 0, 0, 0, 0, 0, -1, 1, 0};
    for (int i = 0; i < 9; i++) events.push_back('{EvSeg, i, i, seg_group[i]});
    for (int c = 0; c < NumClasses; c++) events.push_back('{EvTail, c, 16 + c, 1});
    events.push_back('{EvFlush, 0, 24, 1});
    for (int i = 0; i < 14; i++) events.push_back('{EvCtrl, i, 32 + i, (i == 6) ? -1 : 3});
    for (int i = 0; i < 7; i++) events.push_back('{EvRsq, i, 48 + i, 4});
    for (int i = 0; i < 4; i++) events.push_back('{EvReasm, i, 64 + i, 5});
    for (int p = 0; p < NumPlanes; p++) begin
      events.push_back('{EvDown, p, 80 + p, 6});
      events.push_back('{EvUp, p, 88 + p, 6});
    end
    for (int l = 0; l < NumPlanes; l++) begin
      for (int c = 0; c < 9; c++) events.push_back('{EvLink, 9 * l + c, link_slot(l, c), 2});
    end
  endtask

  // Drives one event field with an increment; zero clears it.
  task automatic drive_event(input event_t e, input int amount);
    case (e.kind)
      EvSeg:
      case (e.index)
        0: seg_ev_i.pkts = 2'(amount);
        1: seg_ev_i.runt = 2'(amount);
        2: seg_ev_i.bad_dest = 2'(amount);
        3: seg_ev_i.len_mismatch = 2'(amount);
        4: seg_ev_i.missing_eop = 2'(amount);
        5: seg_ev_i.host_err = 2'(amount);
        6: seg_ev_i.adm_drop = 2'(amount);
        7: seg_ev_i.flush_cut = 2'(amount);
        default: seg_ev_i.mc_empty = 2'(amount);
      endcase
      EvTail: voq_ev_i.tail_drop[e.index] = 2'(amount);
      EvFlush: voq_ev_i.flush_cells = 16'(amount);
      EvCtrl:
      case (e.index)
        0: ctrl_ev_i.msg_malformed = 4'(amount);
        1: ctrl_ev_i.grant_stale = 1'(amount);
        2: ctrl_ev_i.grant_over_cap = 1'(amount);
        3: ctrl_ev_i.report_stale = 1'(amount);
        4: ctrl_ev_i.report_bad = 1'(amount);
        5: ctrl_ev_i.release_bad = 1'(amount);
        6: ctrl_ev_i.focus_grant = 1'(amount);
        7: ctrl_ev_i.resync_served = 1'(amount);
        8: ctrl_ev_i.resync_adopted = 1'(amount);
        9: ctrl_ev_i.resync_ignored = 1'(amount);
        10: ctrl_ev_i.silent_source = 1'(amount);
        11: ctrl_ev_i.ctrl_overrun = 1'(amount);
        12: ctrl_ev_i.grant_drop = 1'(amount);
        default: ctrl_ev_i.far_resync = 1'(amount);
      endcase
      EvRsq:
      case (e.index)
        0: rsq_ev_i.duplicate = 1'(amount);
        1: rsq_ev_i.late = 1'(amount);
        2: rsq_ev_i.out_of_window = 1'(amount);
        3: rsq_ev_i.ahead_drop = 1'(amount);
        4: rsq_ev_i.unsynced = 4'(amount);
        5: rsq_ev_i.stash_full = 1'(amount);
        default: rsq_ev_i.gap_skip = SkipCountW'(amount);
      endcase
      EvReasm:
      case (e.index)
        0: reasm_ev_i.no_buffer = 1'(amount);
        1: reasm_ev_i.no_handle = 1'(amount);
        2: reasm_ev_i.bad_discard = 1'(amount);
        default: reasm_ev_i.gap_discard = 1'(amount);
      endcase
      EvDown: ph_ev_i.plane_down[e.index] = 1'(amount);
      EvUp: ph_ev_i.plane_up[e.index] = 1'(amount);
      default:
      case (e.index % 9)
        0: link_ev_i[e.index/9].framing = 1'(amount);
        1: link_ev_i[e.index/9].hdr_crc = 1'(amount);
        2: link_ev_i[e.index/9].pay_crc = 1'(amount);
        3: link_ev_i[e.index/9].bad_type = 1'(amount);
        4: link_ev_i[e.index/9].not_self = 1'(amount);
        5: link_ev_i[e.index/9].bad_src = 1'(amount);
        6: link_ev_i[e.index/9].bad_plane = 1'(amount);
        7: link_ev_i[e.index/9].rx_overrun = 1'(amount);
        default: link_ev_i[e.index/9].tx_down_drop = 1'(amount);
      endcase
    endcase
  endtask

  // Event i is counted i + 1 times, so a counter wired to the wrong field shows.
  task automatic test_counter_map();
    foreach (events[i]) write32(16'h1000 + 16'(4 * events[i].slot), 32'h0);
    foreach (events[i]) begin
      @(negedge clk_i);
      drive_event(events[i], 1);
      repeat (i + 1) @(negedge clk_i);
      drive_event(events[i], 0);
    end
    @(negedge clk_i);
    foreach (events[i]) begin
      expect_read(16'h1000 + 16'(4 * events[i].slot), 32'(i + 1), "counter of its own event");
    end
    foreach (events[i]) write32(16'h1000 + 16'(4 * events[i].slot), 32'h0);
  endtask

  // Every event sets its own group's status bit and no other.
  task automatic test_irq_groups();
    logic [31:0] expected;
    foreach (events[i]) begin
      write32(16'h0008, 32'h7F);
      @(negedge clk_i);
      drive_event(events[i], 1);
      @(negedge clk_i);
      drive_event(events[i], 0);
      expected = (events[i].group < 0) ? 32'h0 : (32'h1 << events[i].group);
      expect_read(16'h0008, expected, "interrupt group of an event");
    end
    write32(16'h0008, 32'h7F);
    foreach (events[i]) write32(16'h1000 + 16'(4 * events[i].slot), 32'h0);
  endtask

  task automatic pulse_event(input string name, input int link);
    @(negedge clk_i);
    case (name)
      "runt": seg_ev_i.runt = 2'd2;
      "tail0": voq_ev_i.tail_drop[0] = 2'd1;
      "malformed": ctrl_ev_i.msg_malformed = 4'd3;
      "late": rsq_ev_i.late = 1'b1;
      "no_handle": reasm_ev_i.no_handle = 1'b1;
      "down": ph_ev_i.plane_down[link] = 1'b1;
      "pay_crc": link_ev_i[link].pay_crc = 1'b1;
      default: $fatal(1, "unknown event %s", name);
    endcase
    @(negedge clk_i);
    seg_ev_i = '0;
    voq_ev_i = '0;
    ctrl_ev_i = '0;
    rsq_ev_i = '0;
    reasm_ev_i = '0;
    ph_ev_i = '0;
    link_ev_i = '0;
  endtask

  // TESTS
  task automatic test_first_cycle();
    logic [31:0] data;
    logic slverr;

    // The setup phase falls in the first cycle after reset is released.
    @(negedge clk_i);
    psel_i = 1'b1;
    paddr_i = 16'h0000;
    pwrite_i = 1'b0;
    rst_ni = 1'b1;
    @(negedge clk_i);
    penable_i = 1'b1;
    #0.5;
    data = prdata_o;
    slverr = pslverr_o;
    @(posedge clk_i);
    #0.1;
    psel_i = 1'b0;
    penable_i = 1'b0;
    if (data !== 32'h4348_4201 || slverr) begin
      errors++;
      $error("first access after reset read 0x%08h", data);
    end
  endtask

  task automatic test_reset_values();
    foreach (regs[i]) begin
      expect_read(regs[i].addr, regs[i].reset, "reset value");
      model_word[regs[i].addr] = regs[i].reset;
    end
    expect_read(16'h0008, 32'h0, "IRQ_STATUS reset");
    expect_read(16'h000C, 32'h0, "IRQ_ENABLE reset");
    expect_read(16'h0010, 32'h0, "FLUSH reset");
    expect_read(16'h0020, 32'h0, "MCG_ADDR reset");
    expect_read(16'h0024, 32'h0, "MCG_WDATA reset");
    expect_read(16'h0028, 32'h0, "MCG_CMD reset");
    expect_read(16'h002C, 32'h0, "MCG_RDATA reset");
    foreach (events[i]) expect_read(16'h1000 + 16'(4 * events[i].slot), 32'h0, "counter reset");
    check_cfg("after reset");
  endtask

  // Configuration the map gives for the words the testbench has written.
  function automatic cfg_t model_cfg();
    cfg_t c;
    c = '0;
    c.glb.enable = model_word[16'h0100][0];
    c.glb.adapter_count = model_word[16'h0100][24:16];
    c.seg.pack_hold = model_word[16'h0104][11:0];
    c.seg.pack_idle = model_word[16'h0104][27:16];
    c.voq.shared_limit = model_word[16'h0108][IcellW:0];
    c.voq.voq_limit = model_word[16'h010C][IcellW:0];
    c.spray.threshold_shift = model_word[16'h0110][3:0];
    c.link.keepalive_interval = model_word[16'h0114][15:0];
    c.link.ctrl_share = model_word[16'h0114][20:16];
    c.ctrl.hold = model_word[16'h0118][7:0];
    c.ctrl.report_gap = model_word[16'h0118][15:8];
    c.ctrl.grant_cap = model_word[16'h0118][23:16];
    c.ctrl.spacing = model_word[16'h0118][31:24];
    c.ctrl.refresh = model_word[16'h011C][15:0];
    c.ctrl.resync_quiet = model_word[16'h014C][15:0];
    c.ctrl.silent_time = model_word[16'h0150][19:0];
    c.ecs.class_strict = model_word[16'h0120][NumClasses-1:0];
    c.ecs.source_cap = model_word[16'h0120][15:8];
    c.ecs.sync_interval = model_word[16'h0124][15:0];
    c.rsq.gap_timeout = model_word[16'h0128][15:0];
    c.egr.class_strict = model_word[16'h012C][NumClasses-1:0];
    c.ph.plane_enable = model_word[16'h0130][NumPlanes-1:0];
    c.ph.err_threshold = model_word[16'h0130][15:8];
    c.ph.err_window = model_word[16'h0134][15:0];
    c.ph.keepalive_timeout = model_word[16'h0138][15:0];
    c.ph.clean_interval = model_word[16'h013C][19:0];
    c.ph.flap_hold = model_word[16'h0140][19:0];
    c.ph.reach_age = model_word[16'h0144][19:0];
    c.ph.unreach_flush_time = model_word[16'h0148][15:0];
    for (int k = 0; k < NumClasses; k++) begin
      c.voq.class_reserve[k] = model_word[16'h0180+16'(4*k)][IcellW:0];
      c.ecs.class_weight[k] = model_word[16'h01A0+16'(4*k)][7:0];
      c.egr.class_weight[k] = model_word[16'h01C0+16'(4*k)][7:0];
    end
    for (int k = 0; k < NumPorts; k++) begin
      c.ecs.port_rate[k] = model_word[16'h0200+16'(4*k)][13:0];
      c.egr.port_rate[k] = model_word[16'h0240+16'(4*k)][13:0];
    end
    c.ecs.low_water = model_word[16'h0280][15:0];
    return c;
  endfunction

  task automatic check_cfg(input string what);
    cfg_t expected;
    expected = model_cfg();
    if (cfg_o !== expected) begin
      errors++;
      $error("cfg_o %s: 0x%h, expected 0x%h", what, cfg_o, expected);
    end
  endtask

  task automatic test_write_read();
    logic [31:0] value;
    logic [31:0] data;
    logic slverr;
    foreach (regs[i]) begin
      value = $urandom;
      write32(regs[i].addr, value);
      model_word[regs[i].addr] = value & regs[i].mask;
      expect_read(regs[i].addr, value & regs[i].mask, "read back");
    end
    check_cfg("after random writes");

    // each byte lane alone, on every register
    foreach (regs[i]) begin
      for (int b = 0; b < 4; b++) begin
        value = $urandom;
        apb(1'b1, regs[i].addr, value, 4'(1 << b), data, slverr);
        model_word[regs[i].addr] = ((model_word[regs[i].addr] & ~(32'hFF << (8 * b))) |
                                    (value & (32'hFF << (8 * b)))) & regs[i].mask;
      end
      expect_read(regs[i].addr, model_word[regs[i].addr], "byte lanes");
    end
    check_cfg("after byte-lane writes");

    // byte strobes keep the other bytes
    write32(16'h0114, 32'h0000_0000);
    apb(1'b1, 16'h0114, 32'hFFFF_FFFF, 4'b0010, data, slverr);
    expect_read(16'h0114, 32'h0000_FF00, "byte strobe");

    // configuration reaches the port
    write32(16'h0128, 32'h0000_1234);
    if (cfg_o.rsq.gap_timeout !== 16'h1234) begin
      errors++;
      $error("gap timeout not on cfg_o");
    end
    write32(16'h0240 + 16'(4 * (NumPorts - 1)), 32'h0000_0ABC);
    if (cfg_o.egr.port_rate[NumPorts-1] !== 14'h0ABC) begin
      errors++;
      $error("egress rate of the last port not on cfg_o");
    end
    model_word[16'h0114] = 32'h0000_FF00;
    model_word[16'h0128] = 32'h0000_1234;
    model_word[16'h0240 + 16'(4 * (NumPorts - 1))] = 32'h0000_0ABC;
    check_cfg("after directed writes");
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic slverr;
    apb(1'b0, 16'h0FF0, '0, 4'h0, data, slverr);
    if (!slverr) begin
      errors++;
      $error("no pslverr on an unmapped read");
    end
    apb(1'b1, 16'h0000, 32'h1, 4'hF, data, slverr);
    if (!slverr) begin
      errors++;
      $error("no pslverr on a write to ID");
    end
    apb(1'b1, 16'h0004, 32'h1, 4'hF, data, slverr);
    if (!slverr) begin
      errors++;
      $error("no pslverr on a write to STATUS");
    end
    apb(1'b0, 16'h1000 + 16'(4 * 9), '0, 4'h0, data, slverr);
    if (!slverr) begin
      errors++;
      $error("no pslverr on an unused counter slot");
    end
    apb(1'b1, 16'h002C, 32'hFFFF_FFFF, 4'hF, data, slverr);
    if (!slverr) begin
      errors++;
      $error("no pslverr on a write to MCG_RDATA");
    end
    apb(1'b0, 16'h0102, '0, 4'h0, data, slverr);
    if (!slverr) begin
      errors++;
      $error("no pslverr on a misaligned read");
    end

    // an unmapped write errors and changes nothing
    apb(1'b1, 16'h0158, 32'hFFFF_FFFF, 4'hF, data, slverr);
    if (!slverr) begin
      errors++;
      $error("no pslverr on an unmapped write");
    end
    check_cfg("after unmapped write");
  endtask

  task automatic test_status();
    init_done_i = 1'b1;
    spray_mask_i = NumPlanes'('h5);
    rx_live_i = NumPlanes'('h3);
    link_up_i = NumPlanes'('h6);
    expect_read(16'h0004, 32'h1 | (32'h5 << 8) | (32'h3 << 16) | (32'h6 << 24), "status");
  endtask

  task automatic test_counters();
    logic [31:0] data;
    pulse_event("runt", 0);
    pulse_event("runt", 0);
    expect_read(16'h1000 + 16'(4 * 1), 32'd4, "runt counter");
    pulse_event("tail0", 0);
    expect_read(16'h1000 + 16'(4 * 16), 32'd1, "tail drop counter");
    pulse_event("malformed", 0);
    expect_read(16'h1000 + 16'(4 * 32), 32'd3, "malformed counter");
    pulse_event("late", 0);
    expect_read(16'h1000 + 16'(4 * 49), 32'd1, "late counter");
    pulse_event("no_handle", 0);
    expect_read(16'h1000 + 16'(4 * 65), 32'd1, "no handle counter");
    pulse_event("down", NumPlanes - 1);
    expect_read(16'h1000 + 16'(4 * (80 + NumPlanes - 1)), 32'd1, "plane down counter");
    pulse_event("pay_crc", NumPlanes - 1);
    expect_read(16'h1000 + 16'(4 * link_slot(NumPlanes - 1, 2)), 32'd1, "payload CRC counter");
    expect_read(16'h1000 + 16'(4 * link_slot(0, 2)), 32'd0, "other link untouched");

    // clear
    write32(16'h1000 + 16'(4 * 1), 32'hDEAD_BEEF);
    expect_read(16'h1000 + 16'(4 * 1), 32'd0, "cleared counter");

    // a clear meeting an event counts the event
    pulse_event("runt", 0);
    fork
      write32(16'h1000 + 16'(4 * 1), 32'd0);
      begin
        // the event meets the access phase
        @(negedge clk_i);
        @(negedge clk_i);
        seg_ev_i.runt = 2'd1;
        @(negedge clk_i);
        seg_ev_i = '0;
      end
    join
    expect_read(16'h1000 + 16'(4 * 1), 32'd1, "clear meeting an event");

    // saturation with the largest increment
    write32(16'h1000 + 16'(4 * 24), 32'd0);
    @(negedge clk_i);
    voq_ev_i.flush_cells = 16'hFFFF;
    repeat (65538) @(negedge clk_i);
    voq_ev_i = '0;
    expect_read(16'h1000 + 16'(4 * 24), 32'hFFFF_FFFF, "saturated counter");
    read32(16'h1000 + 16'(4 * 24), data);
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    write32(16'h0008, 32'h7F);
    expect_read(16'h0008, 32'h0, "interrupt status cleared");
    pulse_event("late", 0);
    expect_read(16'h0008, 32'h10, "resequencer interrupt");
    if (irq_o !== 1'b0) begin
      errors++;
      $error("irq raised while disabled");
    end
    write32(16'h000C, 32'h10);
    @(negedge clk_i);
    if (irq_o !== 1'b1) begin
      errors++;
      $error("irq not raised when enabled");
    end
    write32(16'h0008, 32'h10);
    @(negedge clk_i);
    if (irq_o !== 1'b0) begin
      errors++;
      $error("irq not cleared by write-one-to-clear");
    end

    // a clear meeting a new event keeps the bit
    fork
      write32(16'h0008, 32'h10);
      begin
        @(negedge clk_i);
        @(negedge clk_i);
        rsq_ev_i.late = 1'b1;
        @(negedge clk_i);
        rsq_ev_i = '0;
      end
    join
    expect_read(16'h0008, 32'h10, "clear meeting an event");
    write32(16'h0008, 32'h7F);
    write32(16'h000C, 32'h0);
    read32(16'h0008, data);
  endtask

  task automatic test_commands();
    logic [31:0] data;
    logic slverr;
    int seen;
    seen = 0;
    fork
      write32(16'h0010, 32'h8000_0000 | 32'(VoqW'(5)));
      begin
        repeat (6) begin
          @(posedge clk_i);
          if (sw_flush_valid_o) begin
            seen++;
            if (sw_flush_voq_o !== VoqW'(5)) begin
              errors++;
              $error("flush names the wrong VOQ");
            end
          end
        end
      end
    join
    if (seen != 1) begin
      errors++;
      $error("flush pulse seen %0d times", seen);
    end

    // without the top strobe the write only sets the VOQ number, low byte alone here
    seen = 0;
    fork
      apb(1'b1, 16'h0010, 32'h8000_0000 | 32'(VoqW'(9)), 4'b0001, data, slverr);
      begin
        repeat (6) begin
          @(posedge clk_i);
          if (sw_flush_valid_o) seen++;
        end
      end
    join
    if (seen != 0) begin
      errors++;
      $error("flush issued without the strobe of its go bit");
    end
    expect_read(16'h0010, 32'(VoqW'(9)), "flush VOQ after a low-byte write");

    // multicast table window, answered by a table model three cycles later
    write32(16'h0020, {17'd0, 12'd77, 3'd5});
    write32(16'h0024, 32'hCAFE_F00D);
    fork
      write32(16'h0028, 32'h2);
      begin
        @(posedge mcg_req_valid_o);
        if (!mcg_req_o.write || mcg_req_o.group !== 12'd77 || mcg_req_o.word !== 3'd5 ||
            mcg_req_o.wdata !== 32'hCAFE_F00D) begin
          errors++;
          $error("table write request wrong");
        end
      end
    join
    fork
      write32(16'h0028, 32'h1);
      begin
        @(posedge mcg_req_valid_o);
        repeat (3) @(posedge clk_i);
        mcg_rsp_valid_i <= 1'b1;
        mcg_rsp_rdata_i <= 32'h1234_5678;
        @(posedge clk_i);
        mcg_rsp_valid_i <= 1'b0;
      end
    join
    repeat (6) @(posedge clk_i);
    expect_read(16'h0028, 32'h0, "table read done");
    expect_read(16'h002C, 32'h1234_5678, "table read data");

    // a command without the strobe of its byte starts nothing
    seen = 0;
    fork
      apb(1'b1, 16'h0028, 32'h3, 4'b1110, data, slverr);
      begin
        repeat (6) begin
          @(posedge clk_i);
          if (mcg_req_valid_o) seen++;
        end
      end
    join
    if (seen != 0) begin
      errors++;
      $error("table command issued without its strobe");
    end

    // a command while a read is outstanding is ignored
    seen = 0;
    fork
      begin
        write32(16'h0028, 32'h1);
        write32(16'h0028, 32'h1);
        expect_read(16'h0028, 32'h1, "busy while the read is outstanding");
      end
      begin
        repeat (14) begin
          @(posedge clk_i);
          if (mcg_req_valid_o) seen++;
        end
      end
    join
    if (seen != 1) begin
      errors++;
      $error("%0d table requests while busy, expected 1", seen);
    end
    @(negedge clk_i);
    mcg_rsp_valid_i = 1'b1;
    mcg_rsp_rdata_i = 32'h0BAD_CAFE;
    @(negedge clk_i);
    mcg_rsp_valid_i = 1'b0;
    expect_read(16'h0028, 32'h0, "busy cleared by the answer");
    expect_read(16'h002C, 32'h0BAD_CAFE, "second table read data");
  endtask

  task automatic test_reset_mid_traffic();
    logic stop;
    logic [31:0] data;
    logic slverr;
    stop = 1'b0;
    write32(16'h0100, 32'h0004_0001);
    fork
      begin
        while (!stop) begin
          @(negedge clk_i);
          seg_ev_i.pkts = stop ? 2'd0 : 2'd2;
          rsq_ev_i.late = !stop;
        end
        seg_ev_i = '0;
        rsq_ev_i = '0;
      end
      begin
        repeat (20) @(posedge clk_i);
        #0.5;
        rst_ni = 1'b0;
        stop = 1'b1;
        seg_ev_i = '0;
        rsq_ev_i = '0;
      end
    join
    repeat (3) @(posedge clk_i);

    // an access in the first cycle after this reset ends
    @(negedge clk_i);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = 16'h0100;
    rst_ni = 1'b1;
    @(negedge clk_i);
    penable_i = 1'b1;
    #0.5;
    data = prdata_o;
    slverr = pslverr_o;
    @(posedge clk_i);
    #0.1;
    psel_i = 1'b0;
    penable_i = 1'b0;
    if (data !== 32'h0100_0001 || slverr) begin
      errors++;
      $error("first access after a reset in traffic read 0x%08h", data);
    end
    expect_read(16'h1000, 32'd0, "packet counter after reset");
    expect_read(16'h1000 + 16'(4 * 49), 32'd0, "late counter after reset");
    expect_read(16'h0008, 32'h0, "interrupt status after reset");
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    build_map();
    build_events();
    repeat (3) @(negedge clk_i);
    test_first_cycle();
    test_reset_values();
    test_write_read();
    test_errors();
    test_status();
    test_counter_map();
    test_irq_groups();
    test_counters();
    test_interrupts();
    test_commands();
    test_reset_mid_traffic();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
