// Two-port RAM wrapper, one read and one write port, one cycle of read latency.
module chb_ram_1r1w #(
  parameter int unsigned Words = 256,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic rd_en_i,
  input logic [AddrW-1:0] rd_addr_i,
  output logic [Width-1:0] rd_data_o,
  input logic wr_en_i,
  input logic [AddrW-1:0] wr_addr_i,
  input logic [Width-1:0] wr_data_i
);
  `include "chb_assert.svh"

  logic [Width-1:0] mem_q[Words];
  logic [Width-1:0] rd_data_q;

  // A read of the address written in the same cycle returns the old data.
  always_ff @(posedge clk_i) begin
    if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
    if (rd_en_i) rd_data_q <= mem_q[rd_addr_i];
  end

  assign rd_data_o = rd_data_q;

  `CHB_ASSERT(a_rd_range, rd_en_i |-> 32'(rd_addr_i) < Words)
  `CHB_ASSERT(a_wr_range, wr_en_i |-> 32'(wr_addr_i) < Words)

endmodule
