// Oldest open packet of the egress buffer, the only one granted below the low-buffer watermark.
module chb_egress_focus
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // OPEN PACKETS FROM THE REASSEMBLER
  input logic open_valid_i,
  input open_upd_t open_i,

  // FOCUS
  output logic focus_valid_o,
  output logic [CtxW-1:0] focus_ctx_o,
  output logic [31:0] focus_limit_o,  // grant bytes that take in the packet's last cell
  output logic [NumAdapters-1:0] src_open_o  // sources with an open packet
);
  `include "chb_assert.svh"

  // INPUT STAGE
  logic upd_valid_q;
  logic [CtxW-1:0] upd_ctx_q;
  logic upd_open_q;
  logic [31:0] upd_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= 1'b0;
      upd_ctx_q <= '0;
      upd_open_q <= 1'b0;
      upd_limit_q <= '0;
    end else begin
      upd_valid_q <= open_valid_i;
      upd_ctx_q <= open_i.ctx;
      upd_open_q <= open_i.open;
      upd_limit_q <= open_i.credit_cum + 32'(open_i.remaining) + 32'(PayloadBytes);
    end
  end

  // AGE QUEUE
  // A context is queued once, when it opens a packet while not queued. It keeps its place
  // when its packet ends and another opens before it reaches the head. At the head it is
  // popped when it has no open packet or its open packet changes, and a new one is queued
  // again behind the others, so one busy context cannot hold the focus.
  logic [NumContexts-1:0] open_q;
  logic [NumContexts-1:0] queued_q;
  logic head_valid;
  logic [CtxW-1:0] head;
  logic head_open;
  logic upd_on_head;
  logic pop;
  logic push;

  assign head_open = open_q[head];
  assign upd_on_head = upd_valid_q && head_valid && (upd_ctx_q == head);
  assign pop = head_valid && (!head_open || upd_on_head);
  assign push = upd_valid_q && upd_open_q && (!queued_q[upd_ctx_q] || upd_on_head);

  chb_reseq_queue #(
    .Depth(NumContexts),
    .Width(CtxW)
  ) u_age (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (push),
    .push_data_i (upd_ctx_q),
    .head_valid_o(head_valid),
    .head_o      (head),
    .pop_i       (pop)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      queued_q <= '0;
    end else begin
      if (pop) queued_q[head] <= 1'b0;
      if (push) queued_q[upd_ctx_q] <= 1'b1;
      if (upd_valid_q) open_q[upd_ctx_q] <= upd_open_q;
    end
  end

  // OPEN PACKETS BY SOURCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_open_o <= '0;
    end else begin
      for (int s = 0; s < NumAdapters; s++) begin
        src_open_o[s] <= |open_q[s*NumClasses+:NumClasses];
      end
    end
  end

  // LIMITS
  // The limit of the head is read every cycle. A read that meets a write of its own
  // context is never used, because such a write also pops the head.
  logic focus_valid_q;
  logic [CtxW-1:0] focus_ctx_q;

  chb_ram_1r1w #(
    .Words(NumContexts),
    .Width(32)
  ) u_limit (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_en_i  (head_valid),
    .rd_addr_i(head),
    .rd_data_o(focus_limit_o),
    .wr_en_i  (upd_valid_q && upd_open_q),
    .wr_addr_i(upd_ctx_q),
    .wr_data_i(upd_limit_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      focus_valid_q <= 1'b0;
      focus_ctx_q   <= '0;
    end else begin
      focus_valid_q <= head_valid && head_open && !upd_on_head;
      focus_ctx_q   <= head;
    end
  end

  // An update of the focus context in flight ends the focus at once.
  assign focus_valid_o = focus_valid_q && !(upd_valid_q && upd_ctx_q == focus_ctx_q);
  assign focus_ctx_o = focus_ctx_q;

  `CHB_ASSERT(a_queued_once, push |-> !queued_q[upd_ctx_q] || upd_on_head)
  `CHB_ASSERT(a_head_queued, head_valid |-> queued_q[head])
  `CHB_ASSERT(a_open_is_queued, upd_valid_q && upd_open_q |=> queued_q[$past(upd_ctx_q)])
  `CHB_ASSERT_KNOWN(a_open_valid_known, open_valid_i)
  `CHB_COVER(c_focus_moves, pop && upd_on_head && push)
  `CHB_COVER(c_stale_head, pop && !head_open)

endmodule
