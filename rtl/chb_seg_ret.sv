// Queue of admitted cells given back to the VOQ manager, two in and one out per cycle.
module chb_seg_ret
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [1:0] in_valid_i,
  input adm_ret_t [1:0] in_i,
  output logic room_o,
  output logic out_valid_o,
  output adm_ret_t out_o
);
  `include "chb_assert.svh"

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);

  adm_ret_t [Depth-1:0] mem_q;
  logic [PtrW-1:0] wr_q, rd_q;
  logic [PtrW:0] cnt_q;
  logic pop;

  // Port 1 takes a flush in any cycle, so port 0 is let in only while both fit.
  assign room_o = 32'(cnt_q) + 2 <= Depth;
  assign out_valid_o = (cnt_q != '0);
  assign out_o = mem_q[rd_q];
  assign pop = out_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q <= '0;
      wr_q  <= '0;
      rd_q  <= '0;
      cnt_q <= '0;
    end else begin
      logic [PtrW-1:0] wr;
      logic [  PtrW:0] cnt;
      wr  = wr_q;
      cnt = cnt_q - (PtrW + 1)'(pop);
      for (int p = 0; p < 2; p++) begin
        if (in_valid_i[p]) begin
          mem_q[wr] <= in_i[p];
          wr  = wr + 1'b1;
          cnt = cnt + 1'b1;
        end
      end
      wr_q  <= wr;
      cnt_q <= cnt;
      if (pop) rd_q <= rd_q + 1'b1;
    end
  end

  `CHB_ASSERT(a_push_room, in_valid_i[0] |-> $past(room_o))
  `CHB_ASSERT(a_count_range, 32'(cnt_q) <= Depth)
  `CHB_ASSERT(a_push_cells, in_valid_i[0] |-> in_i[0].cells != '0)

endmodule
