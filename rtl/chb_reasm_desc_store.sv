// Cell descriptors and the free list of their handles.
module chb_reasm_desc_store
  import chb_pkg::*;
  import chb_reasm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // HANDLE ALLOCATION AND WRITE
  output logic handle_valid_o,
  output logic [HandleW-1:0] handle_o,
  input logic handle_pop_i,
  input logic wr_en_i,
  input logic [HandleW-1:0] wr_handle_i,
  input cell_desc_t wr_desc_i,

  // READ AND FREE
  input logic rd_en_i,
  input logic [HandleW-1:0] rd_handle_i,
  output cell_desc_t rd_desc_o,
  input logic free_i,
  input logic [HandleW-1:0] free_handle_i
);
  `include "chb_assert.svh"

  logic [$clog2(CellHandles+1)-1:0] free_count;

  chb_reasm_free_list #(
    .Entries(CellHandles)
  ) u_handles (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .head_valid_o(handle_valid_o),
    .head_id_o   (handle_o),
    .pop_i       (handle_pop_i),
    .push_i      (free_i),
    .push_id_i   (free_handle_i),
    .count_o     (free_count)
  );

  chb_ram_1r1w #(
    .Words(CellHandles),
    .Width($bits(cell_desc_t))
  ) u_desc (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (rd_en_i),
    .rd_addr_i(rd_handle_i),
    .rd_data_o(rd_desc_o),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(wr_handle_i),
    .wr_data_i(wr_desc_i)
  );

  // A handle is written once between its allocation and its release.
  `CHB_ASSERT(a_free_count, 32'(free_count) <= CellHandles)
  `CHB_ASSERT(a_no_same_cycle, !(wr_en_i && rd_en_i && wr_handle_i == rd_handle_i))

endmodule
