// FIFO held in a RAM, with two output registers so a word pushed into an empty queue shows the next cycle.
module chb_seg_queue #(
  parameter type T = logic,
  parameter int unsigned Depth = 8,
  localparam int unsigned PtrW = $clog2(Depth),
  localparam int unsigned CountW = $clog2(Depth + 3)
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

  // RAM PART
  logic [PtrW-1:0] wr_ptr_q, rd_ptr_q;
  logic [PtrW:0] ram_cnt_q, ram_cnt_d;
  logic rd_pend_q;
  logic ram_wr;
  logic ram_rd;
  logic [Width-1:0] ram_rdata;

  // OUTPUT REGISTERS
  T [1:0] out_q, out_d;
  logic [1:0] out_cnt_q, out_cnt_d;

  logic push;
  logic pop;
  logic bypass;

  assign in_ready_o = ram_cnt_q != (PtrW + 1)'(Depth);
  assign push = in_valid_i && in_ready_o;
  assign out_valid_o = out_cnt_q != '0;
  assign out_data_o = out_q[0];
  assign pop = out_valid_o && out_ready_i;
  assign count_o = CountW'(ram_cnt_q) + CountW'(rd_pend_q) + CountW'(out_cnt_q);

  // Order is kept by letting a push pass the RAM only while the RAM holds nothing, and
  // a read is issued only when its word has a register to land in.
  always_comb begin
    out_d = out_q;
    out_cnt_d = out_cnt_q;
    if (pop) begin
      out_d[0]  = out_q[1];
      out_cnt_d = out_cnt_q - 2'd1;
    end
    if (rd_pend_q) begin
      out_d[out_cnt_d[0]] = T'(ram_rdata);
      out_cnt_d = out_cnt_d + 2'd1;
    end
    bypass = push && ram_cnt_q == '0 && out_cnt_d != 2'd2;
    if (bypass) begin
      out_d[out_cnt_d[0]] = in_data_i;
      out_cnt_d = out_cnt_d + 2'd1;
    end
    ram_wr = push && !bypass;
    ram_rd = ram_cnt_q != '0 && out_cnt_d != 2'd2;
    ram_cnt_d = ram_cnt_q + (PtrW + 1)'(ram_wr) - (PtrW + 1)'(ram_rd);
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

  `CHB_ASSERT(a_out_range, out_cnt_q <= 2'd2)
  `CHB_ASSERT(a_ram_range, ram_cnt_q <= (PtrW + 1)'(Depth))
  `CHB_ASSERT(a_rw_apart, ram_rd && ram_wr |-> rd_ptr_q != wr_ptr_q)
  `CHB_ASSERT(a_out_hold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))

endmodule
