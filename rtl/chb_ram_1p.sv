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

`ifdef CHB_MACROS
  localparam bit UseMacro = (Words * Width) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // MACRO TILES
    // Arrays of 32 bits or less take 256x32 tiles. Wider ones take tiles of 256 words
    // (64 for small arrays) by 256 bits, with their spare bits tied off.
    localparam bit Narrow = Width <= 32;
    localparam int unsigned TileWords = (Narrow || Words >= 256) ? 256 : 64;
    localparam int unsigned TileWidth = Narrow ? 32 : 256;
    localparam int unsigned TileAddrW = $clog2(TileWords);
    localparam int unsigned Rows = (Words + TileWords - 1) / TileWords;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Rows-1:0][Cols*TileWidth-1:0] tile_rdata;
    logic [Cols*TileWidth-1:0] wdata_wide;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;

    assign wdata_wide = (Cols * TileWidth)'(wdata_i);
    assign row = (Rows > 1) ? RowW'(addr_i >> TileAddrW) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) row_q <= '0;
      else if (req_i && !we_i) row_q <= row;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Narrow) begin : g_256x32
          fakeram7_256x32 u_tile (
            .clk    (clk_i),
            .ce_in  (req_i && (row == RowW'(r))),
            .we_in  (we_i),
            .addr_in(TileAddrW'(addr_i)),
            .wd_in  (wdata_wide[TileWidth*c+:TileWidth]),
            .rd_out (tile_rdata[r][TileWidth*c+:TileWidth])
          );
        end else if (TileWords == 256) begin : g_256
          fakeram7_256x256 u_tile (
            .clk    (clk_i),
            .ce_in  (req_i && (row == RowW'(r))),
            .we_in  (we_i),
            .addr_in(TileAddrW'(addr_i)),
            .wd_in  (wdata_wide[TileWidth*c+:TileWidth]),
            .rd_out (tile_rdata[r][TileWidth*c+:TileWidth])
          );
        end else begin : g_64
          fakeram7_64x256 u_tile (
            .clk    (clk_i),
            .ce_in  (req_i && (row == RowW'(r))),
            .we_in  (we_i),
            .addr_in(TileAddrW'(addr_i)),
            .wd_in  (wdata_wide[TileWidth*c+:TileWidth]),
            .rd_out (tile_rdata[r][TileWidth*c+:TileWidth])
          );
        end
      end
    end

    assign rdata_o = Width'(tile_rdata[row_q]);
  end else begin : g_flops
    // FLOP ARRAY
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] rdata_q;

    // Contents are never reset, so every user keeps its own valid state.
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
      if (req_i && !we_i) rdata_q <= mem_q[addr_i];
    end

    assign rdata_o = rdata_q;
  end

  `CHB_ASSERT(a_addr_range, req_i |-> 32'(addr_i) < Words)
  `CHB_ASSERT_KNOWN(a_req_known, req_i)

endmodule
