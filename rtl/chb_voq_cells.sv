// Ingress cell banks and the dequeue response pipeline of the VOQ manager.
module chb_voq_cells
  import chb_pkg::*;
#(
  localparam int unsigned HalfBits = 1024,
  localparam int unsigned WordBits = 2 * HalfBits
) (
  input logic clk_i,
  input logic rst_ni,
  input logic slot_start_i,
  input logic enq_first_i,  // low half written in the first cycle of the slot
  input logic [IcellW-1:0] enq_first_cell_i,
  input logic enq_second_i,  // high half written in the second cycle
  input logic [IcellW-1:0] enq_second_cell_i,
  input logic [WordBits-1:0] enq_word_i,
  input logic deq_valid_i,  // second cycle of the slot only
  input logic deq_late_i,
  input logic [IcellW-1:0] deq_cell_i,
  input logic [VoqW-1:0] deq_voq_i,
  output logic rsp_valid_o,
  output icell_t rsp_o
);
  `include "chb_assert.svh"

  localparam int unsigned MetaBits = $bits(icell_meta_t);

  logic phase;

  assign phase = !slot_start_i;

  // Bank 0 holds the low half of a cell and bank 1 the high half. A dequeue reads its
  // halves in the two cycles that start three cycles after it arrives, in either order.
  logic rd_valid_q;
  logic rd_late_q;
  logic [IcellW-1:0] rd_cell_q;
  logic rd2_valid_q;
  logic rd2_late_q;
  logic [IcellW-1:0] rd2_cell_q;
  logic bank0_req;
  logic bank1_req;
  logic [IcellW-1:0] bank0_addr;
  logic [IcellW-1:0] bank1_addr;
  logic [HalfBits-1:0] bank0_rdata;
  logic [HalfBits-1:0] bank1_rdata;
  logic bank1_rd_now;
  logic bank1_rd_prev;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      rd_late_q   <= 1'b0;
      rd_cell_q   <= '0;
      rd2_valid_q <= 1'b0;
      rd2_late_q  <= 1'b0;
      rd2_cell_q  <= '0;
    end else if (phase) begin
      rd_valid_q  <= deq_valid_i;
      rd_late_q   <= deq_late_i;
      rd_cell_q   <= deq_cell_i;
      rd2_valid_q <= rd_valid_q;
      rd2_late_q  <= rd_late_q;
      rd2_cell_q  <= rd_cell_q;
    end
  end

  assign bank1_rd_now  = rd_valid_q && rd_late_q;
  assign bank1_rd_prev = rd2_valid_q && !rd2_late_q;

  always_comb begin
    if (slot_start_i) begin
      bank0_req  = enq_first_i;
      bank0_addr = enq_first_cell_i;
      bank1_req  = bank1_rd_now || bank1_rd_prev;
      bank1_addr = bank1_rd_now ? rd_cell_q : rd2_cell_q;
    end else begin
      bank0_req  = rd_valid_q;
      bank0_addr = rd_cell_q;
      bank1_req  = enq_second_i;
      bank1_addr = enq_second_cell_i;
    end
  end

  chb_ram_1p #(
    .Words(IngressCells),
    .Width(HalfBits)
  ) u_bank0 (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (bank0_req),
    .we_i   (slot_start_i),
    .addr_i (bank0_addr),
    .wdata_i(enq_word_i[HalfBits-1:0]),
    .rdata_o(bank0_rdata)
  );

  chb_ram_1p #(
    .Words(IngressCells),
    .Width(HalfBits)
  ) u_bank1 (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (bank1_req),
    .we_i   (!slot_start_i),
    .addr_i (bank1_addr),
    .wdata_i(enq_word_i[WordBits-1:HalfBits]),
    .rdata_o(bank1_rdata)
  );

  // DEQUEUE RESPONSE
  // Entries enter at position 1, or 2 for a late arrival, and leave exactly DeqLatency
  // cycles after the dequeue arrived.
  localparam int unsigned RspStages = 4;
  logic [RspStages:1] rsp_valid_q;
  logic [RspStages:1] rsp_late_q;
  logic [RspStages:1][VoqW-1:0] rsp_voq_q;
  logic [HalfBits-1:0] first_half_q;
  // The spare bits of a stored cell are written as zero and never read back.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WordBits-1:0] rsp_word;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_late_q  <= '0;
      rsp_voq_q   <= '0;
    end else begin
      rsp_valid_q[1] <= deq_valid_i && !deq_late_i;
      rsp_valid_q[2] <= rsp_valid_q[1] || (deq_valid_i && deq_late_i);
      rsp_valid_q[RspStages:3] <= rsp_valid_q[RspStages-1:2];
      rsp_late_q[1] <= 1'b0;
      rsp_late_q[2] <= !rsp_valid_q[1];
      rsp_late_q[RspStages:3] <= rsp_late_q[RspStages-1:2];
      rsp_voq_q[1] <= deq_voq_i;
      rsp_voq_q[2] <= rsp_valid_q[1] ? rsp_voq_q[1] : deq_voq_i;
      rsp_voq_q[RspStages:3] <= rsp_voq_q[RspStages-1:2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_q[3]) first_half_q <= rsp_late_q[3] ? bank1_rdata : bank0_rdata;
  end

  assign rsp_word = rsp_late_q[RspStages] ? {first_half_q, bank0_rdata} :
      {bank1_rdata, first_half_q};
  assign rsp_valid_o = rsp_valid_q[RspStages];
  assign rsp_o.voq = rsp_voq_q[RspStages];
  assign rsp_o.meta = rsp_word[PayloadBits+32+:MetaBits];
  assign rsp_o.pcrc = rsp_word[PayloadBits+:32];
  assign rsp_o.payload = rsp_word[PayloadBits-1:0];

  `CHB_ASSERT(a_bank1_one_read, slot_start_i |-> !(bank1_rd_now && bank1_rd_prev))
  `CHB_ASSERT(a_rsp_entry_free, phase |-> !rsp_valid_q[1])
  `CHB_ASSERT(a_second_after_first, enq_second_i |-> $past(enq_first_i))

endmodule
