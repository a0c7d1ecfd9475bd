// Spray scheduler: per-flow plane pointers and one link decision every 2 cycles.
module chb_spray
  import chb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input spray_cfg_t cfg_i,
    input logic [AdapterIdW-1:0] self_id_i,
    input logic voq_upd_valid_i,
    // Only the backlog is read here, for the threshold.
    /* verilator lint_off UNUSEDSIGNAL */
    input voq_upd_t voq_upd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic elig_valid_i,
    input elig_upd_t elig_i,
    input logic flush_valid_i,
    input logic [VoqW-1:0] flush_voq_i,
    input logic [NumPlanes-1:0] spray_mask_i,
    input logic [NumAdapters-1:0][NumPlanes-1:0] reach_i,
    input logic [NumPlanes-1:0][NumClasses-1:0] xoff_i,
    output logic deq_valid_o,
    output logic [VoqW-1:0] deq_voq_o,
    input logic deq_rsp_valid_i,
    input icell_t deq_rsp_i,
    output logic dep_valid_o,
    output departure_t dep_o,
    input logic stamp_valid_i,
    input stamp_t stamp_i,
    output logic [NumPlanes-1:0] tx_valid_o,
    output txcell_t tx_cell_o,
    input logic [NumPlanes-1:0] tx_ready_i,
    input logic [NumPlanes-1:0] tx_open_i,
    input logic [NumPlanes-1:0] ret_valid_i,
    output logic [NumPlanes-1:0] ret_ready_o,
    input txcell_t [NumPlanes-1:0] ret_cell_i
);
  `include "chb_assert.svh"

  // Cycles from a decision until its push shows in the registered link ready.
  localparam int unsigned FlightCycles = 10;
  localparam int unsigned FlightW = $clog2(FlightCycles + 1);

  typedef logic [NumClasses-1:0][NumAdapters-1:0] flow_map_t;

  // SLOT TIMING
  logic phase_q;  // 0: class select, 1: round robin
  logic [PlaneW-1:0] link_q;
  logic [PlaneW-1:0] next_link;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
      link_q  <= '0;
    end else begin
      phase_q <= !phase_q;
      if (phase_q) link_q <= link_q + 1'b1;
    end
  end

  assign next_link = link_q + 1'b1;

  // REGISTERED INPUTS
  // The live set changes only at slot boundaries, so a decision sees one live set.
  // A set that differs for one cycle between samples still counts as a change, so every
  // change of the inputs starts the flows' rounds again.
  logic [NumAdapters-1:0][NumPlanes-1:0] live_q;
  logic [NumAdapters-1:0] live_differs;
  logic [NumAdapters-1:0] live_differed_q;
  logic [NumAdapters-1:0] live_change;
  logic [NumPlanes-1:0][NumClasses-1:0] xoff_q;
  logic [NumPlanes-1:0] tx_ready_q;
  logic [NumPlanes-1:0] spill_claim;  // the next slot's link is taken by a handed-back cell

  always_comb begin
    for (int d = 0; d < NumAdapters; d++) begin
      live_differs[d] = (spray_mask_i & tx_open_i & reach_i[d]) != live_q[d];
      live_change[d]  = phase_q && (live_differs[d] || live_differed_q[d]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      live_differed_q <= '0;
      xoff_q <= '0;
      tx_ready_q <= '0;
    end else begin
      // A link held by a long PCS stall leaves the live set like a plane that is down.
      if (phase_q) begin
        for (int d = 0; d < NumAdapters; d++) live_q[d] <= spray_mask_i & tx_open_i & reach_i[d];
      end
      live_differed_q <= phase_q ? '0 : live_differs;
      xoff_q <= xoff_i;
      tx_ready_q <= tx_ready_i & tx_open_i & ~spill_claim;
    end
  end

  // FLOW STATE
  // A flow wins only against a dequeue token of the request and credit unit. Each token
  // stands for a queued cell and credit for its worst-case charge, so nothing that a win
  // starts can overdraw credit or find the VOQ empty, however late its updates land.
  typedef logic [NumClasses-1:0][NumAdapters-1:0][DeqTokenW-1:0] token_map_t;
  typedef logic [NumClasses-1:0][NumAdapters-1:0][NumPlanes-1:0] plane_map_t;

  token_map_t token_q;
  token_map_t token_in;  // with this cycle's tokens added
  flow_map_t pref;
  plane_map_t used_q;  // live planes the flow has sent on in its current round

  logic win_now;
  logic [AdapterW-1:0] arb_dest;
  logic [ClassW-1:0] arb_cls;
  logic [NumAdapters-1:0] arb_onehot;
  logic arb_valid;
  logic kill;

  // ROUNDS
  // A flow may go on any live plane it has not used in its round. The round starts again
  // once every live plane has taken one cell, and a change of the live set starts it too.
  plane_map_t used_after;  // state if the flow wins this slot
  flow_map_t round_done;
  logic [NumPlanes-1:0] link_bit;

  assign link_bit = NumPlanes'(1) << link_q;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int d = 0; d < NumAdapters; d++) begin
        logic [NumPlanes-1:0] grown;
        grown = used_q[c][d] | link_bit;
        round_done[c][d] = (grown & live_q[d]) == live_q[d];
        used_after[c][d] = round_done[c][d] ? '0 : grown;
      end
    end
  end

  // ROLLBACK AT A FLUSH
  // The VOQ manager answers no dequeue that arrives in the 8 cycles up to its flush notice,
  // which are the decisions of the last FenceSlots slots. Those wins of the flushed flow
  // are taken back out of its round, so the round counts departed cells only. Undoing the
  // oldest win whose round ended restores the whole live set less the wins up to it.
  localparam int unsigned FenceSlots = 4;

  logic [FenceSlots-1:0] fence_valid_q;
  logic [FenceSlots-1:0][VoqW-1:0] fence_voq_q;
  logic [FenceSlots-1:0][PlaneW-1:0] fence_link_q;
  logic [FenceSlots-1:0] fence_done_q;  // the win ended its round
  logic [FenceSlots-1:0] fence_hit;
  logic [FenceSlots-1:0] fence_keep;
  logic [NumPlanes-1:0] undo_mask;
  logic undo_round;
  logic win_done;

  always_comb begin
    undo_mask  = '0;
    undo_round = 1'b0;
    for (int k = 0; k < FenceSlots; k++) begin
      fence_hit[k] = flush_valid_i && fence_valid_q[k] && fence_voq_q[k] == flush_voq_i;
      fence_keep[k] = fence_valid_q[k] && !fence_hit[k] &&
          !live_change[fence_voq_q[k][VoqW-1:ClassW]];
    end
    for (int k = FenceSlots - 1; k >= 0; k--) begin
      if (fence_hit[k] && !undo_round) begin
        undo_mask  = undo_mask | (NumPlanes'(1) << fence_link_q[k]);
        undo_round = fence_done_q[k];
      end
    end
    win_done = |(arb_onehot & round_done[arb_cls]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_valid_q <= '0;
      fence_voq_q   <= '0;
      fence_link_q  <= '0;
      fence_done_q  <= '0;
    end else if (phase_q) begin
      fence_valid_q <= {fence_keep[FenceSlots-2:0], win_now && !live_change[arb_dest]};
      fence_voq_q   <= {fence_voq_q[FenceSlots-2:0], arb_dest, arb_cls};
      fence_link_q  <= {fence_link_q[FenceSlots-2:0], link_q};
      fence_done_q  <= {fence_done_q[FenceSlots-2:0], win_done};
    end else begin
      fence_valid_q <= fence_keep;
    end
  end

  // TOKENS AND ROUNDS PER FLOW
  // A flush drops the tokens, because their cells are gone. The credit unit issues no
  // token from the state before the flush after it. A win is charged before the flush
  // check, which only finds flows flushed in the last 3 cycles, whose count is zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q <= '0;
      for (int c = 0; c < NumClasses; c++) used_q[c] <= '0;
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int d = 0; d < NumAdapters; d++) begin
          logic [DeqTokenW-1:0] plus;
          logic [DeqTokenW-1:0] minus;
          logic flushed;
          plus = token_in[c][d];
          minus = (plus == '0) ? '0 : plus - 1'b1;
          flushed = flush_valid_i && flush_voq_i == {AdapterW'(d), ClassW'(c)};
          if (flushed) begin
            token_q[c][d] <= '0;
          end else if (arb_valid && arb_cls == ClassW'(c) && arb_onehot[d]) begin
            token_q[c][d] <= minus;
          end else begin
            token_q[c][d] <= plus;
          end

          // A flushed flow cannot win in its notice cycle, so the two never meet.
          if (live_change[d]) begin
            used_q[c][d] <= '0;
          end else if (win_now && arb_cls == ClassW'(c) && arb_onehot[d]) begin
            used_q[c][d] <= used_after[c][d];
          end else if (flushed) begin
            used_q[c][d] <= (undo_round ? live_q[d] : used_q[c][d]) & ~undo_mask;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int d = 0; d < NumAdapters; d++) begin
        token_in[c][d] = token_q[c][d];
        if (elig_valid_i && elig_i.voq == {AdapterW'(d), ClassW'(c)}) begin
          token_in[c][d] = token_q[c][d] + DeqTokenW'(elig_i.tokens);
        end
      end
    end
  end

  chb_spray_thresh u_thresh (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .shift_i      (cfg_i.threshold_shift),
      .upd_valid_i  (voq_upd_valid_i),
      .upd_voq_i    (voq_upd_i.voq),
      .upd_backlog_i(voq_upd_i.backlog),
      .pref_o       (pref)
  );

  // REQUEST PRECOMPUTE FOR THE NEXT SLOT
  // The winner of this slot is known only at the end of the cycle. Its entry takes the
  // check with one token spent and, unless a flush killed the win, its round moved, picked
  // by the one-hot vector. Tokens arriving in this cycle count already, so a new flow can
  // win the next slot.
  flow_map_t pre_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q <= '0;
    end else if (phase_q) begin
      for (int c = 0; c < NumClasses; c++) begin
        for (int d = 0; d < NumAdapters; d++) begin
          logic picked;
          logic [NumPlanes-1:0] used;
          picked = arb_valid && arb_cls == ClassW'(c) && arb_onehot[d];
          used = (picked && !kill) ? used_after[c][d] : used_q[c][d];
          if (picked) begin
            pre_q[c][d] <= (token_in[c][d] > DeqTokenW'(1)) && !used[next_link];
          end else begin
            pre_q[c][d] <= (token_in[c][d] != '0) && !used[next_link];
          end
        end
      end
    end
  end

  // MASKS
  logic [NumPlanes-1:0][FlightW-1:0] flight_q;
  logic link_open;
  flow_map_t req;

  assign link_open = tx_ready_q[link_q] && (flight_q[link_q] == '0);

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int d = 0; d < NumAdapters; d++) begin
        req[c][d] = pre_q[c][d] && live_q[d][link_q] && !xoff_q[link_q][c] && link_open;
      end
    end
  end

  // ARBITRATION
  chb_spray_arb u_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .first_i     (!phase_q),
      .link_i      (link_q),
      .next_link_i (next_link),
      .req_i       (req),
      .pref_i      (pref),
      .win_valid_o (arb_valid),
      .win_dest_o  (arb_dest),
      .win_cls_o   (arb_cls),
      .win_onehot_o(arb_onehot),
      .win_take_i  (win_now)
  );

  // A flush announced in the last three cycles came after the precompute of this decision,
  // so its flow is dropped here.
  logic [1:0] flush_hist_valid_q;
  logic [1:0][VoqW-1:0] flush_hist_voq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_hist_valid_q <= '0;
      flush_hist_voq_q   <= '0;
    end else begin
      flush_hist_valid_q <= {flush_hist_valid_q[0], flush_valid_i};
      flush_hist_voq_q   <= {flush_hist_voq_q[0], flush_voq_i};
    end
  end

  always_comb begin
    kill = flush_valid_i && flush_voq_i == {arb_dest, arb_cls};
    for (int k = 0; k < 2; k++) begin
      if (flush_hist_valid_q[k] && flush_hist_voq_q[k] == {arb_dest, arb_cls}) kill = 1'b1;
    end
  end

  assign win_now = arb_valid && !kill;

  // WINNER
  logic win_valid_q;
  logic [AdapterW-1:0] win_dest_q;
  logic [ClassW-1:0] win_cls_q;
  logic [PlaneW-1:0] win_link_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_valid_q <= 1'b0;
      win_dest_q <= '0;
      win_cls_q <= '0;
      win_link_q <= '0;
      flight_q <= '0;
    end else begin
      if (phase_q) begin
        win_valid_q <= win_now;
        win_dest_q  <= arb_dest;
        win_cls_q   <= arb_cls;
        win_link_q  <= link_q;
      end
      for (int l = 0; l < NumPlanes; l++) begin
        if (win_now && link_q == PlaneW'(l)) flight_q[l] <= FlightW'(FlightCycles);
        else if (flight_q[l] != '0) flight_q[l] <= flight_q[l] - 1'b1;
      end
    end
  end

  assign deq_valid_o = win_valid_q && !phase_q;
  assign deq_voq_o   = {win_dest_q, win_cls_q};

  // DEQUEUE RESPONSE AND DEPARTURE
  logic [DeqLatency:1] rsp_exp_valid_q;
  logic [DeqLatency:1][PlaneW-1:0] rsp_exp_link_q;
  logic [DeqLatency:1][VoqW-1:0] rsp_exp_voq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_exp_valid_q <= '0;
      rsp_exp_link_q  <= '0;
      rsp_exp_voq_q   <= '0;
    end else begin
      rsp_exp_valid_q <= {rsp_exp_valid_q[DeqLatency-1:1], deq_valid_o};
      rsp_exp_link_q  <= {rsp_exp_link_q[DeqLatency-1:1], win_link_q};
      rsp_exp_voq_q   <= {rsp_exp_voq_q[DeqLatency-1:1], deq_voq_o};
    end
  end

  assign dep_valid_o = deq_rsp_valid_i;
  assign dep_o.voq = deq_rsp_i.voq;
  assign dep_o.charge = deq_rsp_i.meta.charge;

  // CELL BUFFER AND PUSH
  // The cell waits here for its stamp, which comes back StampLatency cycles later. The
  // buffer loads on every expected answer, so that the answer's valid, which also leaves
  // as dep_valid_o, does not drive the enables of the whole cell. A fenced dequeue loads
  // a cell that no stamp follows.
  logic [StampLatency:1] stamp_exp_q;
  logic [PlaneW-1:0] buf_link_q;
  icell_t buf_q;
  logic [AdapterW-1:0] buf_dest;
  logic [ClassW-1:0] buf_cls;
  cell_hdr_t hdr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_exp_q <= '0;
      buf_link_q  <= '0;
    end else begin
      stamp_exp_q <= {stamp_exp_q[StampLatency-1:1], deq_rsp_valid_i};
      if (rsp_exp_valid_q[DeqLatency]) buf_link_q <= rsp_exp_link_q[DeqLatency];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_exp_valid_q[DeqLatency]) buf_q <= deq_rsp_i;
  end

  assign buf_dest = buf_q.voq[VoqW-1:ClassW];
  assign buf_cls  = buf_q.voq[ClassW-1:0];

  always_comb begin
    hdr = '0;
    hdr.ctype = CellData;
    hdr.dest = AdapterIdW'(buf_dest);
    hdr.src = self_id_i;
    hdr.cls = ClassIdW'(buf_cls);
    hdr.seq = stamp_i.seq;
    hdr.plane = PlaneIdW'(buf_link_q);
    hdr.first_offset = buf_q.meta.first_offset;
    hdr.fill = buf_q.meta.fill;
    hdr.cont_bad = buf_q.meta.cont_bad;
    hdr.credit_cum = stamp_i.credit_cum;
  end

  // HANDED-BACK CELLS
  // A link hands back a data cell it cannot send. It is taken only while another live
  // link that is not stalled could carry its class, so the one spill entry never holds a
  // cell that must wait while other links hand back cells they could place.
  logic spill_valid_q;
  txcell_t spill_q;
  logic spill_push_q;
  logic [PlaneW-1:0] spill_link_q;
  logic [PlaneW-1:0] ret_rr_q;
  logic [NumPlanes-1:0] ret_ready_q;
  logic [NumPlanes-1:0] ret_fit;
  logic [NumPlanes-1:0] ret_cand;
  logic [NumPlanes-1:0] ret_upper;
  logic [NumPlanes-1:0] ret_chosen;
  logic [NumPlanes-1:0] ret_pick;
  logic [NumPlanes-1:0] ret_take;
  logic [NumPlanes-1:0] spill_aim;
  logic [NumPlanes-1:0] spill_free;  // aimed links whose class is not in xoff
  logic [AdapterW-1:0] spill_dest;
  logic [ClassW-1:0] spill_cls;
  logic spill_take;
  logic spill_empty_next;  // no cell in the entry next cycle, unless one is taken now
  txcell_t ret_cell;

  // The take is picked a cycle ahead from the registered offers and ret_ready_o is a
  // register, so nothing passes from the links' offers back to them in one cycle. The
  // link may change its offer in between, and the cell taken is the one it offers in the
  // take cycle. Its class was then not checked, and it is placed like a cell whose class
  // went into xoff after the take.
  always_comb begin
    for (int l = 0; l < NumPlanes; l++) begin
      logic [ClassW-1:0] cls;
      logic [NumPlanes-1:0] clear;
      cls = ret_cell_i[l].hdr.cls[ClassW-1:0];
      for (int p = 0; p < NumPlanes; p++) clear[p] = !xoff_i[p][cls];
      ret_fit[l] = (spray_mask_i & tx_open_i & clear) != '0;
      ret_upper[l] = PlaneW'(l) >= ret_rr_q;
    end
    ret_take = ret_valid_i & ret_ready_q;
    spill_empty_next = !spill_valid_q || spill_push_q;
    ret_cand = (spill_empty_next && (ret_take == '0)) ? (ret_valid_i & ret_fit) : '0;
    ret_chosen = ((ret_cand & ret_upper) != '0) ? (ret_cand & ret_upper) : ret_cand;
    ret_pick = ret_chosen & (~ret_chosen + NumPlanes'(1));
    ret_cell = '0;
    for (int l = 0; l < NumPlanes; l++) begin
      if (ret_ready_q[l]) ret_cell = ret_cell | ret_cell_i[l];
    end
  end

  assign ret_ready_o = ret_ready_q;

  // The cell takes the slot of the next link in the rotation that can carry it, in place
  // of a decision there, so it goes ahead of new cells. Room is judged as a decision
  // would judge it, and the slot's own decision then sees no room. A class that went into
  // xoff on every live link after the cell was taken no longer holds the entry: the cell
  // then waits in any live link's queue.
  assign spill_dest = spill_q.hdr.dest[AdapterW-1:0];
  assign spill_cls  = spill_q.hdr.cls[ClassW-1:0];
  assign spill_aim  = (live_q[spill_dest] != '0) ? live_q[spill_dest] : (spray_mask_i & tx_open_i);

  always_comb begin
    for (int p = 0; p < NumPlanes; p++) spill_free[p] = spill_aim[p] && !xoff_q[p][spill_cls];
  end

  assign spill_take = spill_valid_q && phase_q && spill_aim[next_link]
      && (spill_free[next_link] || (spill_free == '0)) && tx_ready_q[next_link]
      && (flight_q[next_link] == '0);

  always_comb begin
    spill_claim = '0;
    if (spill_take) spill_claim[next_link] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_valid_q <= 1'b0;
      spill_push_q <= 1'b0;
      spill_link_q <= '0;
      ret_rr_q <= '0;
      ret_ready_q <= '0;
    end else begin
      spill_push_q <= spill_take;
      if (spill_take) spill_link_q <= next_link;
      ret_ready_q <= ret_pick;
      for (int l = 0; l < NumPlanes; l++) begin
        if (ret_pick[l]) ret_rr_q <= PlaneW'(l + 1);
      end
      if (ret_take != '0) begin
        spill_valid_q <= 1'b1;
      end else if (spill_push_q) begin
        spill_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret_take != '0) spill_q <= ret_cell;
  end

  // PUSH
  // Stamps come in the second cycle of a slot and handed-back cells in the first, so the
  // two never meet on the shared cell bus.
  always_comb begin
    tx_valid_o = '0;
    if (stamp_valid_i) tx_valid_o[buf_link_q] = 1'b1;
    if (spill_push_q) tx_valid_o[spill_link_q] = 1'b1;
    if (spill_push_q) begin
      tx_cell_o = spill_q;
      tx_cell_o.hdr.plane = PlaneIdW'(spill_link_q);
    end else begin
      tx_cell_o.hdr = hdr;
      tx_cell_o.payload = buf_q.payload;
      tx_cell_o.pcrc = buf_q.pcrc;
    end
  end

  // ASSERTIONS
  `CHB_ASSERT(a_deq_spacing, deq_valid_o |=> !deq_valid_o)
  `CHB_ASSERT(
      a_rsp_expected,
      deq_rsp_valid_i |-> rsp_exp_valid_q[DeqLatency] && deq_rsp_i.voq == rsp_exp_voq_q[DeqLatency])
  `CHB_ASSERT(a_stamp_exact, stamp_valid_i == stamp_exp_q[StampLatency])
  `CHB_ASSERT(a_tx_accepted, (tx_valid_o & ~tx_ready_i) == '0)
  `CHB_ASSERT(a_tx_onehot, $onehot0(tx_valid_o))
  `CHB_ASSERT(a_win_live, win_now |-> live_q[arb_dest][link_q])
  `CHB_ASSERT(a_win_phase, arb_valid |-> phase_q)
  `CHB_ASSERT(a_push_bus, !(stamp_valid_i && spill_push_q))
  `CHB_ASSERT(a_spill_no_win, spill_push_q |-> !phase_q && link_q == spill_link_q ##1 !win_now)
  `CHB_ASSERT(a_spill_taken_once, spill_push_q |-> spill_valid_q && ret_take == '0)
  `CHB_ASSERT_KNOWN(a_upd_known, voq_upd_valid_i)
  `CHB_ASSERT_KNOWN(a_elig_known, elig_valid_i)
  `CHB_ASSERT_KNOWN(a_rsp_known, deq_rsp_valid_i)
  `CHB_ASSERT_KNOWN(a_stamp_known, stamp_valid_i)
  `CHB_ASSERT(a_win_has_token, win_now |-> token_q[arb_cls][arb_dest] != '0)
  `CHB_ASSERT(
      a_token_room,
      elig_valid_i |-> 32'(token_q[elig_i.voq[ClassW-1:0]][elig_i.voq[VoqW-1:ClassW]]) + 32'(elig_i.tokens) <= DeqTokenMax)
  `CHB_ASSERT(a_ret_onehot, $onehot0(ret_ready_o))
  `CHB_ASSERT(a_ret_entry_free, ret_ready_o != '0 |-> !spill_valid_q)
  `CHB_ASSERT(a_ret_spaced, ret_take != '0 |=> ret_ready_o == '0)
  for (genvar l = 0; l < NumPlanes; l++) begin : g_ret_cover
    `CHB_COVER(c_ret_withdrawn, ret_ready_o[l] && !ret_valid_i[l])
    `CHB_COVER(c_ret_class_moved,
               ret_take[l] && ret_cell_i[l].hdr.cls != $past(ret_cell_i[l].hdr.cls))
  end

  `CHB_COVER(c_again, win_valid_q && !phase_q && pre_q[win_cls_q][win_dest_q])
  `CHB_COVER(c_kill, arb_valid && kill)
  `CHB_COVER(c_flight_block, !phase_q && tx_ready_q[link_q] && flight_q[link_q] != '0)

  // SPRAY BALANCE
  // Per flow, the live planes one departed cell ahead. A cell counts toward the live set
  // its decision saw, and a cell decided under a newer set starts the count again.
`ifndef SYNTHESIS
  int unsigned live_gen_q[NumAdapters];
  int unsigned win_gen_q;
  logic [NumPlanes-1:0] win_live_q;
  int unsigned rsp_gen_q[DeqLatency:1];
  logic [NumPlanes-1:0] rsp_live_q[DeqLatency:1];
  logic [NumPlanes-1:0] ahead_q[NumVoqs];
  int unsigned ahead_gen_q[NumVoqs];
  logic [VoqW-1:0] dep_voq;
  logic [NumPlanes-1:0] dep_live;
  logic [NumPlanes-1:0] dep_base;
  logic [NumPlanes-1:0] dep_grown;
  logic balance_ok;

  assign dep_voq = rsp_exp_voq_q[DeqLatency];
  assign dep_live = rsp_live_q[DeqLatency];
  assign dep_base = (ahead_gen_q[dep_voq] == rsp_gen_q[DeqLatency]) ? ahead_q[dep_voq] : '0;
  assign dep_grown = dep_base | (NumPlanes'(1) << rsp_exp_link_q[DeqLatency]);
  assign balance_ok = dep_live[rsp_exp_link_q[DeqLatency]] &&
      !dep_base[rsp_exp_link_q[DeqLatency]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < NumAdapters; d++) live_gen_q[d] <= 0;
      for (int v = 0; v < NumVoqs; v++) begin
        ahead_q[v] <= '0;
        ahead_gen_q[v] <= 0;
      end
      for (int k = 1; k <= DeqLatency; k++) begin
        rsp_gen_q[k]  <= 0;
        rsp_live_q[k] <= '0;
      end
      win_gen_q  <= 0;
      win_live_q <= '0;
    end else begin
      for (int d = 0; d < NumAdapters; d++) begin
        if (live_change[d]) live_gen_q[d] <= live_gen_q[d] + 1;
      end
      if (phase_q) begin
        win_gen_q  <= live_gen_q[arb_dest];
        win_live_q <= live_q[arb_dest];
      end
      rsp_gen_q[1]  <= win_gen_q;
      rsp_live_q[1] <= win_live_q;
      for (int k = 2; k <= DeqLatency; k++) begin
        rsp_gen_q[k]  <= rsp_gen_q[k-1];
        rsp_live_q[k] <= rsp_live_q[k-1];
      end
      if (deq_rsp_valid_i) begin
        ahead_q[dep_voq] <= ((dep_grown & dep_live) == dep_live) ? '0 : dep_grown;
        ahead_gen_q[dep_voq] <= rsp_gen_q[DeqLatency];
      end
    end
  end

  `CHB_ASSERT(a_spray_balance, deq_rsp_valid_i |-> balance_ok)
`endif

endmodule
