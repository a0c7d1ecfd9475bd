// Proof harness of the spray scheduler: per-flow plane counts stay within one.
module chb_formal_spray_balance
  import chb_pkg::*;
(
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
  input logic [NumPlanes-1:0] tx_ready_i,
  input logic [7:0] charge_i,
  input logic [SeqW-1:0] stamp_seq_i
);

  // A dequeue counts towards a live set once the set has held for this many cycles after
  // the cycle it changed in. The unit registers the set, so earlier decisions use the old one.
  localparam int unsigned Settle = 2;
  localparam int unsigned AgeW = 4;
  localparam int unsigned PushDelay = DeqLatency + StampLatency;
  localparam int unsigned NumFlows = NumVoqs;

  // ENVIRONMENT: VOQ MANAGER AND CREDIT UNIT ANSWERS
  // A flush noticed in cycle f fences the dequeues that arrive from f - 7 to f, which get
  // no answer. Every other dequeue is answered.
  localparam int unsigned FlushLead = 8;

  logic [FlushLead:1] start_valid_q;
  logic [FlushLead:1][VoqW-1:0] start_voq_q;
  logic flush_valid;
  logic [VoqW-1:0] flush_voq;
  logic fenced;
  logic answered;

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

  logic [PushDelay:1] pipe_valid_q;  // answered dequeue
  logic [PushDelay:1][VoqW-1:0] pipe_voq_q;
  logic [PushDelay:1][PlaneW-1:0] pipe_link_q;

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
    .tx_ready_i     (tx_ready_i),
    .tx_open_i      ('1),
    .ret_valid_i    ('0),
    .ret_ready_o    (),
    .ret_cell_i     ('0)
  );

  // LINK ROTATION
  // Links take turns every 2 cycles from link 0 after reset. A dequeue shows one cycle after
  // its decision, when the rotation has already moved on.
  logic phase_q;
  logic [PlaneW-1:0] link_q;
  logic [PlaneW-1:0] deq_link;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
      link_q <= '0;
    end else begin
      phase_q <= !phase_q;
      if (phase_q) link_q <= link_q + 1'b1;
    end
  end

  assign deq_link = link_q - 1'b1;

  always_comb begin
    fenced = 1'b0;
    for (int k = 1; k <= FlushLead; k++) begin
      if (start_valid_q[k] && start_voq_q[k] == deq_voq) fenced = 1'b1;
    end
  end

  assign answered = deq_valid && !fenced;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_voq_q <= '0;
      pipe_link_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PushDelay-1:1], answered};
      pipe_voq_q <= {pipe_voq_q[PushDelay-1:1], deq_voq};
      pipe_link_q <= {pipe_link_q[PushDelay-1:1], deq_link};
    end
  end

  // LIVE SET AGE PER DESTINATION
  logic [NumAdapters-1:0][NumPlanes-1:0] live;
  logic [NumAdapters-1:0][NumPlanes-1:0] live_prev_q;
  logic [NumAdapters-1:0][AgeW-1:0] age_q;
  logic [NumAdapters-1:0] changed;

  always_comb begin
    for (int d = 0; d < NumAdapters; d++) begin
      live[d] = spray_mask_i & reach_i[d];
      changed[d] = live[d] != live_prev_q[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_prev_q <= '0;
      age_q <= '0;
    end else begin
      live_prev_q <= live;
      for (int d = 0; d < NumAdapters; d++) begin
        if (changed[d]) age_q[d] <= '0;
        else if (age_q[d] != '1) age_q[d] <= age_q[d] + 1'b1;
      end
    end
  end

  // PLANES AHEAD PER FLOW
  // Counts of answered dequeues within one of each other are kept as the set of live
  // planes one cell ahead, and the set empties when every live plane has caught up.
  logic [NumFlows-1:0][NumPlanes-1:0] ahead_q;
  logic [NumFlows-1:0] fresh_q;  // window not started since the live set changed
  logic [AdapterW-1:0] deq_dest;
  logic counted;
  logic [NumPlanes-1:0] deq_bit;
  logic [NumPlanes-1:0] base;
  logic [NumPlanes-1:0] grown;

  assign deq_dest = deq_voq[VoqW-1:ClassW];
  assign counted = answered && !changed[deq_dest] && age_q[deq_dest] >= AgeW'(Settle);
  assign deq_bit = NumPlanes'(1) << deq_link;
  assign base = fresh_q[deq_voq] ? '0 : ahead_q[deq_voq];
  assign grown = base | deq_bit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
      fresh_q <= '1;
    end else begin
      for (int f = 0; f < NumFlows; f++) begin
        if (changed[f/NumClasses]) fresh_q[f] <= 1'b1;
      end
      if (counted) begin
        ahead_q[deq_voq] <= (grown == live[deq_dest]) ? '0 : grown;
        fresh_q[deq_voq] <= 1'b0;
      end
    end
  end

  // PROPERTIES
  logic within_one;
  logic on_live_plane;
  logic push_expected;
  logic push_matches;

  // A counted decision never goes to a plane already ahead, nor outside the live set.
  assign within_one = !counted || fresh_q[deq_voq] || !ahead_q[deq_voq][deq_link];
  assign on_live_plane = !counted || live[deq_dest][deq_link];

  // Every answered dequeue is pushed on the link it was decided for, with that plane in its header.
  assign push_expected = tx_valid == (pipe_valid_q[PushDelay] ?
                                      NumPlanes'(1) << pipe_link_q[PushDelay] : '0);
  assign push_matches = !stamp_valid ||
      (tx_cell.hdr.plane == PlaneIdW'(pipe_link_q[PushDelay]) &&
       tx_cell.hdr.dest == AdapterIdW'(pipe_voq_q[PushDelay][VoqW-1:ClassW]) &&
       tx_cell.hdr.cls == ClassIdW'(pipe_voq_q[PushDelay][ClassW-1:0]) &&
       tx_cell.hdr.ctype == CellData);

  // Token input rule: a flow never holds more than DeqTokenMax tokens.
  logic tokens_fit;

  assign tokens_fit = !elig_valid_i ||
      32'(u_spray.token_q[elig_i.voq[ClassW-1:0]][elig_i.voq[VoqW-1:ClassW]]) +
      32'(elig_i.tokens) <= DeqTokenMax;

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (rst_ni) assume (tokens_fit);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_within_one : assert (within_one);
      a_on_live_plane : assert (on_live_plane);
      a_push_expected : assert (push_expected);
      a_push_matches : assert (push_matches);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_full_round : cover (counted && !fresh_q[deq_voq] && grown == live[deq_dest] &&
                            live[deq_dest] == '1);
      c_three_planes : cover (counted && !fresh_q[deq_voq] && grown == live[deq_dest] &&
                              $countones(live[deq_dest]) == 3);
      c_push : cover (stamp_valid);
      c_fenced : cover (deq_valid && fenced);
    end
  end
`else
  a_tokens_fit : assume property (@(posedge clk_i) disable iff (!rst_ni) tokens_fit);
  a_within_one : assert property (@(posedge clk_i) disable iff (!rst_ni)
      counted && !fresh_q[deq_voq] |-> !ahead_q[deq_voq][deq_link]);

  a_on_live_plane : assert property (@(posedge clk_i) disable iff (!rst_ni)
      counted |-> live[deq_dest][deq_link]);

  a_push_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
      answered |-> ##PushDelay tx_valid == NumPlanes'(1) << $past(deq_link, PushDelay));

  a_push_only_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid != '0 |-> pipe_valid_q[PushDelay]);

  a_push_matches : assert property (@(posedge clk_i) disable iff (!rst_ni)
      stamp_valid |-> tx_cell.hdr.plane == PlaneIdW'(pipe_link_q[PushDelay]) &&
      tx_cell.hdr.dest == AdapterIdW'(pipe_voq_q[PushDelay][VoqW-1:ClassW]) &&
      tx_cell.hdr.cls == ClassIdW'(pipe_voq_q[PushDelay][ClassW-1:0]) &&
      tx_cell.hdr.ctype == CellData);
`endif

endmodule
