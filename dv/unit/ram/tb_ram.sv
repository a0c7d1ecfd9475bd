// RAM wrappers in their macro tiling checked against a plain array.
module tb_ram;
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int errors = 0;

  always #1 clk_i = ~clk_i;

  // ONE-PORT, 256-WORD TILES
  localparam int unsigned AWords = 1024;
  localparam int unsigned AWidth = 300;
  logic a_req, a_we;
  logic [9:0] a_addr;
  logic [AWidth-1:0] a_wdata, a_rdata;
  logic [AWidth-1:0] a_model[AWords];
  logic [AWidth-1:0] a_expect;
  logic a_check;

  chb_ram_1p #(
    .Words(AWords),
    .Width(AWidth)
  ) u_ram_a (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (a_req),
    .we_i   (a_we),
    .addr_i (a_addr),
    .wdata_i(a_wdata),
    .rdata_o(a_rdata)
  );

  // ONE-PORT, 64-WORD TILES
  localparam int unsigned BWords = 64;
  localparam int unsigned BWidth = 520;
  logic b_req, b_we;
  logic [5:0] b_addr;
  logic [BWidth-1:0] b_wdata, b_rdata;
  logic [BWidth-1:0] b_model[BWords];
  logic [BWidth-1:0] b_expect;
  logic b_check;

  chb_ram_1p #(
    .Words(BWords),
    .Width(BWidth)
  ) u_ram_b (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (b_req),
    .we_i   (b_we),
    .addr_i (b_addr),
    .wdata_i(b_wdata),
    .rdata_o(b_rdata)
  );

  // ONE-PORT, 256X32 TILES
  // The shape of a multicast group table bank, 16 rows of one tile each.
  localparam int unsigned DWords = 4096;
  localparam int unsigned DWidth = 32;
  logic d_req, d_we;
  logic [11:0] d_addr;
  logic [DWidth-1:0] d_wdata, d_rdata;
  logic [DWidth-1:0] d_model[DWords];
  logic [DWidth-1:0] d_expect;
  logic d_check;

  chb_ram_1p #(
    .Words(DWords),
    .Width(DWidth)
  ) u_ram_d (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (d_req),
    .we_i   (d_we),
    .addr_i (d_addr),
    .wdata_i(d_wdata),
    .rdata_o(d_rdata)
  );

  // ONE-PORT, ONE PART-FILLED 256X32 TILE
  localparam int unsigned EWords = 200;
  localparam int unsigned EWidth = 24;
  logic e_req, e_we;
  logic [7:0] e_addr;
  logic [EWidth-1:0] e_wdata, e_rdata;
  logic [EWidth-1:0] e_model[EWords];
  logic [EWidth-1:0] e_expect;
  logic e_check;

  chb_ram_1p #(
    .Words(EWords),
    .Width(EWidth)
  ) u_ram_e (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (e_req),
    .we_i   (e_we),
    .addr_i (e_addr),
    .wdata_i(e_wdata),
    .rdata_o(e_rdata)
  );

  // TWO-PORT
  localparam int unsigned CWords = 2048;
  localparam int unsigned CWidth = 40;
  logic c_rd, c_wr;
  logic [10:0] c_raddr, c_waddr;
  logic [CWidth-1:0] c_wdata, c_rdata;
  logic [CWidth-1:0] c_model[CWords];
  logic [CWidth-1:0] c_expect;
  logic c_check;

  chb_ram_1r1w #(
    .Words(CWords),
    .Width(CWidth)
  ) u_ram_c (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (c_rd),
    .rd_addr_i(c_raddr),
    .rd_data_o(c_rdata),
    .wr_en_i  (c_wr),
    .wr_addr_i(c_waddr),
    .wr_data_i(c_wdata)
  );

  function automatic logic [1023:0] random_bits();
    logic [1023:0] value;
    for (int i = 0; i < 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  initial begin
    a_req = 0; a_we = 0; a_addr = 0; a_wdata = 0; a_check = 0;
    b_req = 0; b_we = 0; b_addr = 0; b_wdata = 0; b_check = 0;
    c_rd = 0; c_wr = 0; c_raddr = 0; c_waddr = 0; c_wdata = 0; c_check = 0;
    d_req = 0; d_we = 0; d_addr = 0; d_wdata = 0; d_check = 0;
    e_req = 0; e_we = 0; e_addr = 0; e_wdata = 0; e_check = 0;

    // tile choice: each name exists only where the wrapper chose that tile
    if ($bits(u_ram_a.g_macro.g_row[3].g_col[1].g_256.u_tile.rd_out) != 256 ||
        $bits(u_ram_b.g_macro.g_row[0].g_col[2].g_64.u_tile.rd_out) != 256 ||
        $bits(u_ram_d.g_macro.g_row[15].g_col[0].g_256x32.u_tile.rd_out) != 32 ||
        $bits(u_ram_e.g_macro.g_row[0].g_col[0].g_256x32.u_tile.rd_out) != 32) begin
      $fatal(1, "unexpected tile width");
    end

    // fill every word so reads are defined
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int i = 0; i < DWords; i++) begin
      if (i < AWords) begin
        a_req = 1; a_we = 1; a_addr = 10'(i); a_wdata = AWidth'(random_bits());
        a_model[i] = a_wdata;
      end else a_req = 0;
      if (i < BWords) begin
        b_req = 1; b_we = 1; b_addr = 6'(i); b_wdata = BWidth'(random_bits());
        b_model[i] = b_wdata;
      end else b_req = 0;
      if (i < CWords) begin
        c_wr = 1; c_waddr = 11'(i); c_wdata = CWidth'(random_bits());
        c_model[i] = c_wdata;
      end else c_wr = 0;
      d_req = 1; d_we = 1; d_addr = 12'(i); d_wdata = DWidth'(random_bits());
      d_model[i] = d_wdata;
      if (i < EWords) begin
        e_req = 1; e_we = 1; e_addr = 8'(i); e_wdata = EWidth'(random_bits());
        e_model[i] = e_wdata;
      end else e_req = 0;
      @(negedge clk_i);
    end
    a_req = 0; b_req = 0; c_wr = 0; d_req = 0; e_req = 0;

    // random traffic
    // A one-port read is checked in every cycle after it until the next read, because
    // its data must hold through writes and idle cycles.
    for (int n = 0; n < 20000; n++) begin
      c_check = 0;
      a_req = ($urandom_range(3) != 0); a_we = $urandom_range(1); a_addr = 10'($urandom);
      if (a_req && a_we) begin a_wdata = AWidth'(random_bits()); end
      b_req = ($urandom_range(3) != 0); b_we = $urandom_range(1); b_addr = 6'($urandom);
      if (b_req && b_we) begin b_wdata = BWidth'(random_bits()); end
      c_rd = $urandom_range(1); c_raddr = 11'($urandom);
      c_wr = $urandom_range(1); c_waddr = 11'($urandom); c_wdata = CWidth'(random_bits());
      d_req = ($urandom_range(3) != 0); d_we = $urandom_range(1); d_addr = 12'($urandom);
      if (d_req && d_we) begin d_wdata = DWidth'(random_bits()); end
      e_req = ($urandom_range(3) != 0); e_we = $urandom_range(1); e_addr = 8'($urandom_range(EWords - 1));
      if (e_req && e_we) begin e_wdata = EWidth'(random_bits()); end
      @(posedge clk_i);
      if (a_req && !a_we) begin a_expect = a_model[a_addr]; a_check = 1; end
      if (a_req && a_we) a_model[a_addr] = a_wdata;
      if (b_req && !b_we) begin b_expect = b_model[b_addr]; b_check = 1; end
      if (b_req && b_we) b_model[b_addr] = b_wdata;
      if (c_rd) begin c_expect = c_model[c_raddr]; c_check = 1; end
      if (c_wr) c_model[c_waddr] = c_wdata;
      if (d_req && !d_we) begin d_expect = d_model[d_addr]; d_check = 1; end
      if (d_req && d_we) d_model[d_addr] = d_wdata;
      if (e_req && !e_we) begin e_expect = e_model[e_addr]; e_check = 1; end
      if (e_req && e_we) e_model[e_addr] = e_wdata;
      @(negedge clk_i);
      if (a_check && a_rdata !== a_expect) begin errors++; $error("1p 256-word tiles read mismatch"); end
      if (b_check && b_rdata !== b_expect) begin errors++; $error("1p 64-word tiles read mismatch"); end
      if (c_check && c_rdata !== c_expect) begin errors++; $error("1r1w read mismatch"); end
      if (d_check && d_rdata !== d_expect) begin errors++; $error("1p 256x32 tiles read mismatch"); end
      if (e_check && e_rdata !== e_expect) begin errors++; $error("1p part-filled 256x32 tile read mismatch"); end
    end

    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end
endmodule
