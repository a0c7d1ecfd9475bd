// Packet admission against per-VOQ, per-class and shared cell limits, two lanes per cycle.
module chb_voq_admit
  import chb_pkg::*;
#(
  parameter int unsigned NumPending = 64
) (
  input logic clk_i,
  input logic rst_ni,
  input voq_cfg_t cfg_i,
  input logic active_i,
  input logic init_wr_i,
  input logic [VoqW-1:0] init_addr_i,
  input logic [1:0] req_valid_i,
  input adm_req_t [1:0] req_i,
  output logic [1:0] rsp_valid_o,
  output logic [1:0] rsp_ok_o,
  output logic [NumClasses-1:0][1:0] drop_o,
  input logic upd_valid_i,
  input logic [VoqW-1:0] upd_voq_i,
  input logic [IcellW:0] upd_cells_i,
  input logic upd_enq_i,
  input logic upd_deq_i,
  input logic upd_flush_i,
  input logic [IcellW:0] upd_flush_cells_i
);
  `include "chb_assert.svh"

  localparam int unsigned CountW = IcellW + 1;
  localparam int unsigned SumW = IcellW + 3;
  localparam int unsigned SlotW = (NumPending > 1) ? $clog2(NumPending) : 1;

  typedef logic [SumW-1:0] sum_t;

  // QUEUED CELLS PER VOQ, ONE COPY PER LANE
  logic [1:0][CountW-1:0] queued_rd;

  for (genvar i = 0; i < 2; i++) begin : g_lane
    chb_ram_1r1w #(
      .Words(NumVoqs),
      .Width(CountW)
    ) u_queued (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (req_valid_i[i]),
      .rd_addr_i(req_i[i].voq),
      .rd_data_o(queued_rd[i]),
      .wr_en_i  (init_wr_i || upd_valid_i),
      .wr_addr_i(init_wr_i ? init_addr_i : upd_voq_i),
      .wr_data_i(init_wr_i ? '0 : upd_cells_i)
    );
  end

  // REQUEST AND BYPASS REGISTERS
  logic [1:0] req_valid_q;
  adm_req_t [1:0] req_q;
  logic bypass_valid_q;
  logic [VoqW-1:0] bypass_voq_q;
  logic [CountW-1:0] bypass_cells_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= '0;
      req_q <= '0;
      bypass_valid_q <= 1'b0;
      bypass_voq_q <= '0;
      bypass_cells_q <= '0;
    end else begin
      req_valid_q <= req_valid_i;
      for (int i = 0; i < 2; i++) begin
        if (req_valid_i[i]) req_q[i] <= req_i[i];
      end
      bypass_valid_q <= upd_valid_i;
      if (upd_valid_i) begin
        bypass_voq_q <= upd_voq_i;
        bypass_cells_q <= upd_cells_i;
      end
    end
  end

  // PENDING RESERVATIONS
  logic [NumPending-1:0][VoqW-1:0] pend_voq_q;
  logic [NumPending-1:0][CountW-1:0] pend_cnt_q;
  logic [NumPending-1:0] pend_busy;
  logic [1:0] hit;
  logic [1:0][SlotW-1:0] hit_slot;
  logic upd_hit;
  logic [SlotW-1:0] upd_slot;
  logic free_a_valid;
  logic free_b_valid;
  logic [SlotW-1:0] free_a;
  logic [SlotW-1:0] free_b;

  always_comb begin
    for (int j = 0; j < NumPending; j++) pend_busy[j] = pend_cnt_q[j] != '0;
  end

  always_comb begin
    hit = '0;
    hit_slot = '0;
    upd_hit = 1'b0;
    upd_slot = '0;
    for (int j = 0; j < NumPending; j++) begin
      for (int i = 0; i < 2; i++) begin
        if (pend_busy[j] && pend_voq_q[j] == req_q[i].voq) begin
          hit[i] = 1'b1;
          hit_slot[i] = SlotW'(j);
        end
      end
      if (pend_busy[j] && pend_voq_q[j] == upd_voq_i) begin
        upd_hit = 1'b1;
        upd_slot = SlotW'(j);
      end
    end
  end

  always_comb begin
    free_a_valid = 1'b0;
    free_b_valid = 1'b0;
    free_a = '0;
    free_b = '0;
    for (int j = NumPending - 1; j >= 0; j--) begin
      if (!pend_busy[j]) begin
        free_b_valid = free_a_valid;
        free_b = free_a;
        free_a_valid = 1'b1;
        free_a = SlotW'(j);
      end
    end
  end

  // CLASS ACCOUNTING
  sum_t [NumClasses-1:0] priv_q;  // cells counted against the class reserve
  sum_t [NumClasses-1:0] shr_q;  // cells counted against the shared pool
  sum_t shr_total_q;
  sum_t total_q;

  // DECISION, LANE 0 BEFORE LANE 1
  logic [1:0] ok;
  logic [1:0][ClassW-1:0] cls;
  sum_t [1:0] need;
  sum_t [1:0] queued;
  sum_t [1:0] take_priv;
  sum_t [1:0] take_shr;
  logic same_voq;
  logic lane0_new;
  logic [1:0][SlotW-1:0] target;
  logic ok0;
  logic ok1;
  sum_t take_priv0;
  sum_t take_priv1;
  sum_t take_shr0;
  sum_t take_shr1;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      cls[i] = req_q[i].voq[ClassW-1:0];
      need[i] = sum_t'(req_q[i].cells);
      queued[i] = (bypass_valid_q && bypass_voq_q == req_q[i].voq) ? sum_t'(bypass_cells_q)
                                                                   : sum_t'(queued_rd[i]);
    end
  end

  // LANE 0
  always_comb begin
    sum_t pend;
    sum_t reserve;
    sum_t room;
    logic entry_ok;
    pend = hit[0] ? sum_t'(pend_cnt_q[hit_slot[0]]) : '0;
    entry_ok = (need[0] == '0) || hit[0] || free_a_valid;
    reserve = sum_t'(cfg_i.class_reserve[cls[0]]);
    room = (reserve > priv_q[cls[0]]) ? reserve - priv_q[cls[0]] : '0;
    take_priv0 = (need[0] < room) ? need[0] : room;
    take_shr0 = need[0] - take_priv0;
    ok0 = active_i && req_valid_q[0] && entry_ok &&
        (queued[0] + pend + need[0] <= sum_t'(cfg_i.voq_limit)) &&
        (shr_total_q + take_shr0 <= sum_t'(cfg_i.shared_limit)) &&
        (total_q + need[0] <= sum_t'(IngressCells));
  end

  // LANE 1
  always_comb begin
    sum_t pend;
    sum_t priv_used;
    sum_t reserve;
    sum_t room;
    logic entry_ok;
    same_voq = ok0 && req_q[1].voq == req_q[0].voq;
    lane0_new = ok0 && need[0] != '0 && !hit[0];
    pend = (hit[1] ? sum_t'(pend_cnt_q[hit_slot[1]]) : '0) + (same_voq ? need[0] : '0);
    priv_used = priv_q[cls[1]] + ((ok0 && cls[1] == cls[0]) ? take_priv0 : '0);
    entry_ok = (need[1] == '0) || hit[1] || (same_voq && need[0] != '0) ||
        (lane0_new ? free_b_valid : free_a_valid);
    reserve = sum_t'(cfg_i.class_reserve[cls[1]]);
    room = (reserve > priv_used) ? reserve - priv_used : '0;
    take_priv1 = (need[1] < room) ? need[1] : room;
    take_shr1 = need[1] - take_priv1;
    ok1 = active_i && req_valid_q[1] && entry_ok &&
        (queued[1] + pend + need[1] <= sum_t'(cfg_i.voq_limit)) &&
        (shr_total_q + (ok0 ? take_shr0 : '0) + take_shr1 <= sum_t'(cfg_i.shared_limit)) &&
        (total_q + (ok0 ? need[0] : '0) + need[1] <= sum_t'(IngressCells));
  end

  assign ok = {ok1, ok0};
  assign take_priv = {take_priv1, take_priv0};
  assign take_shr = {take_shr1, take_shr0};

  // RESERVATION SLOTS
  always_comb begin
    target[0] = hit[0] ? hit_slot[0] : free_a;
    if (hit[1]) target[1] = hit_slot[1];
    else if (same_voq && need[0] != '0) target[1] = target[0];
    else if (lane0_new) target[1] = free_b;
    else target[1] = free_a;
  end

  // LIST EVENTS
  logic [ClassW-1:0] upd_cls;
  logic unreserved;
  logic unres_priv;
  sum_t release_cells;
  sum_t release_shr;
  sum_t release_priv;

  assign upd_cls = upd_voq_i[ClassW-1:0];
  assign unreserved = upd_valid_i && upd_enq_i && !upd_hit;
  assign unres_priv = priv_q[upd_cls] < sum_t'(cfg_i.class_reserve[upd_cls]);

  always_comb begin
    release_cells = '0;
    if (upd_valid_i && upd_deq_i) release_cells = sum_t'(1);
    if (upd_valid_i && upd_flush_i) begin
      release_cells = sum_t'(upd_flush_cells_i) + (upd_hit ? sum_t'(pend_cnt_q[upd_slot]) : '0);
    end
    release_shr = (release_cells < shr_q[upd_cls]) ? release_cells : shr_q[upd_cls];
    release_priv = release_cells - release_shr;
  end

  // STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_voq_q <= '0;
      pend_cnt_q <= '0;
      priv_q <= '0;
      shr_q <= '0;
      shr_total_q <= '0;
      total_q <= '0;
    end else begin
      for (int j = 0; j < NumPending; j++) begin
        logic [CountW-1:0] cnt;
        cnt = pend_cnt_q[j];
        if (upd_valid_i && upd_flush_i && upd_hit && upd_slot == SlotW'(j)) cnt = '0;
        if (upd_valid_i && upd_enq_i && upd_hit && upd_slot == SlotW'(j)) cnt = cnt - 1'b1;
        for (int i = 0; i < 2; i++) begin
          if (ok[i] && need[i] != '0 && target[i] == SlotW'(j)) begin
            cnt = cnt + CountW'(need[i]);
            pend_voq_q[j] <= req_q[i].voq;
          end
        end
        pend_cnt_q[j] <= cnt;
      end

      for (int c = 0; c < NumClasses; c++) begin
        sum_t priv;
        sum_t shr;
        priv = priv_q[c];
        shr = shr_q[c];
        for (int i = 0; i < 2; i++) begin
          if (ok[i] && cls[i] == ClassW'(c)) begin
            priv = priv + take_priv[i];
            shr = shr + take_shr[i];
          end
        end
        if (upd_cls == ClassW'(c)) begin
          if (unreserved && unres_priv) priv = priv + 1'b1;
          if (unreserved && !unres_priv) shr = shr + 1'b1;
          priv = priv - release_priv;
          shr = shr - release_shr;
        end
        priv_q[c] <= priv;
        shr_q[c] <= shr;
      end

      shr_total_q <= shr_total_q + (ok[0] ? take_shr[0] : '0) + (ok[1] ? take_shr[1] : '0) +
          sum_t'(unreserved && !unres_priv) - release_shr;
      total_q <= total_q + (ok[0] ? need[0] : '0) + (ok[1] ? need[1] : '0) + sum_t'(unreserved) -
          release_cells;
    end
  end

  // RESPONSE
  logic [1:0] rsp_valid_q;
  logic [1:0] rsp_ok_q;
  logic [NumClasses-1:0][1:0] drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_ok_q <= '0;
      drop_q <= '0;
    end else begin
      rsp_valid_q <= req_valid_q;
      rsp_ok_q <= ok;
      for (int c = 0; c < NumClasses; c++) begin
        drop_q[c] <= 2'(req_valid_q[0] && !ok[0] && cls[0] == ClassW'(c)) +
            2'(req_valid_q[1] && !ok[1] && cls[1] == ClassW'(c));
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_ok_o = rsp_ok_q;
  assign drop_o = drop_q;

  `CHB_ASSERT(a_rsp_after_req0, rsp_valid_o[0] |-> $past(req_valid_i[0], AdmLatency))
  `CHB_ASSERT(a_rsp_after_req1, rsp_valid_o[1] |-> $past(req_valid_i[1], AdmLatency))
  `CHB_ASSERT(a_req_answered0, req_valid_i[0] |-> ##AdmLatency rsp_valid_o[0])
  `CHB_ASSERT(a_req_answered1, req_valid_i[1] |-> ##AdmLatency rsp_valid_o[1])
  `CHB_ASSERT(a_release_covered, release_cells <= priv_q[upd_cls] + shr_q[upd_cls])
  `CHB_ASSERT(a_total_covers_release, release_cells <= total_q)
  `CHB_ASSERT(a_shared_sum, shr_total_q <= total_q)
  `CHB_ASSERT_KNOWN(a_req_known, req_valid_i)
  `CHB_COVER(c_both_lanes_same_voq, ok[0] && same_voq)
  `CHB_COVER(c_lane1_drop_after_lane0, ok[0] && req_valid_q[1] && !ok[1])

endmodule
