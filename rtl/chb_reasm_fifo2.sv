// Flop FIFO that takes and gives up to two entries a cycle, lane 0 first.
module chb_reasm_fifo2 #(
  parameter type T = logic,
  parameter int unsigned Depth = 8,
  localparam int unsigned CountW = $clog2(Depth + 1)
) (
  input logic clk_i,
  input logic rst_ni,
  input logic [1:0] push_i,
  input T [1:0] push_data_i,
  output logic [1:0] out_valid_o,
  output T [1:0] out_data_o,
  input logic [1:0] pop_i,
  output logic [CountW-1:0] count_o
);
  `include "chb_assert.svh"

  logic [CountW-1:0] count_q;
  logic [1:0] push_count;
  logic [1:0] pop_count;
  T first_in;

  assign push_count = 2'(push_i[0]) + 2'(push_i[1]);
  assign pop_count = 2'(pop_i[0]) + 2'(pop_i[1]);
  assign first_in = push_i[0] ? push_data_i[0] : push_data_i[1];
  assign count_o = count_q;
  assign out_valid_o = {count_q > CountW'(1), count_q != '0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_q <= '0;
    else count_q <= count_q + CountW'(push_count) - CountW'(pop_count);
  end

  // STORAGE
  // The oldest entry sits in entry 0, so both outputs come straight from registers. Each entry
  // refills from one or two places further on, or from the pushed data.
  T [Depth-1:0] entries;

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    T entry_q;
    logic [CountW:0] from;

    assign from = (CountW + 1)'(i) + (CountW + 1)'(pop_count);

    always_ff @(posedge clk_i) begin
      if (from < (CountW + 1)'(count_q)) begin
        if (pop_count == 2'd1) entry_q <= entries[(i+1)%Depth];
        else if (pop_count == 2'd2) entry_q <= entries[(i+2)%Depth];
      end else if (from == (CountW + 1)'(count_q)) begin
        if (push_count != 2'd0) entry_q <= first_in;
      end else if (from == (CountW + 1)'(count_q) + 1'b1) begin
        if (push_count == 2'd2) entry_q <= push_data_i[1];
      end
    end

    assign entries[i] = entry_q;
  end

  assign out_data_o = {entries[1%Depth], entries[0]};

  `CHB_ASSERT(a_pop_order, pop_i[1] |-> pop_i[0])
  `CHB_ASSERT(a_pop_valid, (pop_count <= 2'(out_valid_o[0]) + 2'(out_valid_o[1])))
  `CHB_ASSERT(a_no_overflow, 32'(count_q) + 32'(push_count) - 32'(pop_count) <= Depth)
  `CHB_ASSERT(a_depth, Depth >= 2)

endmodule
