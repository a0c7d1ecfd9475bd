// Eight link receivers and the arrival grant check, fed back-to-back data cells.
module tb_rxcheck;
  import chb_pkg::*;

  localparam int unsigned GrantShift = $clog2(GrantBytes);
  localparam int unsigned IssuedW = 32 - GrantShift;
  localparam int unsigned SelfId = 0;
  localparam int unsigned Sources = 4;
  localparam int unsigned TurnLimit = 16;  // latest valid cycle in which a data cell may leave
  localparam int unsigned Contexts = 16;
  localparam int unsigned FarGrants = 4096;  // beyond every grant raise of a run

  typedef logic [CellBeats-1:0][BeatBits-1:0] beats_t;

  typedef struct {
    cell_hdr_t hdr;
    logic [PayloadBits-1:0] payload;
    bit pass;
  } sent_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // KNOBS
  string test_name = "aligned";
  int unsigned seed = 1;
  int unsigned cells = 400;  // per link
  int unsigned hold = 1;  // valid cycles before the writer model may take a cell
  int unsigned beyond_permille = 100;

  // LINKS
  glb_cfg_t glb;
  logic init_done = 1'b0;
  logic [NumPlanes-1:0] rx_valid = '0;
  logic [NumPlanes-1:0] rx_start = '0;
  logic [NumPlanes-1:0][BeatBits-1:0] rx_data = '0;
  logic [NumPlanes-1:0] data_valid;
  logic [NumPlanes-1:0] data_ready;
  rxcell_t [NumPlanes-1:0] data_cell;
  logic [NumPlanes-1:0] data_beyond;
  logic [NumPlanes-1:0] check_valid;
  rx_check_t [NumPlanes-1:0] check;
  logic [NumPlanes-1:0] verdict_valid;
  rx_verdict_t verdict;
  logic [NumPlanes-1:0] overrun;
  logic [NumPlanes-1:0] error;

  always_comb begin
    glb = '0;
    glb.enable = 1'b1;
    glb.adapter_count = 9'(Sources);
  end

  for (genvar l = 0; l < NumPlanes; l++) begin : g_link
    logic ctrl_valid;
    rxcell_t ctrl_cell;
    logic reach_valid;
    reach_upd_t reach;
    logic keepalive;
    logic framing;
    logic hdr_crc;
    logic pay_crc;
    logic bad_type;
    logic not_self;
    logic bad_src;
    logic bad_plane;

    chb_link_rx #(
      .LinkId(l)
    ) u_rx (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .glb_i          (glb),
      .self_id_i      (AdapterIdW'(SelfId)),
      .init_done_i    (init_done),
      .rx_valid_i     (rx_valid[l]),
      .rx_start_i     (rx_start[l]),
      .rx_data_i      (rx_data[l]),
      .data_valid_o   (data_valid[l]),
      .data_ready_i   (data_ready[l]),
      .data_cell_o    (data_cell[l]),
      .data_beyond_o  (data_beyond[l]),
      .check_valid_o  (check_valid[l]),
      .check_o        (check[l]),
      .verdict_valid_i(verdict_valid[l]),
      .verdict_i      (verdict),
      .ctrl_valid_o   (ctrl_valid),
      .ctrl_ready_i   (1'b1),
      .ctrl_cell_o    (ctrl_cell),
      .reach_valid_o  (reach_valid),
      .reach_o        (reach),
      .keepalive_o    (keepalive),
      .error_o        (error[l]),
      .framing_o      (framing),
      .hdr_crc_o      (hdr_crc),
      .pay_crc_o      (pay_crc),
      .bad_type_o     (bad_type),
      .not_self_o     (not_self),
      .bad_src_o      (bad_src),
      .bad_plane_o    (bad_plane),
      .overrun_o      (overrun[l])
    );
  end

  // GRANT CHECK
  logic issued_wr = 1'b0;
  logic [CtxW-1:0] issued_ctx = '0;
  logic [IssuedW-1:0] issued = '0;
  logic [NumVoqs-1:0] issued_known = '0;
  logic [NumPlanes-1:0] writer_valid;
  logic [NumPlanes-1:0] writer_ready;
  logic drop;

  chb_egress_check u_check (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .issued_wr_i    (issued_wr),
    .issued_ctx_i   (issued_ctx),
    .issued_i       (issued),
    .issued_known_i (issued_known),
    .check_valid_i  (check_valid),
    .check_i        (check),
    .verdict_valid_o(verdict_valid),
    .verdict_o      (verdict),
    .cell_valid_i   (data_valid),
    .cell_beyond_i  (data_beyond),
    .cell_ready_o   (data_ready),
    .cell_valid_o   (writer_valid),
    .cell_ready_i   (writer_ready),
    .drop_o         (drop)
  );

  // REFERENCE CRC
  // Table driven, byte at a time, written apart from the package functions.
  logic [31:0] crc32c_table[256];
  logic [15:0] crc16_table[256];

  function automatic void crc_tables();
    for (int i = 0; i < 256; i++) begin
      logic [31:0] c;
      logic [15:0] h;
      c = 32'(i);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
      crc32c_table[i] = c;
      h = 16'(i) << 8;
      for (int k = 0; k < 8; k++) h = h[15] ? ((h << 1) ^ 16'h1021) : (h << 1);
      crc16_table[i] = h;
    end
  endfunction

  function automatic logic [15:0] ref_hcrc(input logic [BeatBits-1:0] header);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int b = 15; b >= 2; b--) crc = (crc << 8) ^ crc16_table[crc[15:8]^header[8*b+:8]];
    return crc;
  endfunction

  function automatic logic [31:0] ref_pcrc(input logic [PayloadBits-1:0] payload);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int b = 0; b < PayloadBytes; b++) crc = crc32c_table[crc[7:0]^payload[8*b+:8]] ^ (crc >> 8);
    return ~crc;
  endfunction

  // GRANT MODEL
  // Grant bytes issued per context, raised now and then while cells flow. A cell passes when
  // its credit count lies within the grants issued before its header arrived.
  int unsigned granted[Contexts];
  int unsigned spent[Contexts];

  function automatic logic [CtxW-1:0] ctx_of(input int unsigned c);
    return {AdapterW'(1 + c / NumClasses % (Sources - 1)), ClassW'(c % NumClasses)};
  endfunction

  task automatic write_issued(input int unsigned c, input int unsigned grants);
    @(negedge clk);
    issued_wr = 1'b1;
    issued_ctx = ctx_of(c);
    issued = IssuedW'(grants);
    issued_known[ctx_of(c)] = 1'b1;
    @(negedge clk);
    issued_wr = 1'b0;
    granted[c] = grants;
  endtask

  // STIMULUS
  sent_t expected[NumPlanes][$];
  int unsigned n_sent = 0;
  int unsigned n_beyond = 0;
  int unsigned n_taken = 0;
  int unsigned n_dropped = 0;
  int unsigned n_overrun = 0;
  int unsigned n_drop_pulse = 0;
  int unsigned n_error = 0;
  int unsigned max_wait = 0;
  int unsigned errors = 0;

  function automatic void fail(input string msg);
    if (errors < 20) $display("ERROR %s", msg);
    errors++;
  endfunction

  function automatic sent_t make_cell(input int unsigned l);
    sent_t s;
    int unsigned c;
    c = $urandom_range(Contexts - 1);
    s.hdr = '0;
    s.hdr.ctype = CellData;
    s.hdr.dest = AdapterIdW'(SelfId);
    s.hdr.src = AdapterIdW'(ctx_of(c) >> ClassW);
    s.hdr.cls = ClassIdW'(c % NumClasses);
    s.hdr.plane = PlaneIdW'(l);
    s.hdr.seq = SeqW'($urandom);
    s.hdr.fill = 8'(PayloadBytes);
    s.hdr.first_offset = OffsetNone;
    s.pass = ($urandom_range(999) >= beyond_permille) && (granted[c] != 0);
    if (s.pass) begin
      s.hdr.credit_cum = 32'($urandom_range(granted[c] * GrantBytes));
    end else begin
      s.hdr.credit_cum = 32'((granted[c] + FarGrants) * GrantBytes + 1 + $urandom_range(GrantBytes));
    end
    s.hdr.hcrc = ref_hcrc(s.hdr);
    for (int w = 0; w < PayloadBits / 32; w++) s.payload[32*w+:32] = $urandom;
    spent[c]++;
    return s;
  endfunction

  function automatic beats_t beats_of(input sent_t s);
    beats_t b;
    b[0] = s.hdr;
    for (int k = 1; k < CellBeats - 1; k++) b[k] = s.payload[BeatBits*(k-1)+:BeatBits];
    b[CellBeats-1] = {ref_pcrc(s.payload), s.payload[BeatBits*(CellBeats-2)+:96]};
    return b;
  endfunction

  // One link sends its cells back to back from a start offset, 16 beats each.
  task automatic send_link(input int unsigned l, input int unsigned offset);
    repeat (offset) @(negedge clk);
    for (int n = 0; n < cells; n++) begin
      sent_t s;
      beats_t b;
      s = make_cell(l);
      b = beats_of(s);
      expected[l].push_back(s);
      n_sent++;
      if (!s.pass) n_beyond++;
      for (int k = 0; k < CellBeats; k++) begin
        rx_valid[l] = 1'b1;
        rx_start[l] = (k == 0);
        rx_data[l] = b[k];
        @(negedge clk);
      end
    end
    rx_valid[l] = 1'b0;
    rx_start[l] = 1'b0;
  endtask

  // WRITER MODEL
  // Takes one cell a cycle in round robin over the links, and only a cell that has been
  // valid for at least hold cycles. At hold 1 and cells aligned on all eight links, the last
  // link is taken in its 8th cycle, the latest turn of the reassembler's writer.
  int unsigned age[NumPlanes];
  int unsigned slot_age[NumPlanes];
  int unsigned rr = 0;

  always_comb begin
    writer_ready = '0;
    for (int i = 0; i < NumPlanes; i++) begin
      int unsigned l;
      l = (rr + i) % NumPlanes;
      if (writer_ready == '0 && writer_valid[l] && age[l] + 1 >= hold) writer_ready[l] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (age[l]) begin
        age[l] = 0;
        slot_age[l] = 0;
      end
    end else begin
      for (int l = 0; l < NumPlanes; l++) begin
        if (data_valid[l] && data_ready[l]) begin
          sent_t s;
          if (slot_age[l] + 1 > max_wait) max_wait = slot_age[l] + 1;
          if (slot_age[l] + 1 > TurnLimit)
            fail($sformatf("link %0d cell left in valid cycle %0d", l, slot_age[l] + 1));
          slot_age[l] = 0;
          age[l] = 0;
          if (expected[l].size() == 0) begin
            fail($sformatf("link %0d cell with no cell sent", l));
          end else begin
            s = expected[l].pop_front();
            if (writer_valid[l] && writer_ready[l]) begin
              n_taken++;
              rr = (l + 1) % NumPlanes;
              if (!s.pass) fail($sformatf("link %0d cell beyond its grants reached the writer", l));
              if (data_cell[l].hdr != s.hdr || data_cell[l].payload != s.payload)
                fail($sformatf("link %0d cell differs from the cell sent", l));
            end else begin
              n_dropped++;
              if (s.pass) fail($sformatf("link %0d cell within its grants was dropped", l));
            end
          end
        end else if (data_valid[l]) begin
          slot_age[l]++;
          if (writer_valid[l]) age[l]++;
        end
      end
      for (int l = 0; l < NumPlanes; l++) begin
        if (overrun[l]) n_overrun++;
        if (error[l]) n_error++;
      end
      if (drop) n_drop_pulse++;
    end
  end

  // A cell with a failing verdict is never offered to the writer.
  a_take_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n) (writer_valid & data_beyond) == '0)
  else fail("cell offered to the writer with a failing verdict");

  // MAIN
  initial begin
    int unsigned offsets[NumPlanes];
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cells=%d", cells));
    void'($value$plusargs("hold=%d", hold));
    void'($value$plusargs("beyond=%d", beyond_permille));
    void'($urandom(seed));
    crc_tables();
    foreach (granted[c]) begin
      granted[c] = 0;
      spent[c] = 0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    init_done = 1'b1;
    for (int c = 0; c < Contexts; c++) write_issued(c, 4 + $urandom_range(60));
    repeat (4) @(negedge clk);

    foreach (offsets[l]) offsets[l] = (test_name == "aligned") ? 0 : $urandom_range(15);
    fork
      for (int l = 0; l < NumPlanes; l++) begin
        automatic int unsigned link = l;
        fork
          send_link(link, offsets[link]);
        join_none
      end
      // Grants keep rising while cells arrive, and a context first granted mid-run starts
      // passing only from its next cell.
      begin
        repeat (cells * CellBeats / 64) begin
          int unsigned c;
          repeat (64) @(negedge clk);
          c = $urandom_range(Contexts - 1);
          write_issued(c, granted[c] + 1 + $urandom_range(3));
        end
      end
    join
    wait fork;
    repeat (64) @(negedge clk);

    foreach (expected[l]) begin
      if (expected[l].size() != 0) fail($sformatf("link %0d kept %0d cells", l, expected[l].size()));
    end
    if (n_overrun != 0) fail($sformatf("%0d receive overruns with no fault injected", n_overrun));
    if (n_error != 0) fail($sformatf("%0d link errors with no fault injected", n_error));
    if (n_taken + n_dropped != n_sent)
      fail($sformatf("%0d cells sent, %0d taken and %0d dropped", n_sent, n_taken, n_dropped));
    if (n_dropped != n_beyond)
      fail($sformatf("%0d cells dropped, %0d sent beyond their grants", n_dropped, n_beyond));
    if (n_drop_pulse != n_dropped)
      fail($sformatf("%0d drops counted, %0d cells dropped", n_drop_pulse, n_dropped));
    $display("RESULT rxcheck test=%s cells=%0d taken=%0d dropped=%0d overruns=%0d hold=%0d max_slot_wait=%0d limit=%0d",
             test_name, n_sent, n_taken, n_dropped, n_overrun, hold, max_wait, TurnLimit);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
