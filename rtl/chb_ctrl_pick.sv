// First set request at or after a start index, wrapping around to index 0.
module chb_ctrl_pick #(
  parameter  int unsigned Width = 8,
  localparam int unsigned IdxW  = (Width > 1) ? $clog2(Width) : 1
) (
  input logic [Width-1:0] req_i,
  input logic [IdxW-1:0] start_i,
  output logic valid_o,
  output logic [IdxW-1:0] index_o
);

  logic [Width-1:0] above;
  logic [Width-1:0] from_start;
  logic [Width-1:0] chosen;
  logic [Width-1:0] lowest;

  // START MASK
  always_comb begin
    for (int i = 0; i < Width; i++) above[i] = (IdxW'(i) >= start_i);
  end

  assign from_start = req_i & above;
  assign chosen = (from_start != '0) ? from_start : req_i;

  // Lowest set bit by two's complement, which synthesis builds as a prefix tree.
  assign lowest = chosen & (~chosen + Width'(1));

  // ONE-HOT TO INDEX
  for (genvar b = 0; b < IdxW; b++) begin : g_bit
    logic [Width-1:0] has_bit;
    for (genvar i = 0; i < Width; i++) begin : g_mask
      assign has_bit[i] = ((i >> b) & 1) != 0;
    end
    assign index_o[b] = |(lowest & has_bit);
  end

  assign valid_o = (req_i != '0);

endmodule
