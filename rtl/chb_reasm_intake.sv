// Intake queue of resequencer items in front of rebuild, deep enough that it never refuses a handle.
module chb_reasm_intake
  import chb_pkg::*;
#(
  parameter  int unsigned Depth = CellHandles + NumContexts,
  localparam int unsigned PtrW  = $clog2(Depth),
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,

  // RESEQUENCER SIDE
  input logic in_valid_i,
  output logic in_ready_o,
  input rsq_out_t in_i,

  // REBUILD SIDE
  output logic out_valid_o,
  input logic out_ready_i,
  output rsq_out_t out_o
);
  `include "chb_assert.svh"

  localparam int unsigned HeadDepth = 4;
  localparam int unsigned HeadW = 2;
  localparam int unsigned HeadCountW = 3;

  logic push;
  logic pop;
  logic direct;
  logic rd_en;
  logic rd_pending_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] ram_count_q;
  logic [CountW-1:0] count_q;
  logic ready_q;
  rsq_out_t ram_rd_data;

  // HEAD BUFFER
  // Items leave from four flops. The RAM refills them one read a cycle, which keeps a pop
  // every cycle going with its one cycle of read latency.
  rsq_out_t [HeadDepth-1:0] head_q;
  logic [HeadW-1:0] head_rd_q;
  logic [HeadW-1:0] head_wr_q;
  logic [HeadCountW-1:0] head_count_q;
  logic head_fill;

  assign push = in_valid_i && in_ready_o;
  assign out_valid_o = (head_count_q != '0);
  assign out_o = head_q[head_rd_q];
  assign pop = out_valid_o && out_ready_i;

  // An item goes straight to the head buffer only when nothing older is in the RAM or on its
  // way out of it, and the buffer has room without counting this cycle's pop.
  assign direct = push && (ram_count_q == '0) && !rd_pending_q &&
      (head_count_q < HeadCountW'(HeadDepth));
  assign rd_en = (ram_count_q != '0) &&
      (32'(head_count_q) + 32'(rd_pending_q) < HeadDepth);
  assign head_fill = direct || rd_pending_q;

  // RAM
  chb_ram_1r1w #(
    .Words(Depth),
    .Width($bits(rsq_out_t))
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(ram_rd_data),
    .wr_en_i  (push && !direct),
    .wr_addr_i(wr_ptr_q),
    .wr_data_i(in_i)
  );

  // POINTERS AND COUNTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      count_q <= '0;
      rd_pending_q <= 1'b0;
      head_rd_q <= '0;
      head_wr_q <= '0;
      head_count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      if (push && !direct) wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      if (rd_en) rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + CountW'(push && !direct) - CountW'(rd_en);
      count_q <= count_q + CountW'(push) - CountW'(pop);
      rd_pending_q <= rd_en;
      head_rd_q <= head_rd_q + HeadW'(pop);
      head_wr_q <= head_wr_q + HeadW'(head_fill);
      head_count_q <= head_count_q + HeadCountW'(head_fill) - HeadCountW'(pop);
      // Ready is registered, so it leaves room for the item taken in the cycle it falls.
      ready_q <= enable_i && (count_q + CountW'(push) - CountW'(pop) < CountW'(Depth - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_pending_q) head_q[head_wr_q] <= ram_rd_data;
    else if (direct) head_q[head_wr_q] <= in_i;
  end

  assign in_ready_o = ready_q;

  // ASSERTIONS
  `CHB_ASSERT(a_no_overflow, push |-> count_q < CountW'(Depth) || pop)
  `CHB_ASSERT(a_head_room, head_fill |-> head_count_q < HeadCountW'(HeadDepth) || pop)
  `CHB_ASSERT(a_one_fill, !(direct && rd_pending_q))
  `CHB_ASSERT(a_count_split,
              count_q == ram_count_q + CountW'(rd_pending_q) + CountW'(head_count_q))
  `CHB_ASSERT(a_out_hold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `CHB_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `CHB_ASSERT_KNOWN(a_in_ready_known, in_ready_o)

endmodule
