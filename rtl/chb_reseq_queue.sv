// RAM-backed FIFO of resequencer work, one push a cycle and one pop every other cycle.
module chb_reseq_queue #(
    parameter  int unsigned Depth = 2048,
    parameter  int unsigned Width = 16,
    localparam int unsigned PtrW  = (Depth > 1) ? $clog2(Depth) : 1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic push_i,
  input logic [Width-1:0] push_data_i,
  output logic head_valid_o,
  output logic [Width-1:0] head_o,
  input logic pop_i
);
  `include "chb_assert.svh"

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW:0] ram_count_q;  // entries in the RAM not yet read
  logic [PtrW:0] count_q;
  logic reading_q;
  logic head_valid_q;
  logic [Width-1:0] head_q;
  logic [Width-1:0] ram_rd_data;
  logic head_free;
  logic direct;
  logic rd_en;

  // The head is refilled from the RAM with one cycle of read latency, or written directly
  // when nothing older waits.
  assign head_free = !head_valid_q || pop_i;
  assign direct = push_i && head_free && !reading_q && (ram_count_q == '0);
  assign rd_en = head_free && !reading_q && (ram_count_q != '0);

  // RAM
  chb_ram_1r1w #(
    .Words(Depth),
    .Width(Width)
  ) u_ram (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_ptr_q),
    .rd_data_o(ram_rd_data),
    .wr_en_i  (push_i && !direct),
    .wr_addr_i(wr_ptr_q),
    .wr_data_i(push_data_i)
  );

  // POINTERS AND HEAD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      count_q <= '0;
      reading_q <= 1'b0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_i && !direct) wr_ptr_q <= (wr_ptr_q == PtrW'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      if (rd_en) rd_ptr_q <= (rd_ptr_q == PtrW'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + (PtrW + 1)'(push_i && !direct) - (PtrW + 1)'(rd_en);
      count_q <= count_q + (PtrW + 1)'(push_i) - (PtrW + 1)'(pop_i);
      reading_q <= rd_en;
      if (reading_q || direct) head_valid_q <= 1'b1;
      else if (pop_i) head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reading_q) head_q <= ram_rd_data;
    else if (direct) head_q <= push_data_i;
  end

  assign head_valid_o = head_valid_q;
  assign head_o = head_q;

  // ASSERTIONS
  `CHB_ASSERT(a_no_overflow, push_i |-> (count_q < (PtrW + 1)'(Depth)) || pop_i)
  `CHB_ASSERT(a_pop_valid, pop_i |-> head_valid_q)
  `CHB_ASSERT(a_refill_free, reading_q |-> !head_valid_q)
  `CHB_ASSERT(a_count_split,
              count_q == ram_count_q + (PtrW + 1)'(reading_q) + (PtrW + 1)'(head_valid_q))

endmodule
