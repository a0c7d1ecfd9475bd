// Proof harness of the spray scheduler: a credited head cell leaves within a bound.
module chb_formal_spray_progress
  import chb_pkg::*;
#(
  parameter int unsigned Bound = 64,
  parameter bit HandBack = 1'b1,  // 0: every link open and no cell handed back
  parameter int unsigned CoverWait = 12
) (
  input logic clk_i,
  input logic rst_ni,
  input spray_cfg_t cfg_i,
  input logic [AdapterIdW-1:0] self_id_i,
  input logic voq_upd_valid_i,
  input voq_upd_t voq_upd_i,
  input logic elig_valid_i,
  input elig_upd_t elig_i,
  input logic flush_start_valid_i,  // the VOQ manager starts a flush, noticed 8 cycles later
  input logic [VoqW-1:0] flush_start_voq_i,
  input logic [NumPlanes-1:0] spray_mask_i,
  input logic [NumAdapters-1:0][NumPlanes-1:0] reach_i,
  input logic [NumPlanes-1:0][NumClasses-1:0] xoff_i,
  input link_cfg_t link_cfg_i,
  input logic init_done_i,
  input logic [NumPlanes-1:0] ctrl_valid_i,
  input logic [NumPlanes-1:0] ready_i,  // each link's PCS, or the link itself when tied off
  input logic [7:0] charge_i,
  input logic [SeqW-1:0] stamp_seq_i,
  input logic [VoqW-1:0] flow_i  // the flow watched, held while out of reset
);

  localparam int unsigned Settle = 2;
  localparam int unsigned AgeW = 2;
  localparam int unsigned WaitW = $clog2(Bound + 2);
  localparam int unsigned PushDelay = DeqLatency + StampLatency;
  localparam int unsigned NumFlows = NumVoqs;

  // ENVIRONMENT: DEQUEUES ANSWERED OUTSIDE A FLUSH FENCE, EVERY DEPARTURE STAMPED
  // A flush noticed in cycle f fences the dequeues of its VOQ that arrive from f - 7 to f.
  localparam int unsigned FlushLead = 8;

  logic [FlushLead:1] start_valid_q;
  logic [FlushLead:1][VoqW-1:0] start_voq_q;
  logic flush_valid;
  logic [VoqW-1:0] flush_voq;
  logic fenced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= '0;
      start_voq_q <= '0;
    end else begin
      start_valid_q <= {start_valid_q[FlushLead-1:1], flush_start_valid_i};
      start_voq_q <= {start_voq_q[FlushLead-1:1], flush_start_voq_i};
    end
  end

  assign flush_valid = start_valid_q[FlushLead];
  assign flush_voq = start_voq_q[FlushLead];

  logic deq_valid;
  logic [VoqW-1:0] deq_voq;
  logic deq_rsp_valid;
  icell_t deq_rsp;
  logic dep_valid;
  departure_t dep;
  logic stamp_valid;
  stamp_t stamp;
  logic [NumPlanes-1:0] tx_valid;
  txcell_t tx_cell;
  logic [NumPlanes-1:0] tx_ready;
  logic [NumPlanes-1:0] tx_open;
  logic [NumPlanes-1:0] ret_valid;
  logic [NumPlanes-1:0] ret_ready;
  txcell_t [NumPlanes-1:0] ret_cell;
  txcell_t [NumPlanes-1:0] ret_hdr;
  txcell_t link_cell;
  logic [NumPlanes-1:0] ctrl_ready;
  logic [PushDelay:1] pipe_valid_q;
  logic [DeqLatency:1][VoqW-1:0] pipe_voq_q;

  always_comb begin
    deq_rsp = '0;
    deq_rsp.voq = pipe_voq_q[DeqLatency];
    deq_rsp.meta.charge = charge_i;
    deq_rsp.meta.fill = 8'(PayloadBytes);
    deq_rsp.meta.first_offset = OffsetNone;
    stamp = '0;
    stamp.seq = stamp_seq_i;
  end

  assign deq_rsp_valid = pipe_valid_q[DeqLatency];
  assign stamp_valid = pipe_valid_q[PushDelay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_voq_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PushDelay-1:1], deq_valid && !fenced};
      pipe_voq_q <= {pipe_voq_q[DeqLatency-1:1], deq_voq};
    end
  end

  always_comb begin
    fenced = 1'b0;
    for (int k = 1; k <= FlushLead; k++) begin
      if (start_valid_q[k] && start_voq_q[k] == deq_voq) fenced = 1'b1;
    end
  end

  // UNIT
  chb_spray u_spray (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .self_id_i      (self_id_i),
    .voq_upd_valid_i(voq_upd_valid_i),
    .voq_upd_i      (voq_upd_i),
    .elig_valid_i   (elig_valid_i),
    .elig_i         (elig_i),
    .flush_valid_i  (flush_valid),
    .flush_voq_i    (flush_voq),
    .spray_mask_i   (spray_mask_i),
    .reach_i        (reach_i),
    .xoff_i         (xoff_i),
    .deq_valid_o    (deq_valid),
    .deq_voq_o      (deq_voq),
    .deq_rsp_valid_i(deq_rsp_valid),
    .deq_rsp_i      (deq_rsp),
    .dep_valid_o    (dep_valid),
    .dep_o          (dep),
    .stamp_valid_i  (stamp_valid),
    .stamp_i        (stamp),
    .tx_valid_o     (tx_valid),
    .tx_cell_o      (tx_cell),
    .tx_ready_i     (tx_ready),
    .tx_open_i      (tx_open),
    .ret_valid_i    (ret_valid),
    .ret_ready_o    (ret_ready),
    .ret_cell_i     (ret_hdr)
  );

  // LINK TRANSMITTERS
  // The links are whole, so room, the long stall and every hand-back follow their own
  // rules, and the PCS ready, xoff, the plane mask and control cells are free. Cells cross
  // without payload, which no rule reads.
  if (HandBack) begin : g_links
    always_comb begin
      link_cell = '0;
      link_cell.hdr = tx_cell.hdr;
      for (int l = 0; l < NumPlanes; l++) begin
        ret_hdr[l] = '0;
        ret_hdr[l].hdr = ret_cell[l].hdr;
      end
    end

    for (genvar l = 0; l < NumPlanes; l++) begin : g_link
      ctrl_cell_t ctrl_cell;

      always_comb begin
        ctrl_cell = '0;
        ctrl_cell.msg_count = 4'd1;
      end

      chb_link_tx #(
        .LinkId(l)
      ) u_link_tx (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cfg_i       (link_cfg_i),
        .self_id_i   (self_id_i),
        .init_done_i (init_done_i),
        .data_valid_i(tx_valid[l]),
        .data_ready_o(tx_ready[l]),
        .data_cell_i (link_cell),
        .ctrl_valid_i(ctrl_valid_i[l]),
        .ctrl_ready_o(ctrl_ready[l]),
        .ctrl_cell_i (ctrl_cell),
        .ctrl_owed_o (),
        .xoff_i      (xoff_i[l]),
        .plane_live_i(spray_mask_i[l]),
        .gap_timeout_i(16'd300),
        .data_open_o (tx_open[l]),
        .ret_valid_o (ret_valid[l]),
        .ret_ready_i (ret_ready[l]),
        .ret_cell_o  (ret_cell[l]),
        .tx_valid_o  (),
        .tx_start_o  (),
        .tx_data_o   (),
        .tx_ready_i  (ready_i[l])
      );
    end
  end else begin : g_tied
    // Restricted environment: the ready is free and no link stalls or hands back.
    assign link_cell = '0;
    assign ret_cell = '0;
    assign ret_hdr = '0;
    assign ctrl_ready = '0;
    assign tx_ready = ready_i;
    assign tx_open = '1;
    assign ret_valid = '0;
  end

  // FLOW STATE SEEN AT THE INPUTS
  // A flow is credited while the scheduler holds dequeue tokens for it.
  logic [NumFlows-1:0] nonempty_q;
  logic [NumFlows-1:0] credited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
    end else begin
      if (voq_upd_valid_i) nonempty_q[voq_upd_i.voq] <= voq_upd_i.cells != '0;
      if (flush_valid) nonempty_q[flush_voq] <= 1'b0;
    end
  end

  always_comb begin
    for (int v = 0; v < NumFlows; v++) begin
      credited_q[v] = u_spray.token_q[v%NumClasses][v/NumClasses] != '0;
    end
  end

  // Token input rule: a flow never holds more than DeqTokenMax tokens.
  logic tokens_fit;

  assign tokens_fit = !elig_valid_i ||
      32'(u_spray.token_q[elig_i.voq[ClassW-1:0]][elig_i.voq[VoqW-1:ClassW]]) +
      32'(elig_i.tokens) <= DeqTokenMax;

  // CONDITIONS
  logic [AdapterW-1:0] dest;
  logic [ClassW-1:0] cls;
  logic [NumPlanes-1:0] live;
  logic [NumPlanes-1:0] live_prev_q;
  logic [AgeW-1:0] age_q;
  logic [NumPlanes-1:0] used;
  logic [PlaneW-1:0] plane;
  logic plane_found;
  logic higher_busy;
  logic [NumAdapters-1:0] pref;
  logic fair;
  logic ready;
  logic leaves;
  logic waiting;

  assign dest = flow_i[VoqW-1:ClassW];
  assign cls = flow_i[ClassW-1:0];
  assign live = spray_mask_i & tx_open & reach_i[dest];
  assign used = u_spray.used_q[cls][dest];
  assign pref = u_spray.pref[cls];

  // The flow may go on every live plane not used in its round, and the wait is counted
  // on the lowest of them.
  always_comb begin
    plane = '0;
    plane_found = 1'b0;
    for (int k = 0; k < NumPlanes; k++) begin
      if (!plane_found && live[k] && !used[k]) begin
        plane_found = 1'b1;
        plane = PlaneW'(k);
      end
    end
  end

  // Strict priority and the threshold preference may hold the flow back without limit. A flush
  // notice kills the decisions of its flow for three cycles, and a killed decision leaves its
  // link slot unused, so any flush notice restarts the count. A flow of a higher class
  // competes while it holds a token, whatever its last VOQ update showed, because the
  // scheduler requests on tokens alone.
  always_comb begin
    higher_busy = 1'b0;
    for (int f = 0; f < NumFlows; f++) begin
      if (ClassW'(f % NumClasses) < cls && credited_q[f]) higher_busy = 1'b1;
    end
  end

  assign fair = !higher_busy && (pref == '0 || pref[dest]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_prev_q <= '0;
      age_q <= '0;
    end else begin
      live_prev_q <= live;
      if (live != live_prev_q) age_q <= '0;
      else if (age_q != '1) age_q <= age_q + 1'b1;
    end
  end

  assign ready = nonempty_q[flow_i] && credited_q[flow_i] && plane_found &&
      live == live_prev_q && age_q >= AgeW'(Settle) && !xoff_i[plane][cls] && tx_ready[plane] &&
      !flush_valid && fair;
  assign leaves = deq_valid && deq_voq == flow_i;
  assign waiting = ready && !leaves;

  // WAIT COUNTER
  logic [WaitW-1:0] wait_q;  // consecutive cycles waiting before this one

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= '0;
    else if (!waiting) wait_q <= '0;
    else if (wait_q != '1) wait_q <= wait_q + 1'b1;
  end

  // PROPERTIES
  logic within_bound;

  assign within_bound = !waiting || wait_q < WaitW'(Bound);

  // PROOF AIDS
  // Facts of every reachable state that the induction cannot see from a window of cycles.
  // A link's flight count is either zero or set by a win at that link's own turn, so it
  // follows the fixed rotation. Decisions come only in the second cycle of a slot. Once
  // the live set has held for two cycles, the unit has registered it. With the hand-back
  // ports tied off the spill entry stays empty, so it claims no link slot. The last two
  // aids hold only then.
  localparam int unsigned Rotation = 2 * NumPlanes;
  localparam int unsigned FlightCycles = 10;

  logic [NumPlanes-1:0] flight_ok;
  logic phase_ok;
  logic live_ok;
  logic spill_ok;

  always_comb begin
    for (int l = 0; l < NumPlanes; l++) begin
      logic [$clog2(Rotation)-1:0] since;
      logic [3:0] flight;
      since = $clog2(Rotation)'(2 * u_spray.link_q + u_spray.phase_q - 2 * l - 1);
      flight = 4'(u_spray.flight_q[l]);
      flight_ok[l] = flight == '0 || 32'(flight) == FlightCycles + 1 - 32'(since) ||
          (32'(since) + Rotation <= FlightCycles &&
           32'(flight) == FlightCycles + 1 - Rotation - 32'(since));
    end
  end

  assign phase_ok = (!u_spray.u_arb.cand_valid_q || u_spray.phase_q) &&
      (!u_spray.u_arb.take_q || (!u_spray.phase_q &&
                                 u_spray.u_arb.take_link_q == u_spray.link_q - 1'b1)) &&
      (u_spray.phase_q || u_spray.u_arb.rr_link_q == u_spray.u_arb.rr_q[u_spray.link_q]);
  assign live_ok = age_q < AgeW'(Settle) || u_spray.live_q[dest] == live_prev_q;
  assign spill_ok = !u_spray.spill_valid_q && !u_spray.spill_push_q;

  // Cycles left in the wait, at worst. The plane's link compares requests every Rotation
  // cycles (turn) and answers in the next cycle. A turn won by another destination of the
  // class moves the round-robin pointer past it and closes the link for the next turn, so
  // each destination between the pointer and the flow costs two turns. A turn may also be
  // closed by an earlier win, or come before the flow's request is known, in the first
  // cycle of a wait, when any flow may win it.
  localparam int unsigned TurnW = $clog2(Rotation);
  localparam int unsigned LeftW = 8;

  logic [TurnW-1:0] to_turn;
  logic [AdapterW-1:0] rr_next;
  logic [AdapterW-1:0] ahead;
  logic [AdapterW-1:0] ahead_worst;
  logic win_here;
  logic flow_wins;
  logic open_turn;
  logic known_turn;
  logic [LeftW-1:0] left;

  assign to_turn = TurnW'(2 * plane - 2 * u_spray.link_q - u_spray.phase_q);
  assign win_here = u_spray.win_now && u_spray.link_q == plane;
  assign flow_wins = win_here && u_spray.arb_dest == dest && u_spray.arb_cls == cls;

  always_comb begin
    if (win_here && u_spray.arb_cls == cls) rr_next = u_spray.arb_dest + 1'b1;
    else if (u_spray.u_arb.take_q && u_spray.u_arb.take_link_q == plane &&
             u_spray.u_arb.take_cls_q == cls)
      rr_next = u_spray.u_arb.take_next_q;
    else rr_next = u_spray.u_arb.rr_q[plane][cls];
  end

  assign ahead = dest - rr_next;
  assign ahead_worst = (ahead < AdapterW'(2)) ? AdapterW'(2) : ahead;
  assign open_turn = 32'(u_spray.flight_q[plane]) <= 32'(to_turn) && !win_here;
  assign known_turn = 32'(wait_q) + 32'(to_turn) >= 1;

  always_comb begin
    if (flow_wins) left = '0;
    else if (!open_turn) left = LeftW'(to_turn) + LeftW'(1 + Rotation) + LeftW'(2 * Rotation) * LeftW'(ahead);
    else if (!known_turn) left = LeftW'(1 + 2 * Rotation) + LeftW'(2 * Rotation) * LeftW'(ahead_worst);
    else left = LeftW'(to_turn) + LeftW'(1) + LeftW'(2 * Rotation) * LeftW'(ahead);
  end

  logic rank_ok;

  assign rank_ok = !waiting || 32'(wait_q) + 32'(left) < Bound;

`ifdef FORMAL
  logic first_q = 1'b1;
  logic [VoqW-1:0] flow_q;
  link_cfg_t link_cfg_q;
  logic init_done_q;
  logic rst_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    flow_q <= flow_i;
    link_cfg_q <= link_cfg_i;
    init_done_q <= init_done_i;
    rst_q <= rst_ni;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!first_q) assume (flow_i == flow_q);
    if (rst_ni) assume (tokens_fit);
    if (rst_ni && rst_q) assume (link_cfg_i == link_cfg_q);
    if (rst_ni && rst_q && init_done_q) assume (init_done_i);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_within_bound : assert (within_bound);
      a_flight_ok : assert (flight_ok == '1);
      a_phase_ok : assert (phase_ok);
      a_live_ok : assert (live_ok);
    end
    if (rst_ni && !HandBack) begin
      a_spill_ok : assert (spill_ok);
      a_rank_ok : assert (rank_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) c_long_wait : cover (waiting && wait_q == WaitW'(CoverWait));
    if (rst_ni && HandBack) begin
      c_handback : cover ((ret_valid & ret_ready) != '0);
      c_spill_in_wait : cover (waiting && u_spray.spill_push_q && u_spray.spill_link_q == plane);
    end
  end
`else
  a_flow_held : assume property (@(posedge clk_i) disable iff (!rst_ni) $stable(flow_i));
  a_tokens_fit : assume property (@(posedge clk_i) disable iff (!rst_ni) tokens_fit);
  a_link_cfg_held : assume property (@(posedge clk_i) disable iff (!rst_ni) $stable(link_cfg_i));
  a_init_held : assume property (@(posedge clk_i) disable iff (!rst_ni)
      init_done_i |=> init_done_i);

  a_within_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting [* Bound] |=> !waiting);
  a_flight_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) flight_ok == '1);
  a_phase_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) phase_ok);
  a_live_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) live_ok);
  a_spill_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) HandBack || spill_ok);
  a_rank_ok : assert property (@(posedge clk_i) disable iff (!rst_ni) HandBack || rank_ok);
`endif

endmodule
