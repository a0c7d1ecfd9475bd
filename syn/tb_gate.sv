// Netlist of the top from unknown state: reset, known control outputs, registers and a looped-back packet test.
module tb_gate;
  import chb_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned SettleCycles = 4;  // outputs may pass through flops behind the reset
  localparam int unsigned WatchCycles = 200;
  localparam int unsigned JoinLimit = 20000;
  localparam int unsigned DeliverLimit = 4000;
  localparam int unsigned FabricInterval = 256;
  localparam logic [7:0] SelfId = 8'd0;  // alone in a system of one, so no pair resync waits
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegStatus = 16'h0004;
  localparam logic [15:0] RegIrqEnable = 16'h000C;
  localparam logic [15:0] RegGlb = 16'h0100;
  localparam logic [15:0] RegLink = 16'h0114;
  localparam logic [15:0] RegPhClean = 16'h013C;
  localparam logic [15:0] RegCounter = 16'h1000;
  localparam logic [15:0] RegUnmapped = 16'h0FF0;
  localparam logic [31:0] IdValue = 32'h4348_4201;
  localparam logic [31:0] GlbValue = 32'h0001_0001;  // enabled, adapter count 1
  localparam logic [31:0] LinkValue = 32'h0010_0040;  // control share 16, keepalive every 64 cycles
  localparam logic [31:0] CleanValue = 32'd64;
  localparam int unsigned NumPackets = 5;
  localparam int unsigned FlowW = PortW + ClassW;
  localparam int unsigned LinkCauses = 8;  // counted link causes, the transmit drop left out

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic watch = 1'b0;
  int errors = 0;

  logic host_rx_valid = 1'b0;
  logic host_rx_ready, host_tx_valid;
  logic [HostBits-1:0] host_rx_data = '0;
  host_rx_seg_t [HostSegs-1:0] host_rx_seg = '0;
  logic [HostBits-1:0] host_tx_data;
  host_tx_seg_t [HostSegs-1:0] host_tx_seg;
  logic host_tx_ready = 1'b1;
  logic [NumPlanes-1:0] link_tx_valid, link_tx_start;
  logic [NumPlanes-1:0][BeatBits-1:0] link_tx_data;
  logic [NumPlanes-1:0] link_rx_valid = '0;
  logic [NumPlanes-1:0] link_rx_start = '0;
  logic [NumPlanes-1:0][BeatBits-1:0] link_rx_data = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic pready, pslverr, irq;
  logic [31:0] prdata;

  int unsigned cycle = 0;

  // Inputs change and outputs are read at the falling edge, so that no input moves in the
  // time step of a rising edge, which the netlist's clock buffers would turn into a race.
  always #870 clk = ~clk;
  always @(posedge clk) cycle++;

  chb_fabric_adapter u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .adapter_id_i(SelfId),
    .host_rx_valid_i(host_rx_valid),
    .host_rx_ready_o(host_rx_ready),
    .host_rx_data_i(host_rx_data),
    .host_rx_seg_i(host_rx_seg),
    .host_tx_valid_o(host_tx_valid),
    .host_tx_ready_i(host_tx_ready),
    .host_tx_data_o(host_tx_data),
    .host_tx_seg_o(host_tx_seg),
    .host_tx_pause_i('0),
    .link_tx_valid_o(link_tx_valid),
    .link_tx_start_o(link_tx_start),
    .link_tx_data_o(link_tx_data),
    .link_tx_ready_i('1),
    .link_rx_valid_i(link_rx_valid),
    .link_rx_start_i(link_rx_start),
    .link_rx_data_i(link_rx_data),
    .link_up_i('1),
    .link_xoff_i('0),
    .psel_i(psel),
    .penable_i(penable),
    .pwrite_i(pwrite),
    .paddr_i(paddr),
    .pwdata_i(pwdata),
    .pstrb_i(4'hF),
    .pprot_i(3'd0),
    .pready_o(pready),
    .prdata_o(prdata),
    .pslverr_o(pslverr),
    .irq_o(irq)
  );

  // CONTROL OUTPUTS
  always @(negedge clk) begin
    if (watch && $isunknown({host_rx_ready, host_tx_valid, link_tx_valid, link_tx_start,
                             pready, pslverr, irq})) begin
      errors++;
      $error("control output unknown: host_rx_ready=%b host_tx_valid=%b link_tx_valid=%b link_tx_start=%b pready=%b pslverr=%b irq=%b",
             host_rx_ready, host_tx_valid, link_tx_valid, link_tx_start, pready, pslverr, irq);
    end
  end

  // CELL CHECKSUMS
  function automatic logic [15:0] header_crc(logic [127:0] header);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 127; i >= 16; i--) crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ header[i]) ? 16'h1021 : 16'h0);
    return crc;
  endfunction

  function automatic logic [31:0] payload_crc(logic [PayloadBits-1:0] payload);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < PayloadBits; i++) crc = (crc >> 1) ^ ((crc[0] ^ payload[i]) ? 32'h82F6_3B78 : 32'h0);
    return ~crc;
  endfunction

  // FABRIC LOOPBACK
  // Each link is looped back to its own receiver a cycle later. An idle cell is replaced
  // by a fabric cell, at most one in FabricInterval cycles, because only fabric cells make
  // this adapter reachable as a destination over the plane.
  logic [NumPlanes-1:0][CellBeats-1:0][BeatBits-1:0] fabric_cell;
  logic [NumPlanes-1:0] swap;
  logic [NumPlanes-1:0][3:0] swap_beat;
  int unsigned fabric_wait[NumPlanes];

  initial begin
    cell_hdr_t header;
    logic [PayloadBits-1:0] payload;
    logic [CellBeats*BeatBits-1:0] frame;
    for (int p = 0; p < NumPlanes; p++) begin
      header = '0;
      header.ctype = CellFabric;
      header.plane = PlaneIdW'(p);
      header.first_offset = OffsetNone;
      header.hcrc = header_crc(header);
      payload = '0;
      payload[SelfId] = 1'b1;
      frame = '0;
      frame[127:0] = header;
      frame[128+:PayloadBits] = payload;
      frame[128+PayloadBits+:32] = payload_crc(payload);
      fabric_cell[p] = frame;
      swap[p] = 1'b0;
      swap_beat[p] = '0;
      fabric_wait[p] = 0;
    end
  end

  always @(negedge clk) begin
    for (int p = 0; p < NumPlanes; p++) begin
      if (fabric_wait[p] != 0) fabric_wait[p]--;
      if (link_tx_valid[p] && link_tx_start[p]) begin
        swap[p] = link_tx_data[p][127-:3] == CellIdle && fabric_wait[p] == 0;
        if (swap[p]) fabric_wait[p] = FabricInterval;
        swap_beat[p] = '0;
      end
      link_rx_valid[p] = link_tx_valid[p];
      link_rx_start[p] = link_tx_start[p];
      link_rx_data[p] = swap[p] ? fabric_cell[p][swap_beat[p]] : link_tx_data[p];
      if (link_tx_valid[p]) swap_beat[p]++;
    end
  end

  // HOST PACKETS
  typedef struct packed {
    logic [LenW-1:0] length;
    logic [PortW-1:0] port;
    logic [ClassIdW-1:0] cls;
  } packet_t;

  // Two packets share the flow of port 5, class 0 to check their order.
  localparam packet_t Packets[NumPackets] = '{
    '{length: 14'd1500, port: 4'd3, cls: 3'd1},
    '{length: 14'd64, port: 4'd5, cls: 3'd0},
    '{length: 14'd237, port: 4'd5, cls: 3'd0},
    '{length: 14'd65, port: 4'd12, cls: 3'd7},
    '{length: 14'd9216, port: 4'd0, cls: 3'd4}
  };

  function automatic logic [7:0] packet_byte(int unsigned packet, int unsigned index);
    return 8'((packet + 1) * 59) ^ 8'(index) ^ 8'((index >> 8) * 23);
  endfunction

  // Every packet starts a beat of its own. One that would end in the segment it starts
  // in starts late enough in segment 0 to cross into segment 1.
  task automatic send_packet(input int unsigned packet);
    int unsigned lanes, lane, sent, count;
    logic [127:0] word;
    logic [HostBits-1:0] data;
    host_rx_seg_t [HostSegs-1:0] seg;
    lanes = (Packets[packet].length + LaneBytes - 1) / LaneBytes;
    lane = lanes > SegLanes ? 0 : SegLanes + 1 - lanes;
    sent = 0;
    while (sent < Packets[packet].length) begin
      data = {HostBytes{8'hA5}};
      seg = '0;
      if (sent == 0) begin
        seg[0].sop = 1'b1;
        seg[0].sop_lane = 2'(lane);
        seg[0].meta.dest = SelfId;
        seg[0].meta.port = Packets[packet].port;
        seg[0].meta.cls = Packets[packet].cls;
        seg[0].meta.len = Packets[packet].length;
      end else begin
        lane = 0;
      end
      for (; lane < HostLanes && sent < Packets[packet].length; lane++) begin
        count = Packets[packet].length - sent;
        if (count > LaneBytes) count = LaneBytes;
        word = {16{8'hA5}};
        for (int k = 0; k < count; k++) word[8*k+:8] = packet_byte(packet, sent + k);
        data[128*lane+:128] = word;
        sent += count;
        if (sent == Packets[packet].length) begin
          seg[lane/SegLanes].eop = 1'b1;
          seg[lane/SegLanes].eop_lane = 2'(lane % SegLanes);
          seg[lane/SegLanes].eop_bytes = 4'(count - 1);
        end
      end
      @(negedge clk);
      host_rx_data = data;
      host_rx_seg = seg;
      host_rx_valid = 1'b1;
      #1;
      while (host_rx_ready !== 1'b1) @(negedge clk);
    end
    @(negedge clk);
    host_rx_valid = 1'b0;
    host_rx_seg = '0;
  endtask

  // HOST TRANSMIT CHECK
  // Packets of one flow (port and class) must leave in the order they were sent; flows
  // have no order between them.
  int unsigned expected[2**FlowW][$];
  int unsigned delivered = 0;
  bit open = 1'b0;
  int unsigned open_packet, received;
  bit open_bad;

  function automatic void start_packet(host_tx_meta_t meta);
    int unsigned flow;
    flow = {meta.port, meta.cls};
    open = 1'b1;
    received = 0;
    open_bad = 1'b0;
    if (expected[flow].size() == 0) begin
      errors++;
      open_bad = 1'b1;
      $error("host transmit start of port %0d class %0d, none expected", meta.port, meta.cls);
      return;
    end
    open_packet = expected[flow].pop_front();
    if (meta.src !== SelfId || meta.len !== Packets[open_packet].length) begin
      errors++;
      $error("packet %0d leaves with source %0d and length %0d, expected %0d and %0d", open_packet,
             meta.src, meta.len, SelfId, Packets[open_packet].length);
    end
  endfunction

  function automatic void take_lane(logic [127:0] word, int unsigned count, bit last);
    for (int k = 0; k < count && !open_bad; k++) begin
      if (received + k >= Packets[open_packet].length ||
          word[8*k+:8] !== packet_byte(open_packet, received + k)) begin
        errors++;
        open_bad = 1'b1;
        $error("packet %0d byte %0d is 0x%h, expected 0x%h", open_packet, received + k,
               word[8*k+:8], packet_byte(open_packet, received + k));
      end
    end
    received += count;
    if (last) begin
      if (!open_bad && received != Packets[open_packet].length) begin
        errors++;
        $error("packet %0d ends after %0d bytes, expected %0d", open_packet, received,
               Packets[open_packet].length);
      end
      if (!open_bad) delivered++;
      open = 1'b0;
    end
  endfunction

  // Ready low in one cycle of seven
  always @(negedge clk) begin
    host_tx_ready = cycle % 7 != 3;
    if (watch && host_tx_valid === 1'b1 && host_tx_ready) begin
      for (int s = 0; s < HostSegs; s++) begin
        for (int l = 0; l < SegLanes; l++) begin
          bit last;
          last = host_tx_seg[s].eop && host_tx_seg[s].eop_lane == l;
          if (!open && host_tx_seg[s].sop && host_tx_seg[s].sop_lane == l) start_packet(host_tx_seg[s].meta);
          else if (!open) continue;
          take_lane(host_tx_data[128*(s*SegLanes+l)+:128], last ? host_tx_seg[s].eop_bytes + 1 : LaneBytes,
                    last);
        end
      end
    end
  end

  // APB
  task automatic access(input logic write, input logic [15:0] address, input logic [31:0] data,
                        output logic [31:0] read_data, output logic error);
    @(negedge clk);
    psel = 1'b1;
    pwrite = write;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (pready !== 1'b1) @(negedge clk);
    read_data = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] value,
                             input logic error_value);
    logic [31:0] data;
    logic error;
    access(1'b0, address, '0, data, error);
    if (error !== error_value || (!error_value && data !== value)) begin
      errors++;
      $error("read of 0x%h gave 0x%h with pslverr %b, expected 0x%h with pslverr %b", address, data,
             error, value, error_value);
    end
  endtask

  task automatic expect_write(input logic [15:0] address, input logic [31:0] value,
                              input logic error_value);
    logic [31:0] data;
    logic error;
    access(1'b1, address, value, data, error);
    if (error !== error_value) begin
      errors++;
      $error("write of 0x%h gave pslverr %b, expected %b", address, error, error_value);
    end
  endtask

  // Init done, every plane sprayed and received live
  task automatic wait_planes();
    logic [31:0] status;
    logic error;
    int unsigned waited;
    waited = 0;
    do begin
      repeat (32) @(posedge clk);
      waited += 32;
      access(1'b0, RegStatus, '0, status, error);
    end while ((status[0] !== 1'b1 || status[8+:NumPlanes] !== '1 || status[16+:NumPlanes] !== '1) &&
               waited < JoinLimit);
    $display("RESULT status value=%h after=%0d", status, waited);
    if (status[0] !== 1'b1 || status[8+:NumPlanes] !== '1 || status[16+:NumPlanes] !== '1) begin
      errors++;
      $error("STATUS 0x%h after %0d cycles: init not done or a plane not joined", status, waited);
    end
  endtask

  // SEQUENCE
  initial begin
    int unsigned waited;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (SettleCycles) @(posedge clk);
    watch = 1'b1;

    // Registers
    expect_read(RegId, IdValue, 1'b0);
    expect_read(RegIrqEnable, 32'h0, 1'b0);
    expect_write(RegIrqEnable, 32'h1, 1'b0);
    expect_read(RegIrqEnable, 32'h1, 1'b0);
    expect_write(RegIrqEnable, 32'h0, 1'b0);
    expect_write(RegId, 32'h0, 1'b1);
    expect_read(RegId, IdValue, 1'b0);
    expect_read(RegUnmapped, 32'h0, 1'b1);

    // Configuration
    expect_write(RegGlb, GlbValue, 1'b0);
    expect_write(RegLink, LinkValue, 1'b0);
    expect_write(RegPhClean, CleanValue, 1'b0);
    expect_read(RegGlb, GlbValue, 1'b0);
    wait_planes();

    // Packets to this adapter
    for (int i = 0; i < NumPackets; i++) begin
      expected[{Packets[i].port, Packets[i].cls}].push_back(i);
      send_packet(i);
    end
    waited = 0;
    while (delivered < NumPackets && waited < DeliverLimit) begin
      @(posedge clk);
      waited++;
    end
    $display("RESULT delivered=%0d of %0d cycles_after_send=%0d", delivered, NumPackets, waited);
    if (delivered != NumPackets) begin
      errors++;
      $error("%0d of %0d packets delivered in %0d cycles", delivered, NumPackets, DeliverLimit);
    end

    // Counters: packets accepted, and no cell dropped by any link check
    expect_read(RegCounter, NumPackets, 1'b0);
    for (int p = 0; p < NumPlanes; p++)
      for (int c = 0; c < LinkCauses; c++) expect_read(RegCounter + 16'(4 * (128 + 16 * p + c)), 32'h0, 1'b0);

    repeat (WatchCycles) @(posedge clk);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED errors=%0d", errors);
    $finish;
  end
endmodule
