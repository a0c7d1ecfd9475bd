// FIFO held in a RAM, with three output registers so a word pushed into an empty queue shows the next cycle.
module chb_seg_queue #(
  parameter type T = logic,
  parameter int unsigned Depth = 8,
  localparam int unsigned PtrW = $clog2(Depth),
  localparam int unsigned CountW = $clog2(Depth + 4)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic in_valid_i,
  output logic in_ready_o,
  input T in_data_i,
  output logic out_valid_o,
  input logic out_ready_i,
  output T out_data_o,
  output logic [CountW-1:0] count_o
);
  `include "chb_assert.svh"

  localparam int unsigned Width = $bits(T);
  localparam int unsigned OutSlots = 3;

  // RAM PART
  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [PtrW:0] ram_cnt_q, ram_cnt_d;
  logic rd_pend_q;
  logic ram_wr;
  logic ram_rd;
  logic [Width-1:0] ram_rdata;

  // OUTPUT REGISTERS
  T [OutSlots-1:0] out_q, out_d;
  logic [1:0] out_cnt_q, out_cnt_d;

  logic push;
  logic pop;
  logic bypass;
  logic room;

  assign in_ready_o = ram_cnt_q != (PtrW + 1)'(Depth);
  assign push = in_valid_i && in_ready_o;
  assign out_valid_o = out_cnt_q != '0;
  assign out_data_o = out_q[0];
  assign pop = out_valid_o && out_ready_i;
  assign count_o = CountW'(ram_cnt_q) + CountW'(rd_pend_q) + CountW'(out_cnt_q);

  // Order is kept by letting a push pass the RAM only while the RAM holds nothing. A word
  // enters the output registers only where it has room without this cycle's pop, so the
  // pop, which comes late, only shifts the registers. The third register keeps a word
  // ready in every cycle while the RAM is read.
  always_comb begin
    T [OutSlots:0] fill;
    logic [1:0] at;

    room = 32'(out_cnt_q) + 32'(rd_pend_q) < OutSlots;
    bypass = push && ram_cnt_q == '0 && room;
    ram_wr = push && !bypass;
    ram_rd = ram_cnt_q != '0 && room;
    ram_cnt_d = ram_cnt_q + (PtrW + 1)'(ram_wr) - (PtrW + 1)'(ram_rd);

    fill = {T'('0), out_q};
    at = out_cnt_q;
    if (rd_pend_q) begin
      fill[at] = T'(ram_rdata);
      at = at + 2'd1;
    end
    if (bypass) begin
      fill[at] = in_data_i;
      at = at + 2'd1;
    end
    for (int k = 0; k < OutSlots; k++) out_d[k] = pop ? fill[k+1] : fill[k];
    out_cnt_d = at - 2'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_cnt_q <= '0;
      rd_pend_q <= 1'b0;
      out_q <= '0;
      out_cnt_q <= '0;
    end else begin
      if (ram_wr) wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      if (ram_rd) rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      ram_cnt_q <= ram_cnt_d;
      rd_pend_q <= ram_rd;
      out_q <= out_d;
      out_cnt_q <= out_cnt_d;
    end
  end

  chb_ram_1r1w #(
    .Words(Depth),
    .Width(Width)
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (ram_rd),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(ram_rdata),
    .wr_en_i  (ram_wr),
    .wr_addr_i(wr_ptr_q),
    .wr_data_i(Width'(in_data_i))
  );

  `CHB_ASSERT(a_out_range, 32'(out_cnt_q) + 32'(rd_pend_q) <= OutSlots)
  `CHB_ASSERT(a_ram_range, ram_cnt_q <= (PtrW + 1)'(Depth))
  `CHB_ASSERT(a_rw_apart, ram_rd && ram_wr |-> rd_ptr_q != wr_ptr_q)
  `CHB_ASSERT(a_out_hold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))

endmodule
