// Free list of the segmenter's cell buffers, up to three taken and two given back per cycle.
module chb_seg_free
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  output logic [2:0][BufW-1:0] next_o,  // the next free buffers, in order
  output logic [$clog2(NumBufs+1)-1:0] count_o,
  input logic [1:0] take_i,  // taken from next_o this cycle
  input logic [1:0] put_valid_i,
  input logic [1:0][BufW-1:0] put_i
);
  `include "chb_assert.svh"

  localparam int unsigned FreeW = $clog2(NumBufs + 1);

  logic [NumBufs-1:0][BufW-1:0] list_q;
  logic [BufW-1:0] rd_q, wr_q;
  logic [FreeW-1:0] count_q;

  function automatic logic [BufW-1:0] next_index(logic [BufW-1:0] index, logic [1:0] step);
    logic [BufW:0] sum;
    sum = (BufW + 1)'(index) + (BufW + 1)'(step);
    if (sum >= (BufW + 1)'(NumBufs)) sum = sum - (BufW + 1)'(NumBufs);
    return BufW'(sum);
  endfunction

  // The guard keeps the read inside the list, whose depth need not be a power of two. It
  // changes no value, because the index never passes the last entry (a_rd_range).
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      logic [BufW-1:0] index;
      index = next_index(rd_q, 2'(k));
      next_o[k] = (32'(index) < NumBufs) ? list_q[index] : '0;
    end
  end

  assign count_o = count_q;

  // Every buffer starts free, so the list starts full.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NumBufs; b++) list_q[b] <= BufW'(b);
      rd_q <= '0;
      wr_q <= '0;
      count_q <= FreeW'(NumBufs);
    end else begin
      rd_q <= next_index(rd_q, take_i);
      count_q <= count_q - FreeW'(take_i) + FreeW'(put_valid_i[0]) + FreeW'(put_valid_i[1]);
      if (put_valid_i[0]) list_q[wr_q] <= put_i[0];
      if (put_valid_i[1]) list_q[next_index(wr_q, 2'(put_valid_i[0]))] <= put_i[1];
      wr_q <= next_index(wr_q, 2'(put_valid_i[0]) + 2'(put_valid_i[1]));
    end
  end

  `CHB_ASSERT(a_count_range, 32'(count_q) <= NumBufs)
  `CHB_ASSERT(a_take_free, FreeW'(take_i) <= count_q)
  `CHB_ASSERT(a_rd_range, 32'(rd_q) < NumBufs)
  `CHB_ASSERT(a_wr_range, 32'(wr_q) < NumBufs)

`ifndef SYNTHESIS
  // A buffer is given back only while it is taken, so the list never holds it twice.
  logic [NumBufs-1:0] free_check_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_check_q <= '1;
    end else begin
      for (int k = 0; k < 3; k++) begin
        if (2'(k) < take_i) free_check_q[next_o[k]] <= 1'b0;
      end
      for (int p = 0; p < 2; p++) begin
        if (put_valid_i[p]) free_check_q[put_i[p]] <= 1'b1;
      end
    end
  end
  `CHB_ASSERT(a_free_count, $countones(free_check_q) == 32'(count_q))
  `CHB_ASSERT(a_put_taken, put_valid_i[0] |-> !free_check_q[put_i[0]])
  `CHB_ASSERT(a_put_taken_1, put_valid_i[1] |-> !free_check_q[put_i[1]])
  `CHB_ASSERT(a_put_apart, put_valid_i == 2'b11 |-> put_i[0] != put_i[1])
`endif

endmodule
