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
  input logic ret_valid_i,
  input adm_ret_t ret_i,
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
  typedef logic signed [SumW:0] diff_t;
  typedef logic [NumPending-1:0] slots_t;

  function automatic sum_t sat_sub(input sum_t a, input sum_t b);
    return (a > b) ? a - b : '0;
  endfunction

  function automatic sum_t min_sum(input sum_t a, input sum_t b);
    return (a < b) ? a : b;
  endfunction

  // A need fits under a headroom that may be negative after a limit was lowered.
  function automatic logic fits(input sum_t need, input diff_t head);
    return !head[SumW] && (need <= sum_t'(head));
  endfunction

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

  // INPUT REGISTERS
  // Limits and returns are taken one cycle late, which keeps the ports off the decision. A
  // return also finds its reservation entry in its own cycle, which cannot go stale: the
  // entry holds at least the returned cells, so it is neither freed nor reused meanwhile.
  voq_cfg_t cfg_q;
  logic [1:0] req_valid_q;
  adm_req_t [1:0] req_q;
  logic same_voq_q;
  logic same_cls_q;
  logic bypass_valid_q;
  logic [VoqW-1:0] bypass_voq_q;
  logic [CountW-1:0] bypass_cells_q;
  logic ret_valid_q;
  adm_ret_t ret_q;
  logic [NumPending-1:0] ret_match_q;  // entry of the returning VOQ
  logic [NumPending-1:0] ret_match_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      req_valid_q <= '0;
      req_q <= '0;
      same_voq_q <= 1'b0;
      same_cls_q <= 1'b0;
      bypass_valid_q <= 1'b0;
      bypass_voq_q <= '0;
      bypass_cells_q <= '0;
      ret_valid_q <= 1'b0;
      ret_q <= '0;
      ret_match_q <= '0;
    end else begin
      cfg_q <= cfg_i;
      req_valid_q <= req_valid_i;
      for (int i = 0; i < 2; i++) begin
        if (req_valid_i[i]) req_q[i] <= req_i[i];
      end
      same_voq_q <= req_i[1].voq == req_i[0].voq;
      same_cls_q <= req_i[1].voq[ClassW-1:0] == req_i[0].voq[ClassW-1:0];
      bypass_valid_q <= upd_valid_i;
      if (upd_valid_i) begin
        bypass_voq_q   <= upd_voq_i;
        bypass_cells_q <= upd_cells_i;
      end
      ret_valid_q <= ret_valid_i;
      if (ret_valid_i) ret_q <= ret_i;
      ret_match_q <= ret_valid_i ? ret_match_in : '0;
    end
  end

  // RESERVATION ENTRIES
  // An entry holds the cells admitted to one VOQ and not yet enqueued or returned.
  logic [NumPending-1:0][VoqW-1:0] pend_voq_q;
  logic [NumPending-1:0][CountW-1:0] pend_cnt_q;
  slots_t pend_busy;
  slots_t [1:0] match;
  slots_t upd_match;
  slots_t ret_match;
  logic [1:0] hit;
  logic upd_hit;
  logic ret_hit;
  sum_t [1:0] pend;
  logic free_a_valid;
  logic free_b_valid;
  logic [SlotW-1:0] free_a;
  logic [SlotW-1:0] free_b;
  slots_t free_a_hot;
  slots_t free_b_hot;

  always_comb begin
    for (int j = 0; j < NumPending; j++) begin
      pend_busy[j] = pend_cnt_q[j] != '0;
      for (int i = 0; i < 2; i++) match[i][j] = pend_busy[j] && pend_voq_q[j] == req_q[i].voq;
      upd_match[j] = pend_busy[j] && pend_voq_q[j] == upd_voq_i;
      ret_match[j] = pend_busy[j] && pend_voq_q[j] == ret_q.voq;
      ret_match_in[j] = pend_busy[j] && pend_voq_q[j] == ret_i.voq;
    end
    upd_hit = upd_match != '0;
    ret_hit = ret_match_q != '0;
    for (int i = 0; i < 2; i++) begin
      hit[i]  = match[i] != '0;
      pend[i] = '0;
      for (int j = 0; j < NumPending; j++) begin
        if (match[i][j]) pend[i] = pend[i] | sum_t'(pend_cnt_q[j]);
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
    for (int j = 0; j < NumPending; j++) begin
      free_a_hot[j] = free_a_valid && free_a == SlotW'(j);
      free_b_hot[j] = free_b_valid && free_b == SlotW'(j);
    end
  end

  // CLASS ACCOUNTING
  sum_t [NumClasses-1:0] priv_q;  // cells counted against the class reserve
  sum_t [NumClasses-1:0] shr_q;  // cells counted against the shared pool
  sum_t shr_total_q;
  sum_t total_q;
  sum_t [NumClasses-1:0] room;  // class reserve not yet used
  diff_t shr_head;
  diff_t total_head;

  always_comb begin
    for (int c = 0; c < NumClasses; c++)
    room[c] = sat_sub(sum_t'(cfg_q.class_reserve[c]), priv_q[c]);
    shr_head   = diff_t'(cfg_q.shared_limit) - diff_t'(shr_total_q);
    total_head = diff_t'(IngressCells) - diff_t'(total_q);
  end

  // LANE TERMS
  // Both lanes are worked out alone and lane 1 also as if lane 0 were admitted, and
  // lane 0's result picks between the two at the end of the cycle.
  logic [1:0][ClassW-1:0] cls;
  sum_t [1:0] need;
  sum_t [1:0] queued;
  sum_t [1:0] take_shr;
  sum_t [1:0] take_priv;
  sum_t need_both;
  sum_t shr_both;  // shared cells of both lanes in one class
  sum_t priv_both;
  logic [1:0] voq_fits;
  logic [1:0] shr_fits;
  logic [1:0] total_fits;
  logic voq_fits_after;
  logic shr_fits_after;
  logic total_fits_after;
  logic lane0_new;
  logic [1:0] entry_ok;
  logic entry_ok_after;
  logic ok0;
  logic ok1_alone;
  logic ok1_after;
  logic ok1;
  logic [1:0] ok;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      cls[i] = req_q[i].voq[ClassW-1:0];
      need[i] = sum_t'(req_q[i].cells);
      queued[i] = (bypass_valid_q && bypass_voq_q == req_q[i].voq) ? sum_t'(bypass_cells_q)
                                                                   : sum_t'(queued_rd[i]);
      take_shr[i] = sat_sub(need[i], room[cls[i]]);
      take_priv[i] = need[i] - take_shr[i];
      voq_fits[i] = fits(queued[i], diff_t'(cfg_q.voq_limit) - diff_t'(pend[i]) - diff_t'(need[i]));
      shr_fits[i] = fits(take_shr[i], shr_head);
      total_fits[i] = fits(need[i], total_head);
    end
    need_both = need[0] + need[1];
    shr_both = sat_sub(need_both, room[cls[0]]);
    priv_both = need_both - shr_both;
    voq_fits_after = same_voq_q ? fits(
        queued[1], diff_t'(cfg_q.voq_limit) - diff_t'(pend[1]) - diff_t'(need_both)) : voq_fits[1];
    shr_fits_after = same_cls_q ? fits(shr_both, shr_head) :
        fits(take_shr[0] + take_shr[1], shr_head);
    total_fits_after = fits(need_both, total_head);
    lane0_new = need[0] != '0 && !hit[0];
    for (int i = 0; i < 2; i++) entry_ok[i] = (need[i] == '0) || hit[i] || free_a_valid;
    entry_ok_after = (need[1] == '0) || hit[1] || (same_voq_q && need[0] != '0) ||
        (lane0_new ? free_b_valid : free_a_valid);
  end

  assign ok0 = active_i && req_valid_q[0] && entry_ok[0] && voq_fits[0] && shr_fits[0] &&
      total_fits[0];
  assign ok1_alone = active_i && req_valid_q[1] && entry_ok[1] && voq_fits[1] && shr_fits[1] &&
      total_fits[1];
  assign ok1_after = active_i && req_valid_q[1] && entry_ok_after && voq_fits_after &&
      shr_fits_after && total_fits_after;
  assign ok1 = ok0 ? ok1_after : ok1_alone;
  assign ok = {ok1, ok0};

  // RESERVATION TARGETS
  slots_t target0;
  slots_t target1_alone;
  slots_t target1_after;
  slots_t [1:0] add;

  always_comb begin
    target0 = hit[0] ? match[0] : free_a_hot;
    target1_alone = hit[1] ? match[1] : free_a_hot;
    if (hit[1]) target1_after = match[1];
    else if (same_voq_q && need[0] != '0) target1_after = target0;
    else if (lane0_new) target1_after = free_b_hot;
    else target1_after = free_a_hot;
    add[0] = (ok0 && need[0] != '0) ? target0 : '0;
    add[1] = (ok1 && need[1] != '0) ? (ok0 ? target1_after : target1_alone) : '0;
  end

  // RELEASES
  // Dequeued and flushed cells release their class, and so do returned cells, which also
  // leave their VOQ's reservation. Shared cells go first.
  logic [ClassW-1:0] upd_cls;
  logic [ClassW-1:0] ret_cls;
  logic unreserved;
  logic unres_priv;
  sum_t upd_release;
  sum_t ret_release;
  sum_t [NumClasses-1:0] rel;
  sum_t [NumClasses-1:0] rel_shr;
  sum_t [NumClasses-1:0] rel_priv;
  sum_t rel_shr_total;
  slots_t dec_enq;

  assign upd_cls = upd_voq_i[ClassW-1:0];
  assign ret_cls = ret_q.voq[ClassW-1:0];
  assign unreserved = upd_valid_i && upd_enq_i && !upd_hit;
  assign unres_priv = priv_q[upd_cls] < sum_t'(cfg_q.class_reserve[upd_cls]);
  assign dec_enq = (upd_valid_i && upd_enq_i) ? upd_match : '0;

  always_comb begin
    upd_release = '0;
    if (upd_valid_i && upd_deq_i) upd_release = sum_t'(1);
    if (upd_valid_i && upd_flush_i) upd_release = sum_t'(upd_flush_cells_i);
    ret_release   = (ret_valid_q && ret_hit) ? sum_t'(ret_q.cells) : '0;
    rel_shr_total = '0;
    for (int c = 0; c < NumClasses; c++) begin
      rel[c] = ((upd_cls == ClassW'(c)) ? upd_release : '0) +
          ((ret_cls == ClassW'(c)) ? ret_release : '0);
      rel_shr[c] = min_sum(rel[c], shr_q[c]);
      rel_priv[c] = rel[c] - rel_shr[c];
      rel_shr_total = rel_shr_total + rel_shr[c];
    end
  end

  // STATE UPDATE
  // Released and unreserved cells are applied first, so that admissions add last.
  sum_t [NumClasses-1:0] priv_base;
  sum_t [NumClasses-1:0] shr_base;
  sum_t shr_total_base;
  sum_t total_base;
  sum_t [NumClasses-1:0] priv_add;
  sum_t [NumClasses-1:0] shr_add;
  sum_t shr_add_total;
  sum_t need_add_total;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      logic unres_here;
      unres_here   = unreserved && upd_cls == ClassW'(c);
      priv_base[c] = priv_q[c] - rel_priv[c] + sum_t'(unres_here && unres_priv);
      shr_base[c]  = shr_q[c] - rel_shr[c] + sum_t'(unres_here && !unres_priv);
      priv_add[c]  = '0;
      shr_add[c]   = '0;
      if (ok0 && ok1 && cls[0] == ClassW'(c) && cls[1] == ClassW'(c)) begin
        priv_add[c] = priv_both;
        shr_add[c]  = shr_both;
      end else if (ok0 && cls[0] == ClassW'(c)) begin
        priv_add[c] = take_priv[0];
        shr_add[c]  = take_shr[0];
      end else if (ok1 && cls[1] == ClassW'(c)) begin
        priv_add[c] = take_priv[1];
        shr_add[c]  = take_shr[1];
      end
    end
    shr_total_base = shr_total_q - rel_shr_total + sum_t'(unreserved && !unres_priv);
    total_base = total_q - upd_release - ret_release + sum_t'(unreserved);
    unique case (ok)
      2'b01: begin
        shr_add_total  = take_shr[0];
        need_add_total = need[0];
      end
      2'b10: begin
        shr_add_total  = take_shr[1];
        need_add_total = need[1];
      end
      2'b11: begin
        shr_add_total  = same_cls_q ? shr_both : take_shr[0] + take_shr[1];
        need_add_total = need_both;
      end
      default: begin
        shr_add_total  = '0;
        need_add_total = '0;
      end
    endcase
  end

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
        cnt = pend_cnt_q[j] - CountW'(dec_enq[j]);
        if (ret_valid_q && ret_match_q[j]) cnt = cnt - CountW'(ret_q.cells);
        if (add[0][j]) cnt = cnt + CountW'(need[0]);
        if (add[1][j]) cnt = cnt + CountW'(need[1]);
        pend_cnt_q[j] <= cnt;
        if (add[1][j]) pend_voq_q[j] <= req_q[1].voq;
        else if (add[0][j]) pend_voq_q[j] <= req_q[0].voq;
      end
      for (int c = 0; c < NumClasses; c++) begin
        priv_q[c] <= priv_base[c] + priv_add[c];
        shr_q[c]  <= shr_base[c] + shr_add[c];
      end
      shr_total_q <= shr_total_base + shr_add_total;
      total_q <= total_base + need_add_total;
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

  // CONSERVATION
  // Cells queued by the updates seen here, for the checks below only.
  sum_t queued_total_q;
  sum_t queued_total_d;
  sum_t pend_total;
  sum_t priv_total;
  sum_t shr_sum;
  logic [CountW-1:0] ret_room;

  always_comb begin
    queued_total_d = queued_total_q;
    if (upd_valid_i && upd_enq_i) queued_total_d = queued_total_d + 1'b1;
    if (upd_valid_i && upd_deq_i) queued_total_d = queued_total_d - 1'b1;
    if (upd_valid_i && upd_flush_i) queued_total_d = queued_total_d - sum_t'(upd_flush_cells_i);
    pend_total = '0;
    ret_room   = '0;
    for (int j = 0; j < NumPending; j++) begin
      pend_total = pend_total + sum_t'(pend_cnt_q[j]);
      if (ret_match_q[j]) ret_room = pend_cnt_q[j] - CountW'(dec_enq[j]);
    end
    priv_total = '0;
    shr_sum = '0;
    for (int c = 0; c < NumClasses; c++) begin
      priv_total = priv_total + priv_q[c];
      shr_sum = shr_sum + shr_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) queued_total_q <= '0;
    else queued_total_q <= queued_total_d;
  end

  // ASSERTIONS
  `CHB_ASSERT(a_rsp_after_req0, rsp_valid_o[0] |-> $past(req_valid_i[0], AdmLatency))
  `CHB_ASSERT(a_rsp_after_req1, rsp_valid_o[1] |-> $past(req_valid_i[1], AdmLatency))
  `CHB_ASSERT(a_req_answered0, req_valid_i[0] |-> ##AdmLatency rsp_valid_o[0])
  `CHB_ASSERT(a_req_answered1, req_valid_i[1] |-> ##AdmLatency rsp_valid_o[1])
  `CHB_ASSERT(a_return_reserved,
              ret_valid_q |-> ret_hit && ret_q.cells != '0 && CountW'(ret_q.cells) <= ret_room)
  // The entry found for a return one cycle early still belongs to the returning VOQ.
  `CHB_ASSERT(a_return_entry_kept, ret_valid_q |-> ret_match_q == ret_match)
  `CHB_ASSERT(a_release_covered, upd_release <= priv_q[upd_cls] + shr_q[upd_cls])
  `CHB_ASSERT(a_total_covers_release, upd_release + ret_release <= total_q)
  `CHB_ASSERT(a_shared_sum, shr_total_q == shr_sum)
  `CHB_ASSERT(a_class_sum, priv_total + shr_sum == total_q)
  `CHB_ASSERT(a_conserved, total_q == queued_total_q + pend_total)
  `CHB_ASSERT(a_idle_zero,
              queued_total_q == '0 && pend_total == '0 |-> total_q == '0 && shr_total_q == '0)
  `CHB_ASSERT_KNOWN(a_req_known, req_valid_i)
  `CHB_ASSERT_KNOWN(a_ret_known, ret_valid_i)
  `CHB_COVER(c_both_lanes_same_voq, ok[0] && ok[1] && same_voq_q)
  `CHB_COVER(c_both_lanes_same_class, ok[0] && ok[1] && same_cls_q && !same_voq_q)
  `CHB_COVER(c_lane1_drop_after_lane0, ok[0] && req_valid_q[1] && !ok[1] && ok1_alone)
  `CHB_COVER(c_return_frees_entry, ret_valid_q && ret_room == CountW'(ret_q.cells))
  `CHB_COVER(c_unreserved, unreserved)

endmodule
