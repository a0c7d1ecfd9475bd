// Flop FIFO with valid and ready on both sides.
module chb_fifo #(
  parameter type T = logic,
  parameter int unsigned Depth = 2,
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic flush_i,
  input logic in_valid_i,
  output logic in_ready_o,
  input T in_data_i,
  output logic out_valid_o,
  input logic out_ready_i,
  output T out_data_o,
  output logic [PtrW:0] count_o
);
  `include "chb_assert.svh"

  // Packed so that synthesis keeps the entries in flops, whatever their width.
  T [Depth-1:0] mem_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != (PtrW + 1)'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = mem_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      count_q <= count_q + (PtrW + 1)'(push) - (PtrW + 1)'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) mem_q[wr_ptr_q] <= in_data_i;
  end

  `CHB_ASSERT(a_no_underflow, pop |-> count_q != '0)
  `CHB_ASSERT(a_count_range, count_q <= (PtrW + 1)'(Depth))

endmodule
