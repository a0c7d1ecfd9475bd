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
    regs.push_back('{16'h0118, 32'h00FF_FFFF, 32'h0010_1008});
    regs.push_back('{16'h011C, 32'h0000_FFFF, 32'd4096});
    regs.push_back('{16'h0120, 32'h0000_FF00 | bits(NumClasses), 32'h0000_1001});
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
    for (int c = 0; c < NumClasses; c++) begin
      regs.push_back('{16'h0180 + 16'(4 * c), bits(cell_w), IngressCells / 32});
      regs.push_back('{16'h01A0 + 16'(4 * c), 32'h0000_00FF, 32'd1});
      regs.push_back('{16'h01C0 + 16'(4 * c), 32'h0000_00FF, 32'd1});
    end
    for (int p = 0; p < NumPorts; p++) begin
      regs.push_back('{16'h0200 + 16'(4 * p), 32'h0000_3FFF, 32'd5565});
      regs.push_back('{16'h0240 + 16'(4 * p), 32'h0000_3FFF, 32'd5565});
    end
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
    foreach (regs[i]) expect_read(regs[i].addr, regs[i].reset, "reset value");
  endtask

  task automatic test_write_read();
    logic [31:0] value;
    logic [31:0] data;
    logic slverr;
    foreach (regs[i]) begin
      value = $urandom;
      write32(regs[i].addr, value);
      expect_read(regs[i].addr, value & regs[i].mask, "read back");
    end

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
    repeat (3) @(negedge clk_i);
    test_first_cycle();
    test_reset_values();
    test_write_read();
    test_errors();
    test_status();
    test_counters();
    test_interrupts();
    test_commands();
    test_reset_mid_traffic();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
