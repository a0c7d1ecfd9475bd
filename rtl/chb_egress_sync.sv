// Credit sync sweep and pending flags of the egress credit scheduler toward the engine.
module chb_egress_sync
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic enable_i,
  input logic [15:0] sync_interval_i,
  input logic [AdapterW:0] src_count_i,
  input logic [NumAdapters-1:0][NumClasses-1:0] unacked_i,
  input logic [NumAdapters-1:0][NumClasses-1:0] held_i,
  input logic grant_valid_i,  // a grant was issued
  input logic [AdapterW-1:0] grant_src_i,
  output logic step_o,  // the sweep flags the classes of step_src_o
  output logic [AdapterW-1:0] step_src_o,
  output logic [NumClasses-1:0] step_mask_o,
  output logic pend_valid_o,
  output logic [AdapterW-1:0] pend_src_o,
  output logic pend_urgent_o
);
  `include "chb_assert.svh"

  localparam int unsigned TimeW = 16;

  logic [TimeW-1:0] sync_cnt_q;
  logic sync_active_q;
  logic [AdapterW-1:0] sync_ptr_q;
  logic sync_start;

  assign step_mask_o = unacked_i[sync_ptr_q] | held_i[sync_ptr_q];
  assign step_src_o = sync_ptr_q;
  assign sync_start = enable_i && (sync_interval_i != '0)
                    && (sync_cnt_q >= sync_interval_i - 16'd1);
  // The sweep yields the pending output to an urgent grant.
  assign step_o = sync_active_q && !grant_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_cnt_q <= '0;
      sync_active_q <= 1'b0;
      sync_ptr_q <= '0;
    end else begin
      sync_cnt_q <= sync_start ? '0 : sync_cnt_q + 1'b1;
      if (sync_start && !sync_active_q) begin
        sync_active_q <= 1'b1;
        sync_ptr_q <= '0;
      end else if (step_o) begin
        if ((AdapterW + 1)'(sync_ptr_q) + 1'b1 >= src_count_i) sync_active_q <= 1'b0;
        sync_ptr_q <= sync_ptr_q + 1'b1;
      end
    end
  end

  // PENDING OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_o <= 1'b0;
      pend_src_o <= '0;
      pend_urgent_o <= 1'b0;
    end else if (grant_valid_i) begin
      pend_valid_o <= 1'b1;
      pend_src_o <= grant_src_i;
      pend_urgent_o <= 1'b1;
    end else begin
      pend_valid_o <= step_o && (step_mask_o != '0);
      pend_src_o <= sync_ptr_q;
      pend_urgent_o <= 1'b0;
    end
  end

  `CHB_ASSERT(a_step_in_range, step_o |-> (AdapterW + 1)'(sync_ptr_q) < src_count_i)
  `CHB_ASSERT_KNOWN(a_pend_valid_known, pend_valid_o)

endmodule
