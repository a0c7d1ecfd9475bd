// Payload CRC-32C step over one link beat, as fixed XOR matrices of the state and the data.
module chb_link_crc
  import chb_pkg::*;
#(
  localparam int unsigned BeatBytes = BeatBits / 8,
  localparam int unsigned TailBytes = PayloadBytes - (CellBeats - 2) * BeatBytes
) (
  input  logic [        31:0] crc_i,
  input  logic [BeatBits-1:0] data_i,
  output logic [        31:0] full_o,  // after all 16 bytes
  output logic [        31:0] tail_o   // after the payload bytes of the last beat
);
  localparam int unsigned InW = 32 + BeatBits;

  // Column j of a matrix is the step applied to input bit j alone, because the step is
  // linear once the initial value and the final inversion are kept outside it.
  function automatic logic [31:0][InW-1:0] step_matrix(input int unsigned nbytes);
    logic [31:0][InW-1:0] matrix;
    for (int j = 0; j < InW; j++) begin
      logic [31:0] column;
      if (j < 32) column = crc32c_update(32'd1 << j, '0, nbytes);
      else column = crc32c_update('0, BeatBits'(1) << (j - 32), nbytes);
      for (int i = 0; i < 32; i++) matrix[i][j] = column[i];
    end
    return matrix;
  endfunction

  localparam logic [31:0][InW-1:0] FullMatrix = step_matrix(BeatBytes);
  localparam logic [31:0][InW-1:0] TailMatrix = step_matrix(TailBytes);

  logic [InW-1:0] bits;

  assign bits = {data_i, crc_i};

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      full_o[i] = ^(bits & FullMatrix[i]);
      tail_o[i] = ^(bits & TailMatrix[i]);
    end
  end

endmodule
