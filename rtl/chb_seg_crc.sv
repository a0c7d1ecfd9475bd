// Payload CRC-32C of a whole cell, one register stage of chunk terms then their sum.
module chb_seg_crc
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,
  input  logic   in_valid_i,
  input  icell_t in_cell_i,
  output logic   out_valid_o,
  output icell_t out_cell_o,
  output logic   busy_o
);
  `include "chb_assert.svh"

  localparam logic [CrcChunks-1:0][31:0][127:0] CrcMatrix = crc_matrices();
  localparam logic [31:0] CrcOffset = crc_offset();

  logic s1_valid_q;
  icell_t s1_cell_q;
  logic [CrcChunks-1:0][31:0] part_q;

  // CHUNK TERMS
  // Each chunk's share of the CRC is a fixed XOR of its bits, so no term depends on
  // another and the XOR trees stay shallow.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_cell_q <= '0;
      part_q <= '0;
    end else begin
      s1_valid_q <= in_valid_i;
      if (in_valid_i) begin
        s1_cell_q <= in_cell_i;
        for (int k = 0; k < CrcChunks; k++) begin
          logic [127:0] chunk;
          chunk = '0;
          for (int b = 0; b < 128; b++) begin
            if (128 * k + b < PayloadBits) chunk[b] = in_cell_i.payload[128*k+b];
          end
          for (int i = 0; i < 32; i++) part_q[k][i] <= ^(chunk & CrcMatrix[k][i]);
        end
      end
    end
  end

  // SUM
  always_comb begin
    logic [31:0] crc;
    crc = CrcOffset;
    for (int k = 0; k < CrcChunks; k++) crc = crc ^ part_q[k];
    out_valid_o = s1_valid_q;
    out_cell_o = s1_cell_q;
    out_cell_o.pcrc = ~crc;
  end

  assign busy_o = s1_valid_q;

  `CHB_ASSERT_KNOWN(a_valid_known, out_valid_o)

endmodule
