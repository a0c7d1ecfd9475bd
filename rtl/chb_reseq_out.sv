// Output queue of the resequencer, with the release notice to the egress credit scheduler.
module chb_reseq_out
  import chb_pkg::*;
#(
  parameter  int unsigned Depth = 8,
  localparam int unsigned PtrW  = $clog2(Depth)
) (
  input logic clk_i,
  input logic rst_ni,

  // PUSHES, THE LOOKUP LANE FIRST
  input logic lane_valid_i,
  input rsq_out_t lane_item_i,
  input logic arr_valid_i,
  input rsq_out_t arr_item_i,
  output logic [PtrW:0] count_o,

  // OUTPUT
  output logic out_valid_o,
  input logic out_ready_i,
  output rsq_out_t out_o,
  output logic done_valid_o,
  output seq_done_t done_o,
  output logic [SkipCountW-1:0] skip_count_o  // numbers skipped by the item taken last cycle
);
  `include "chb_assert.svh"

  rsq_out_t [Depth-1:0] mem_q;
  logic [PtrW-1:0] wr_q;
  logic [PtrW-1:0] rd_q;
  logic [PtrW:0] count_q;
  logic pop;
  rsq_out_t head;

  assign head = mem_q[rd_q];
  assign out_valid_o = (count_q != '0);
  assign out_o = head;
  assign pop = out_valid_o && out_ready_i;
  assign count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
    end else begin
      wr_q <= wr_q + PtrW'(lane_valid_i) + PtrW'(arr_valid_i);
      rd_q <= rd_q + PtrW'(pop);
      count_q <= count_q + (PtrW + 1)'(lane_valid_i) + (PtrW + 1)'(arr_valid_i) - (PtrW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_valid_i) mem_q[wr_q] <= lane_item_i;
    if (arr_valid_i) mem_q[wr_q+PtrW'(lane_valid_i)] <= arr_item_i;
  end

  // RELEASE NOTICE
  assign done_valid_o = pop && (head.kind != RsqDrop);
  assign done_o = '{ctx: head.ctx, skipped: (head.kind == RsqGap), credit_cum: head.credit_cum};

  // SKIP COUNT
  logic [SkipCountW-1:0] skip_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) skip_count_q <= '0;
    else if (pop && head.kind == RsqGap) skip_count_q <= SkipCountW'(head.credit_cum) + 1'b1;
    else skip_count_q <= '0;
  end

  assign skip_count_o = skip_count_q;

  `CHB_ASSERT(a_gap_run, out_valid_o && head.kind == RsqGap |-> head.credit_cum < SeqWindow)
  `CHB_ASSERT(a_out_hold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `CHB_ASSERT(a_no_overflow, 32'(count_q) + 32'(lane_valid_i) + 32'(arr_valid_i) <= Depth)
  `CHB_ASSERT_KNOWN(a_out_valid_known, out_valid_o)
  `CHB_ASSERT_KNOWN(a_done_valid_known, done_valid_o)

endmodule
