// Multicast group table: a destination bitmap per group, one 32-bit RAM per word.
module chb_seg_mcast
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // SOFTWARE ACCESS
  input logic req_valid_i,
  input mcg_req_t req_i,
  output logic rsp_valid_o,
  output logic [31:0] rsp_rdata_o,

  // PACKET LOOKUP
  input logic lk_read_i,  // the table may be read at lk_group_i, for a lookup or not
  input logic lk_req_i,
  input logic [McGroupW-1:0] lk_group_i,
  output logic lk_grant_o,
  output logic lk_valid_o,  // the bitmap of the lookup granted in the cycle before
  output logic [NumAdapters-1:0] lk_bitmap_o
);
  `include "chb_assert.svh"

  localparam int unsigned BankW = (NumAdapters < 32) ? NumAdapters : 32;

  // SOFTWARE ACCESS REGISTER
  // A software access is taken into a register and served the next cycle, because a
  // write must look up whether its group was ever written. The answer is registered
  // after the RAM, so a read answers 3 cycles after it is asked.
  logic sw_valid_q;
  mcg_req_t sw_q;
  logic rd_q;
  logic [2:0] rd_word_q;
  logic rsp_valid_q;
  logic [31:0] rsp_rdata_q;

  if (Multicast) begin : g_table
    logic [McGroups-1:0] group_valid_q;
    logic sw_first;  // a write to a group never written since reset
    logic sw_mark;
    logic [McGroupW-1:0] read_group_q;
    logic found;
    logic ram_req;
    logic ram_we;
    logic [McGroupW-1:0] ram_addr;
    logic [McBanks-1:0] bank_we;
    logic [McBanks-1:0][BankW-1:0] bank_wdata;
    logic [McBanks-1:0][BankW-1:0] bank_rdata;
    logic [31:0] word_rdata;

    // PORT SHARING
    // Software goes first so that its read answers after a fixed latency.
    always_comb begin
      lk_grant_o = lk_req_i && !sw_valid_q;
      ram_req = sw_valid_q || lk_read_i;
      ram_we = sw_valid_q && sw_q.write;
      ram_addr = sw_valid_q ? sw_q.group : lk_group_i;
      for (int b = 0; b < McBanks; b++) begin
        // A first write to a group clears its other words, which were never written.
        bank_we[b] = ram_we && (sw_q.word == 3'(b) || sw_first);
        bank_wdata[b] = (sw_q.word == 3'(b)) ? sw_q.wdata[BankW-1:0] : '0;
      end
    end

    for (genvar b = 0; b < McBanks; b++) begin : g_bank
      chb_ram_1p #(
        .Words(McGroups),
        .Width(BankW)
      ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req && (!ram_we || bank_we[b])),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
      );
    end

    // WRITTEN GROUPS
    // A group is marked as written when its write reaches the table, so an access finds
    // the marks as they stood in its own cycle. The marks are looked up from registers
    // alone: a write's in its own cycle, and a read's in the cycle its answer leaves the
    // table, which keeps them off the paths from the ports to the table.
    assign sw_mark = sw_valid_q && sw_q.write && 32'(sw_q.word) < McBanks;
    assign sw_first = !group_valid_q[sw_q.group];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_valid_q <= '0;
        read_group_q <= '0;
      end else begin
        if (sw_mark) group_valid_q[sw_q.group] <= 1'b1;
        if (ram_req && !ram_we) read_group_q <= ram_addr;
      end
    end

    assign found = group_valid_q[read_group_q];

    always_comb begin
      word_rdata = '0;
      for (int b = 0; b < McBanks; b++) begin
        if (rd_word_q == 3'(b)) word_rdata = 32'(bank_rdata[b]);
      end
      if (!found) word_rdata = '0;
      lk_bitmap_o = found ? NumAdapters'(bank_rdata) : '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) rsp_rdata_q <= '0;
      else if (rd_q) rsp_rdata_q <= word_rdata;
    end
  end else begin : g_no_table
    // Reads answer zero, so the table inputs go unused in this build.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inputs;
    assign unused_inputs = ^{sw_q, lk_read_i, lk_req_i, lk_group_i, rd_word_q};
    /* verilator lint_on UNUSEDSIGNAL */
    assign lk_grant_o = 1'b0;
    assign lk_bitmap_o = '0;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) rsp_rdata_q <= '0;
      else if (rd_q) rsp_rdata_q <= '0;
    end
  end

  // READ ANSWER
  logic lk_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_valid_q <= 1'b0;
      sw_q <= '0;
      rd_q <= 1'b0;
      rd_word_q <= '0;
      rsp_valid_q <= 1'b0;
      lk_valid_q <= 1'b0;
    end else begin
      sw_valid_q <= req_valid_i;
      if (req_valid_i) sw_q <= req_i;
      rd_q <= sw_valid_q && !sw_q.write;
      if (sw_valid_q) rd_word_q <= sw_q.word;
      rsp_valid_q <= rd_q;
      lk_valid_q <= lk_grant_o;
    end
  end

  assign lk_valid_o = lk_valid_q;

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_rdata_o = rsp_rdata_q;

  `CHB_ASSERT(a_grant_needs_req, lk_grant_o |-> lk_req_i)

endmodule
