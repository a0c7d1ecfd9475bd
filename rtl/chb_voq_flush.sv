// Flush request queueing, dequeue fence and splice timing of the VOQ manager.
module chb_voq_flush
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic active_i,
  input logic slot_start_i,
  input logic ph_flush_valid_i,
  input logic [AdapterW-1:0] ph_flush_dest_i,
  input logic sw_flush_valid_i,
  input logic [VoqW-1:0] sw_flush_voq_i,
  input logic [VoqW-1:0] deq_voq_i,
  output logic deq_fenced_o,
  output logic splice_valid_o,
  output logic [VoqW-1:0] splice_voq_o
);
  `include "chb_assert.svh"

  // A flush chosen at a slot start is fenced for 8 cycles and spliced in the fourth slot.
  localparam int unsigned FenceStages = 4;
  localparam int unsigned SpliceStage = 2;

  // SOFTWARE REQUESTS
  logic sw_ready;
  logic sw_valid;
  logic sw_pop;
  logic [VoqW-1:0] sw_voq;
  logic [1:0] sw_count;

  chb_fifo #(
    .T    (logic [VoqW-1:0]),
    .Depth(2)
  ) u_sw_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (sw_flush_valid_i),
    .in_ready_o (sw_ready),
    .in_data_i  (sw_flush_voq_i),
    .out_valid_o(sw_valid),
    .out_ready_i(sw_pop),
    .out_data_o (sw_voq),
    .count_o    (sw_count)
  );

  // PLANE HEALTH REQUESTS
  logic [NumAdapters-1:0] dest_pend_q;
  logic [NumAdapters-1:0] dest_pend_d;
  logic expand_valid_q;
  logic [AdapterW-1:0] expand_dest_q;
  logic [ClassW-1:0] expand_cls_q;
  logic expand_load;
  logic [AdapterW-1:0] first_dest;
  logic expand_take;

  always_comb begin
    first_dest = '0;
    for (int d = NumAdapters - 1; d >= 0; d--) begin
      if (dest_pend_q[d]) first_dest = AdapterW'(d);
    end
  end

  assign expand_load = !expand_valid_q && (dest_pend_q != '0);

  always_comb begin
    dest_pend_d = dest_pend_q;
    if (expand_load) dest_pend_d[first_dest] = 1'b0;
    if (ph_flush_valid_i) dest_pend_d[ph_flush_dest_i] = 1'b1;
  end

  // SELECTION AT A SLOT START
  logic select;
  logic [VoqW-1:0] select_voq;

  assign select = active_i && slot_start_i && (sw_valid || expand_valid_q);
  assign sw_pop = select && sw_valid;
  assign expand_take = select && !sw_valid;
  assign select_voq = sw_valid ? sw_voq : {expand_dest_q, expand_cls_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_pend_q <= '0;
      expand_valid_q <= 1'b0;
      expand_dest_q <= '0;
      expand_cls_q <= '0;
    end else begin
      dest_pend_q <= dest_pend_d;
      if (expand_load) begin
        expand_valid_q <= 1'b1;
        expand_dest_q <= first_dest;
        expand_cls_q <= '0;
      end else if (expand_take) begin
        expand_cls_q <= expand_cls_q + 1'b1;
        if (expand_cls_q == ClassW'(NumClasses - 1)) expand_valid_q <= 1'b0;
      end
    end
  end

  // FENCE PIPELINE
  logic [FenceStages-1:0] fence_valid_q;
  logic [FenceStages-1:0][VoqW-1:0] fence_voq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_valid_q <= '0;
      fence_voq_q <= '0;
    end else if (slot_start_i) begin
      fence_valid_q <= {fence_valid_q[FenceStages-2:0], select};
      fence_voq_q <= {fence_voq_q[FenceStages-2:0], select_voq};
    end
  end

  always_comb begin
    deq_fenced_o = 1'b0;
    for (int s = 0; s < FenceStages; s++) begin
      if (fence_valid_q[s] && fence_voq_q[s] == deq_voq_i) deq_fenced_o = 1'b1;
    end
  end

  assign splice_valid_o = slot_start_i && fence_valid_q[SpliceStage];
  assign splice_voq_o = fence_voq_q[SpliceStage];

  // Software writes arrive at most every second cycle, and each slot start drains one.
  `CHB_ASSERT(a_sw_fifo_room, sw_flush_valid_i |-> sw_ready)
  `CHB_ASSERT_KNOWN(a_ph_known, ph_flush_valid_i)
  `CHB_ASSERT_KNOWN(a_sw_known, sw_flush_valid_i)
  `CHB_COVER(c_fence_hit, deq_fenced_o)
  `CHB_COVER(c_sw_two_waiting, sw_count == 2'd2)

endmodule
