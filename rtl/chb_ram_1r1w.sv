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

`ifdef CHB_MACROS
  localparam bit UseMacro = (Words * Width) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // MACRO TILES
    // Register-file tiles of 128 words by 64 bits; spare bits are tied off.
    localparam int unsigned TileWords = 128;
    localparam int unsigned TileAddrW = 7;
    localparam int unsigned Rows = (Words + TileWords - 1) / TileWords;
    localparam int unsigned Cols = (Width + 63) / 64;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Rows-1:0][Cols*64-1:0] tile_rdata;
    logic [Cols*64-1:0] wdata_wide;
    logic [RowW-1:0] rd_row;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row_q;

    assign wdata_wide = (Cols * 64)'(wr_data_i);
    assign rd_row = (Rows > 1) ? RowW'(rd_addr_i >> TileAddrW) : '0;
    assign wr_row = (Rows > 1) ? RowW'(wr_addr_i >> TileAddrW) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) rd_row_q <= '0;
      else if (rd_en_i) rd_row_q <= rd_row;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_128x64 u_tile (
          .rclk     (clk_i),
          .ren_in   (rd_en_i && (rd_row == RowW'(r))),
          .raddr_in (TileAddrW'(rd_addr_i)),
          .rdata_out(tile_rdata[r][64*c+:64]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i && (wr_row == RowW'(r))),
          .waddr_in (TileAddrW'(wr_addr_i)),
          .wdata_in (wdata_wide[64*c+:64]),
          .wmask_in ({64{1'b1}})
        );
      end
    end

    // The row count need not be a power of two, so the rows are read through a select.
    logic [Cols*64-1:0] row_rdata;

    always_comb begin
      row_rdata = '0;
      for (int r = 0; r < Rows; r++) begin
        if (rd_row_q == RowW'(r)) row_rdata = tile_rdata[r];
      end
    end

    assign rd_data_o = Width'(row_rdata);
  end else begin : g_flops
    // FLOP ARRAY
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] rd_data_q;
    logic [Width-1:0] rd_word;

    // A depth that is not a power of two is read through a select over its words, so an
    // address past the last word reads zero instead of leaving the array.
    if ((1 << AddrW) == Words) begin : g_pow2
      assign rd_word = mem_q[rd_addr_i];
    end else begin : g_select
      always_comb begin
        rd_word = '0;
        for (int w = 0; w < Words; w++) begin
          if (rd_addr_i == AddrW'(w)) rd_word = mem_q[w];
        end
      end
    end

    // A read of the address written in the same cycle returns the old data.
    always_ff @(posedge clk_i) begin
      if (wr_en_i) mem_q[wr_addr_i] <= wr_data_i;
      if (rd_en_i) rd_data_q <= rd_word;
    end

    assign rd_data_o = rd_data_q;
  end

  `CHB_ASSERT(a_rd_range, rd_en_i |-> 32'(rd_addr_i) < Words)
  `CHB_ASSERT(a_wr_range, wr_en_i |-> 32'(wr_addr_i) < Words)

endmodule
