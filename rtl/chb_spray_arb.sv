// Two-cycle link arbiter: strict class priority, threshold preference, then round robin.
module chb_spray_arb
  import chb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic first_i,
    input logic [PlaneW-1:0] link_i,
    input logic [PlaneW-1:0] next_link_i,
    input logic [NumClasses-1:0][NumAdapters-1:0] req_i,
    input logic [NumClasses-1:0][NumAdapters-1:0] pref_i,
    output logic win_valid_o,
    output logic [AdapterW-1:0] win_dest_o,
    output logic [ClassW-1:0] win_cls_o,
    output logic [NumAdapters-1:0] win_onehot_o,
    input logic win_take_i
);
  `include "chb_assert.svh"

  // CYCLE 1: CLASS AND PREFERENCE
  logic [NumClasses-1:0] any_req;
  logic [NumClasses-1:0] any_pref;
  logic found;
  logic [ClassW-1:0] top_cls;
  logic [NumAdapters-1:0] cand;
  logic cand_valid_q;
  logic [ClassW-1:0] cand_cls_q;
  logic [NumAdapters-1:0] cand_q;
  logic [NumAdapters-1:0] upper;
  logic [NumAdapters-1:0] upper_q;  // candidates at or after the round robin pointer
  logic [NumPlanes-1:0][NumClasses-1:0][AdapterW-1:0] rr_q;  // first destination to consider
  logic [NumClasses-1:0][AdapterW-1:0] rr_link_q;  // pointers of this slot's link

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      any_req[c]  = |req_i[c];
      any_pref[c] = |(req_i[c] & pref_i[c]);
    end
    found   = 1'b0;
    top_cls = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (any_req[c]) begin
        found   = 1'b1;
        top_cls = ClassW'(c);
      end
    end
    cand = any_pref[top_cls] ? (req_i[top_cls] & pref_i[top_cls]) : req_i[top_cls];
    for (int d = 0; d < NumAdapters; d++)
    upper[d] = cand[d] && (AdapterW'(d) >= rr_link_q[top_cls]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_cls_q <= '0;
      cand_q <= '0;
      upper_q <= '0;
    end else if (first_i) begin
      cand_valid_q <= found;
      cand_cls_q <= top_cls;
      cand_q <= cand;
      upper_q <= upper;
    end else begin
      cand_valid_q <= 1'b0;
    end
  end

  // CYCLE 2: ROUND ROBIN OVER DESTINATIONS
  // The one-hot winner comes straight from the lowest-bit select, so the scheduler can
  // apply it to every flow without decoding the index.
  logic [NumAdapters-1:0] chosen;
  logic [NumAdapters-1:0] onehot;

  assign chosen = (upper_q != '0) ? upper_q : cand_q;
  assign onehot = chosen & (~chosen + NumAdapters'(1));

  for (genvar b = 0; b < AdapterW; b++) begin : g_bit
    logic [NumAdapters-1:0] has_bit;
    for (genvar d = 0; d < NumAdapters; d++) begin : g_mask
      assign has_bit[d] = ((d >> b) & 1) != 0;
    end
    assign win_dest_o[b] = |(onehot & has_bit);
  end

  assign win_valid_o = cand_valid_q;
  assign win_cls_o = cand_cls_q;
  assign win_onehot_o = onehot;

  // POINTERS PER LINK AND CLASS
  // A win is written a cycle late, and the pointers of the next link are read in cycle 2,
  // a cycle ahead of their use. The rotation is fixed, so neither is in the loop: the
  // entry a win writes is read again only at that link's next turn.
  logic take_q;
  logic [PlaneW-1:0] take_link_q;
  logic [ClassW-1:0] take_cls_q;
  logic [AdapterW-1:0] take_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      take_link_q <= '0;
      take_cls_q <= '0;
      take_next_q <= '0;
      rr_q <= '0;
      rr_link_q <= '0;
    end else begin
      take_q <= win_take_i;
      if (win_take_i) begin
        take_link_q <= link_i;
        take_cls_q  <= cand_cls_q;
        take_next_q <= win_dest_o + 1'b1;
      end
      if (take_q) rr_q[take_link_q][take_cls_q] <= take_next_q;
      if (!first_i) rr_link_q <= rr_q[next_link_i];
    end
  end

  `CHB_ASSERT(a_win_requested, win_valid_o |-> cand_q[win_dest_o])
  `CHB_ASSERT(a_take_valid, win_take_i |-> win_valid_o)
  `CHB_ASSERT(a_one_cycle, cand_valid_q |=> !cand_valid_q)
  `CHB_ASSERT(a_onehot, win_valid_o |-> $onehot(win_onehot_o))
  `CHB_ASSERT(a_next_link, !first_i |-> next_link_i != link_i)
  `CHB_ASSERT(a_write_before_read, take_q |-> first_i)

endmodule
