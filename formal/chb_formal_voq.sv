// Proof harness of the VOQ manager: the free list and the queues conserve cells.
module chb_formal_voq
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input voq_cfg_t cfg_i,
  input logic [1:0] adm_req_valid_i,
  input adm_req_t [1:0] adm_req_i,
  input logic cell_valid_i,
  input logic [VoqW-1:0] cell_voq_i,
  input logic [7:0] cell_charge_i,
  input logic deq_valid_i,
  input logic [VoqW-1:0] deq_voq_i,
  input logic ph_flush_valid_i,
  input logic [AdapterW-1:0] ph_flush_dest_i,
  input logic sw_flush_valid_i,
  input logic [VoqW-1:0] sw_flush_voq_i,
  output logic cell_ready_o,
  output logic init_done_o
);

  localparam int unsigned Cells = IngressCells;
  localparam int unsigned CountW = IcellW + 1;

  // UNIT
  // Payload, CRC and the other meta fields only travel through the cell banks.
  icell_t icell;
  logic [1:0] adm_rsp_valid;
  logic [1:0] adm_rsp_ok;
  logic deq_rsp_valid;
  icell_t deq_rsp;
  logic upd_valid;
  voq_upd_t upd;
  logic flush_valid;
  logic [VoqW-1:0] flush_voq;
  voq_ev_t ev;

  always_comb begin
    icell = '0;
    icell.voq = cell_voq_i;
    icell.meta.charge = cell_charge_i;
  end

  chb_voq_mgr u_voq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_i),
    .adm_req_valid_i (adm_req_valid_i),
    .adm_req_i       (adm_req_i),
    .adm_rsp_valid_o (adm_rsp_valid),
    .adm_rsp_ok_o    (adm_rsp_ok),
    .adm_ret_valid_i (1'b0),
    .adm_ret_i       ('0),
    .cell_valid_i    (cell_valid_i),
    .cell_ready_o    (cell_ready_o),
    .cell_i          (icell),
    .deq_valid_i     (deq_valid_i),
    .deq_voq_i       (deq_voq_i),
    .deq_rsp_valid_o (deq_rsp_valid),
    .deq_rsp_o       (deq_rsp),
    .upd_valid_o     (upd_valid),
    .upd_o           (upd),
    .ph_flush_valid_i(ph_flush_valid_i),
    .ph_flush_dest_i (ph_flush_dest_i),
    .sw_flush_valid_i(sw_flush_valid_i),
    .sw_flush_voq_i  (sw_flush_voq_i),
    .flush_valid_o   (flush_valid),
    .flush_voq_o     (flush_voq),
    .init_done_o     (init_done_o),
    .ev_o            (ev)
  );

  // INPUT RULES
  logic stall_q;
  logic [VoqW-1:0] stall_voq_q;
  logic [7:0] stall_charge_q;
  logic deq_prev_q;
  logic sw_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
      stall_voq_q <= '0;
      stall_charge_q <= '0;
      deq_prev_q <= 1'b0;
      sw_prev_q <= 1'b0;
    end else begin
      stall_q <= cell_valid_i && !cell_ready_o;
      stall_voq_q <= cell_voq_i;
      stall_charge_q <= cell_charge_i;
      deq_prev_q <= deq_valid_i;
      sw_prev_q <= sw_flush_valid_i;
    end
  end

  // UNIT EVENTS
  // Cell moves, named by the unit's own signals
  logic slot_start;
  logic alloc;
  logic [IcellW-1:0] alloc_cell;
  logic from_list;
  logic link_in;
  logic [IcellW-1:0] link_cell;
  logic [VoqW-1:0] link_voq;
  logic take_out;
  logic [IcellW-1:0] out_cell;
  logic [VoqW-1:0] out_voq;
  logic [CountW-1:0] out_count;  // cells of that VOQ when it is read
  logic spill;
  logic [IcellW-1:0] spill_cell;
  logic splice;
  logic [VoqW-1:0] splice_voq;
  logic [CountW-1:0] splice_count;
  logic [IcellW-1:0] splice_head;
  logic [IcellW-1:0] splice_tail;
  logic [VoqW-1:0] enq_voq;
  logic [CountW-1:0] enq_count;

  assign slot_start = !u_voq.phase_q;
  assign alloc = slot_start && u_voq.enq_go;
  assign alloc_cell = u_voq.alloc_cell;
  assign from_list = u_voq.alloc_list;
  assign link_in = !slot_start && u_voq.s1_enq_valid_q;
  assign link_cell = u_voq.s1_cell_q;
  assign link_voq = u_voq.s1_enq_voq_q;
  assign take_out = !slot_start && u_voq.deq_ok;
  assign out_cell = u_voq.deq_state.head;
  assign out_voq = u_voq.s1_deq_voq_q;
  assign out_count = u_voq.deq_state.cells;
  assign spill = u_voq.spill;
  assign spill_cell = u_voq.recycle_cell_q[1];
  assign splice = !slot_start && u_voq.s1_flush_valid_q;
  assign splice_voq = u_voq.s1_flush_voq_q;
  assign splice_count = u_voq.ev_state.cells;
  assign splice_head = u_voq.ev_state.head;
  assign splice_tail = u_voq.ev_state.tail;
  assign enq_voq = u_voq.s1_enq_voq_q;
  assign enq_count = u_voq.same ? u_voq.deq_state.cells : u_voq.ev_state.cells;

  // SHADOW OWNERSHIP
  // Every cell is queued in one VOQ, on the free list, never used, or in transit: just
  // allocated, or freed by a dequeue and waiting in the recycle stage. Counts are kept
  // alongside the sets so that no check has to add up the sets.
  logic [Cells-1:0] queued_q;
  logic [Cells-1:0][VoqW-1:0] owner_q;
  logic [Cells-1:0] listed_q;
  logic [NumVoqs-1:0][CountW-1:0] voq_count_q;
  logic [CountW-1:0] queued_count_q;
  logic [CountW-1:0] listed_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      owner_q <= '0;
      listed_q <= '0;
      voq_count_q <= '0;
      queued_count_q <= '0;
      listed_count_q <= '0;
    end else begin
      if (alloc && from_list) listed_q[alloc_cell] <= 1'b0;
      if (spill) listed_q[spill_cell] <= 1'b1;
      if (take_out) queued_q[out_cell] <= 1'b0;
      if (link_in) begin
        queued_q[link_cell] <= 1'b1;
        owner_q[link_cell] <= link_voq;
      end
      if (splice) begin
        for (int c = 0; c < Cells; c++) begin
          if (queued_q[c] && owner_q[c] == splice_voq) begin
            queued_q[c] <= 1'b0;
            listed_q[c] <= 1'b1;
          end
        end
      end

      for (int v = 0; v < NumVoqs; v++) begin
        logic [CountW-1:0] n;
        n = voq_count_q[v];
        if (take_out && out_voq == VoqW'(v)) n = n - 1'b1;
        if (link_in && link_voq == VoqW'(v)) n = n + 1'b1;
        if (splice && splice_voq == VoqW'(v)) n = '0;
        voq_count_q[v] <= n;
      end
      queued_count_q <= queued_count_q + CountW'(link_in) - CountW'(take_out) -
          (splice ? voq_count_q[splice_voq] : '0);
      listed_count_q <= listed_count_q + CountW'(spill) - CountW'(alloc && from_list) +
          (splice ? voq_count_q[splice_voq] : '0);
    end
  end

  logic [Cells-1:0] fresh;
  logic [Cells-1:0] one_place;
  logic [1:0] recycling;
  logic staged;

  assign recycling = u_voq.recycle_valid_q;
  assign staged = !slot_start && u_voq.s1_enq_valid_q;

  always_comb begin
    for (int c = 0; c < Cells; c++) begin
      logic [2:0] places;
      fresh[c] = CountW'(c) >= u_voq.fresh_q;
      places = 3'(queued_q[c]) + 3'(listed_q[c]) + 3'(fresh[c]) +
          3'(recycling[0] && u_voq.recycle_cell_q[0] == IcellW'(c)) +
          3'(recycling[1] && u_voq.recycle_cell_q[1] == IcellW'(c)) +
          3'(staged && u_voq.s1_cell_q == IcellW'(c));
      one_place[c] = places == 3'd1;
    end
  end

  // PROPERTIES
  logic conserved;
  logic alloc_free;
  logic out_owned;
  logic spill_free;
  logic splice_owned;
  logic counts_agree;

  // Free cells, queued cells and cells in transit add up to the buffer.
  assign conserved = u_voq.free_count_q + (CountW'(Cells) - u_voq.fresh_q) +
      CountW'(recycling[0]) + CountW'(recycling[1]) + CountW'(staged) + queued_count_q ==
      CountW'(Cells) && u_voq.free_count_q == listed_count_q && u_voq.fresh_q <= CountW'(Cells);

  // A new cell comes from the free list, the recycle stage or the unused cells, and from
  // nowhere else.
  assign alloc_free = !alloc || (!queued_q[alloc_cell] &&
      (from_list ? listed_q[alloc_cell] : !listed_q[alloc_cell]) &&
      (u_voq.alloc_recycle || from_list || fresh[alloc_cell]));

  // A dequeue finds the count of cells its VOQ holds and takes one of them.
  assign out_owned = !(!slot_start && u_voq.s1_deq_valid_q) ||
      (out_count == voq_count_q[out_voq] &&
       (!take_out || (queued_q[out_cell] && owner_q[out_cell] == out_voq)));

  assign spill_free = !spill || (!queued_q[spill_cell] && !listed_q[spill_cell]);

  // A flush moves exactly the cells of its VOQ, from head to tail.
  assign splice_owned = !splice || (splice_count == voq_count_q[splice_voq] &&
      (splice_count == '0 ||
       (queued_q[splice_head] && owner_q[splice_head] == splice_voq &&
        queued_q[splice_tail] && owner_q[splice_tail] == splice_voq)));

  // An enqueue finds the count of cells its VOQ holds.
  assign counts_agree = !link_in || enq_count == voq_count_q[enq_voq];

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (rst_ni) begin
      if (stall_q) assume (cell_valid_i && cell_voq_i == stall_voq_q && cell_charge_i == stall_charge_q);
      if (deq_prev_q) assume (!deq_valid_i);
      if (sw_prev_q) assume (!sw_flush_valid_i);
      if (!init_done_o) assume (!deq_valid_i);
      assume (cell_charge_i <= 8'(PayloadBytes));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_one_place : assert (&one_place);
      a_conserved : assert (conserved);
      a_alloc_free : assert (alloc_free);
      a_out_owned : assert (out_owned);
      a_spill_free : assert (spill_free);
      a_splice_owned : assert (splice_owned);
      a_counts_agree : assert (counts_agree);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_alloc_from_list : cover (alloc && from_list);
      c_alloc_recycled : cover (alloc && u_voq.alloc_recycle);
      c_splice : cover (splice && splice_count > CountW'(1));
      c_same_slot : cover (take_out && u_voq.same);
    end
  end
`else
  a_cell_held : assume property (@(posedge clk_i) disable iff (!rst_ni)
      cell_valid_i && !cell_ready_o |=> cell_valid_i && $stable(cell_voq_i) &&
      $stable(cell_charge_i));
  a_deq_spaced : assume property (@(posedge clk_i) disable iff (!rst_ni)
      deq_valid_i |=> !deq_valid_i);
  a_sw_spaced : assume property (@(posedge clk_i) disable iff (!rst_ni)
      sw_flush_valid_i |=> !sw_flush_valid_i);
  a_deq_after_init : assume property (@(posedge clk_i) disable iff (!rst_ni)
      deq_valid_i |-> init_done_o);
  a_charge_range : assume property (@(posedge clk_i) disable iff (!rst_ni)
      cell_charge_i <= 8'(PayloadBytes));

  a_one_place : assert property (@(posedge clk_i) disable iff (!rst_ni) &one_place);
  a_conserved : assert property (@(posedge clk_i) disable iff (!rst_ni) conserved);
  a_alloc_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc |-> !queued_q[alloc_cell] && (from_list ? listed_q[alloc_cell] : !listed_q[alloc_cell]) &&
      (u_voq.alloc_recycle || from_list || fresh[alloc_cell]));
  a_out_owned : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !slot_start && u_voq.s1_deq_valid_q |-> out_count == voq_count_q[out_voq] &&
      (!take_out || (queued_q[out_cell] && owner_q[out_cell] == out_voq)));
  a_spill_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
      spill |-> !queued_q[spill_cell] && !listed_q[spill_cell]);
  a_splice_owned : assert property (@(posedge clk_i) disable iff (!rst_ni)
      splice |-> splice_count == voq_count_q[splice_voq] &&
      (splice_count == '0 || (queued_q[splice_head] && owner_q[splice_head] == splice_voq &&
                              queued_q[splice_tail] && owner_q[splice_tail] == splice_voq)));
  a_counts_agree : assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_in |-> enq_count == voq_count_q[enq_voq]);
`endif

endmodule
