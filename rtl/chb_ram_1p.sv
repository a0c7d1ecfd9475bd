// One-port RAM wrapper with one cycle of read latency.
module chb_ram_1p #(
  parameter int unsigned Words = 256,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic req_i,
  input logic we_i,
  input logic [AddrW-1:0] addr_i,
  input logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);
  `include "chb_assert.svh"

  logic [Width-1:0] mem_q[Words];
  logic [Width-1:0] rdata_q;

  // Contents are never reset, so every user keeps its own valid state.
  always_ff @(posedge clk_i) begin
    if (req_i && we_i) mem_q[addr_i] <= wdata_i;
    if (req_i && !we_i) rdata_q <= mem_q[addr_i];
  end

  assign rdata_o = rdata_q;

  `CHB_ASSERT(a_addr_range, req_i |-> 32'(addr_i) < Words)
  `CHB_ASSERT_KNOWN(a_req_known, req_i)

endmodule
