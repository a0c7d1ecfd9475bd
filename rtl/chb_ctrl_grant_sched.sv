// Grant decision of the egress credit scheduler: pacing, class order and source round robin.
module chb_ctrl_grant_sched
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [NumClasses-1:0] class_strict_i,
  input logic [NumClasses-1:0][7:0] class_weight_i,
  input logic [NumPorts-1:0][13:0] port_rate_i,  // 1/64 byte per cycle
  input logic [NumPorts-1:0] pause_i,
  input logic [NumVoqs-1:0] wants_i,  // indexed by context {src, cls}
  input logic [NumAdapters-1:0] src_ok_i,
  input logic buffer_ok_i,
  input logic focus_only_i,  // below the low-buffer watermark
  input logic focus_valid_i,
  input logic [CtxW-1:0] focus_ctx_i,
  output logic req_valid_o,
  output logic [CtxW-1:0] req_ctx_o,
  input logic req_take_i,  // request enters the scheduler lane
  input logic done_valid_i,  // request left the lane, granted or cancelled
  input logic done_granted_i
);
  `include "chb_assert.svh"

  localparam int unsigned TokenW = 21;
  localparam int signed GrantCost = GrantBytes * 64;  // port rates are in 1/64 byte per cycle
  localparam int unsigned RateW = 18;
  localparam int unsigned SettleCycles = 2;

  typedef enum logic [1:0] {
    Idle,
    Asking,
    InLane,
    Settle
  } state_e;

  state_e state_q;
  logic [1:0] settle_q;
  logic [ClassW-1:0] req_cls_q;
  logic [AdapterW-1:0] req_src_q;
  logic req_new_round_q;
  logic req_strict_q;

  // PACING
  // The sum of the rates of the ports not paused is built over three registers: the rate
  // of each port with its pause, sums of four ports, and the total. A pause or a rate
  // change reaches the pacing three cycles later.
  localparam int unsigned QuarterW = 16;
  localparam int unsigned Quarters = NumPorts / 4;

  logic [NumPorts-1:0][13:0] port_rate_q;
  logic [Quarters-1:0][QuarterW-1:0] quarter_q;
  logic [RateW-1:0] rate_sum_q;
  logic [RateW-1:0] rate_sum;
  logic signed [TokenW-1:0] tokens_q;
  logic signed [TokenW-1:0] tokens_sum;
  logic commit;

  assign commit = done_valid_i && done_granted_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_rate_q <= '0;
      quarter_q   <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        port_rate_q[p] <= pause_i[p] ? '0 : port_rate_i[p];
      end
      for (int q = 0; q < Quarters; q++) begin
        quarter_q[q] <= QuarterW'(port_rate_q[4*q]) + QuarterW'(port_rate_q[4*q+1])
                      + QuarterW'(port_rate_q[4*q+2]) + QuarterW'(port_rate_q[4*q+3]);
      end
    end
  end

  always_comb begin
    rate_sum = '0;
    for (int q = 0; q < Quarters; q++) rate_sum = rate_sum + RateW'(quarter_q[q]);
  end

  assign tokens_sum = tokens_q + TokenW'(signed'({1'b0, rate_sum_q}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_sum_q <= '0;
      tokens_q   <= '0;
    end else begin
      rate_sum_q <= rate_sum;
      // One grant of burst is kept when the scheduler has nothing to grant.
      tokens_q <= ((tokens_sum > TokenW'(GrantCost)) ? TokenW'(GrantCost) : tokens_sum)
                - (commit ? TokenW'(GrantCost) : '0);
    end
  end

  // CANDIDATES PER CLASS
  // The class choice reads the candidates of the previous cycle, which keeps the reduction
  // over all sources out of the source pick. A class found empty by then only costs a cycle.
  logic [NumClasses-1:0][NumAdapters-1:0] grantable;
  logic [NumClasses-1:0] class_any_q;
  logic [NumClasses-1:0] class_any;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int s = 0; s < NumAdapters; s++) begin
        grantable[c][s] = wants_i[s*NumClasses+c] && src_ok_i[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) class_any_q <= '0;
    else for (int c = 0; c < NumClasses; c++) class_any_q[c] <= grantable[c] != '0;
  end

  assign class_any = class_any_q;

  // CLASS CHOICE
  logic [NumClasses-1:0][7:0] deficit_q;
  logic [ClassW-1:0] dwrr_cur_q;
  logic [NumClasses-1:0] strict_any;
  logic [NumClasses-1:0] shared_any;
  logic strict_found;
  logic [ClassW-1:0] strict_cls;
  logic next_found;
  logic [ClassW-1:0] next_cls;
  logic pick_found;
  logic [ClassW-1:0] pick_cls;
  logic pick_new_round;
  logic pick_strict;

  // The strict classes are taken into a register, since the class choice and the source
  // pick behind it leave no room for a port's budget. A change applies a cycle later.
  logic [NumClasses-1:0] class_strict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) class_strict_q <= '0;
    else class_strict_q <= class_strict_i;
  end

  assign strict_any = class_any & class_strict_q;
  assign shared_any = class_any & ~class_strict_q;

  // Higher class numbers go first among the strict classes.
  always_comb begin
    strict_found = 1'b0;
    strict_cls   = '0;
    for (int c = 0; c < NumClasses; c++) begin
      if (strict_any[c]) begin
        strict_found = 1'b1;
        strict_cls   = ClassW'(c);
      end
    end
  end

  chb_ctrl_pick #(
    .Width(NumClasses)
  ) u_class_pick (
    .req_i  (shared_any),
    .start_i(dwrr_cur_q + 1'b1),
    .valid_o(next_found),
    .index_o(next_cls)
  );

  // Below the watermark the focus alone is asked for, and its grants leave the DWRR
  // deficits alone.
  always_comb begin
    pick_found = 1'b0;
    pick_cls = '0;
    pick_new_round = 1'b0;
    pick_strict = 1'b0;
    if (focus_only_i) begin
      pick_found  = focus_valid_i;
      pick_cls    = focus_ctx_i[ClassW-1:0];
      pick_strict = 1'b1;
    end else if (strict_found) begin
      pick_found  = 1'b1;
      pick_cls    = strict_cls;
      pick_strict = 1'b1;
    end else if (shared_any[dwrr_cur_q] && deficit_q[dwrr_cur_q] != '0) begin
      pick_found = 1'b1;
      pick_cls   = dwrr_cur_q;
    end else if (next_found) begin
      pick_found = 1'b1;
      pick_cls = next_cls;
      pick_new_round = 1'b1;
    end
  end

  // SOURCE CHOICE
  // Each class has its own round robin over its sources, so the pick runs beside the
  // class choice, which then selects one result. In series the two did not meet the clock
  // after layout.
  logic [NumClasses-1:0][AdapterW-1:0] rr_q;
  logic [NumClasses-1:0] class_src_found;
  logic [NumClasses-1:0][AdapterW-1:0] class_src_pick;
  logic [AdapterW-1:0] focus_src;
  logic src_found;
  logic [AdapterW-1:0] src_pick;

  for (genvar c = 0; c < NumClasses; c++) begin : g_src_pick
    chb_ctrl_pick #(
      .Width(NumAdapters)
    ) u_src_pick (
      .req_i  (grantable[c]),
      .start_i(rr_q[c] + 1'b1),
      .valid_o(class_src_found[c]),
      .index_o(class_src_pick[c])
    );
  end

  assign focus_src = focus_ctx_i[CtxW-1:ClassW];
  assign src_found = focus_only_i ? grantable[pick_cls][focus_src] : class_src_found[pick_cls];
  assign src_pick  = focus_only_i ? focus_src : class_src_pick[pick_cls];

  // REQUEST
  logic decide;

  assign decide = (state_q == Idle) && pick_found && src_found && buffer_ok_i
                && !tokens_q[TokenW-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Idle;
      settle_q <= '0;
      req_cls_q <= '0;
      req_src_q <= '0;
      req_new_round_q <= 1'b0;
      req_strict_q <= 1'b0;
      deficit_q <= '0;
      dwrr_cur_q <= '0;
      rr_q <= '0;
    end else begin
      unique case (state_q)
        Idle: begin
          if (decide) begin
            state_q <= Asking;
            req_cls_q <= pick_cls;
            req_src_q <= src_pick;
            req_new_round_q <= pick_new_round;
            req_strict_q <= pick_strict;
          end
        end
        Asking: begin
          if (req_take_i) state_q <= InLane;
        end
        InLane: begin
          if (done_valid_i) begin
            state_q  <= Settle;
            settle_q <= 2'(SettleCycles - 1);
          end
        end
        Settle: begin
          // Waits for the registered source and buffer checks to see the grant.
          if (settle_q == '0) state_q <= Idle;
          settle_q <= settle_q - 1'b1;
        end
        default: state_q <= Idle;
      endcase
      if (commit) begin
        rr_q[req_cls_q] <= req_src_q;
        if (!req_strict_q) begin
          if (req_new_round_q) begin
            dwrr_cur_q <= req_cls_q;
            deficit_q[req_cls_q] <= (class_weight_i[req_cls_q] == '0)
                                  ? 8'd0 : class_weight_i[req_cls_q] - 8'd1;
          end else begin
            deficit_q[req_cls_q] <= deficit_q[req_cls_q] - 8'd1;
          end
        end
      end
    end
  end

  assign req_valid_o = (state_q == Asking);
  assign req_ctx_o   = {req_src_q, req_cls_q};

  `CHB_ASSERT(a_take_when_asked, req_take_i |-> state_q == Asking)
  `CHB_ASSERT(a_done_when_in_lane, done_valid_i |-> state_q == InLane)
  `CHB_ASSERT(a_pacing_bounded, tokens_q >= -TokenW'(GrantCost))
  `CHB_COVER(c_strict_grant, commit && req_strict_q)
  `CHB_COVER(c_new_round, commit && req_new_round_q)

endmodule
