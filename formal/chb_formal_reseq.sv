// Proof harness of the resequencer: release order and one outcome per arrival.
module chb_formal_reseq
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input rsq_cfg_t cfg_i,
  input logic [NumPlanes-1:0] rx_live_i,
  input logic arr_valid_i,
  input rsq_arrival_t arr_i,
  input logic out_ready_i,
  output logic arr_ready_o
);

  localparam int unsigned Slots = 8;
  localparam int unsigned SlotW = $clog2(Slots);

  // UNIT
  logic out_valid;
  rsq_out_t out;
  logic done_valid;
  seq_done_t done;
  logic init_done;
  rsq_ev_t ev;

  chb_reseq u_reseq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cfg_i       (cfg_i),
    .rx_live_i   (rx_live_i),
    .arr_valid_i (arr_valid_i),
    .arr_ready_o (arr_ready_o),
    .arr_i       (arr_i),
    .out_valid_o (out_valid),
    .out_ready_i (out_ready_i),
    .out_o       (out),
    .done_valid_o(done_valid),
    .done_o      (done),
    .init_done_o (init_done),
    .ev_o        (ev)
  );

  logic accept;
  logic out_fire;
  logic [2:0] drops;

  assign accept = arr_valid_i && arr_ready_o;
  assign out_fire = out_valid && out_ready_i;
  assign drops = 3'(ev.duplicate) + 3'(ev.late) + 3'(ev.out_of_window) + 3'(ev.ahead_drop) +
      3'(ev.unsynced) + 3'(ev.stash_full);

  // INPUT RULES
  logic stall_q;
  rsq_arrival_t stall_arr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
      stall_arr_q <= '0;
    end else begin
      stall_q <= arr_valid_i && !arr_ready_o;
      stall_arr_q <= arr_i;
    end
  end

  // REFERENCE NEXT EXPECTED
  // In-order classification of every accepted arrival, in acceptance order
  logic [NumContexts-1:0][SeqW-1:0] expect_q;
  logic predict_release;

  assign predict_release = arr_i.seq == expect_q[arr_i.ctx];

  // ARRIVALS IN FLIGHT
  // Every accepted arrival waits here, in order, until its output item is taken.
  logic [Slots-1:0][CtxW-1:0] slot_ctx_q;
  logic [Slots-1:0][HandleW-1:0] slot_handle_q;
  logic [Slots-1:0] slot_release_q;  // predicted by the reference
  logic [Slots-1:0] slot_noticed_q;  // release notice seen
  logic [SlotW-1:0] wr_q;
  logic [SlotW-1:0] rd_q;
  logic [SlotW:0] count_q;

  // Arrival pipeline up to the release notice and the drop pulse
  logic [2:1] acc_q;
  logic [2:1] acc_release_q;
  logic [2:1][SlotW-1:0] acc_slot_q;
  logic [2:1][CtxW-1:0] acc_ctx_q;
  logic [2:1][SeqW-1:0] acc_seq_q;
  logic [2:1][31:0] acc_cum_q;

  // Last released sequence per context, taken from the release notices
  logic [NumContexts-1:0][SeqW-1:0] last_seq_q;
  logic [NumContexts-1:0] last_valid_q;
  logic [SeqW-1:0] advance;
  logic head_noticed;

  assign head_noticed = slot_noticed_q[rd_q] || (done_valid && acc_slot_q[2] == rd_q);
  assign advance = acc_seq_q[2] - last_seq_q[acc_ctx_q[2]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
      slot_ctx_q <= '0;
      slot_handle_q <= '0;
      slot_release_q <= '0;
      slot_noticed_q <= '0;
      wr_q <= '0;
      rd_q <= '0;
      count_q <= '0;
      acc_q <= '0;
      acc_release_q <= '0;
      acc_slot_q <= '0;
      acc_ctx_q <= '0;
      acc_seq_q <= '0;
      acc_cum_q <= '0;
      last_seq_q <= '0;
      last_valid_q <= '0;
    end else begin
      if (accept) begin
        if (predict_release) expect_q[arr_i.ctx] <= arr_i.seq + 1'b1;
        slot_ctx_q[wr_q] <= arr_i.ctx;
        slot_handle_q[wr_q] <= arr_i.handle;
        slot_release_q[wr_q] <= predict_release;
        slot_noticed_q[wr_q] <= 1'b0;
        wr_q <= wr_q + 1'b1;
      end
      if (out_fire) rd_q <= rd_q + 1'b1;
      count_q <= count_q + (SlotW + 1)'(accept) - (SlotW + 1)'(out_fire);

      acc_q <= {acc_q[1], accept};
      acc_release_q <= {acc_release_q[1], predict_release};
      acc_slot_q <= {acc_slot_q[1], wr_q};
      acc_ctx_q <= {acc_ctx_q[1], arr_i.ctx};
      acc_seq_q <= {acc_seq_q[1], arr_i.seq};
      acc_cum_q <= {acc_cum_q[1], arr_i.credit_cum};

      if (done_valid) begin
        slot_noticed_q[acc_slot_q[2]] <= 1'b1;
        last_seq_q[acc_ctx_q[2]] <= acc_seq_q[2];
        last_valid_q[acc_ctx_q[2]] <= 1'b1;
      end
    end
  end

  // PROPERTIES
  logic release_in_order;
  logic one_outcome;
  logic notice_matches;
  logic item_matches;
  logic within_slots;

  // A released sequence is ahead of the last one of its context and inside the window.
  assign release_in_order = !(done_valid && last_valid_q[acc_ctx_q[2]]) ||
      (advance != '0 && advance < SeqW'(SeqWindow));

  // Each accepted arrival is released or counted as dropped, once, two cycles later.
  assign one_outcome = (3'(done_valid) + drops) == 3'(acc_q[2]);

  assign notice_matches = !done_valid ||
      (done.ctx == acc_ctx_q[2] && !done.skipped && done.credit_cum == acc_cum_q[2]);

  // Each arrival gives one output item, in arrival order, released exactly when its notice is.
  assign item_matches = !out_fire ||
      (count_q != '0 && out.ctx == slot_ctx_q[rd_q] && out.handle == slot_handle_q[rd_q] &&
       (out.kind == RsqRelease) == head_noticed && out.kind != RsqGap);

  assign within_slots = count_q <= (SlotW + 1)'(Slots - 1);

`ifdef FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (rst_ni && stall_q) assume (arr_valid_i && arr_i == stall_arr_q);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_release_in_order : assert (release_in_order);
      a_one_outcome : assert (one_outcome);
      a_notice_matches : assert (notice_matches);
      a_item_matches : assert (item_matches);
      a_within_slots : assert (within_slots);
    end
  end

  // PROOF AIDS
  // Induction needs the context RAM, the classify stage and the output FIFO tied to the
  // reference. These name internals of the in-order form.
  logic [NumContexts-1:0] ram_agrees;
  logic [NumContexts-1:0] init_agrees;
  logic [NumContexts-1:0] last_agrees;
  logic [3:0] fifo_agrees;
  logic stage_agrees;
  logic notice_predicted;
  logic [SlotW:0] unit_count;
  logic [1:0] unit_rd;
  logic [Slots-1:0] slot_settled;

  assign unit_count = (SlotW + 1)'(u_reseq.u_out_fifo.count_q) + (SlotW + 1)'(u_reseq.s1_valid_q);
  assign unit_rd = u_reseq.u_out_fifo.rd_ptr_q;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      logic [SeqW-1:0] next;
      logic [SeqW-1:0] pending;
      next = u_reseq.u_ctx_ram.g_flops.mem_q[c][SeqW-1:0];
      if (u_reseq.s1_valid_q && u_reseq.s1_arr_q.ctx == CtxW'(c)) next = u_reseq.updated.next;
      ram_agrees[c] = !init_done || (next == expect_q[c]);
      init_agrees[c] = init_done || (expect_q[c] == '0 && !last_valid_q[c] &&
          (c >= int'(u_reseq.init_ctx_q) || u_reseq.u_ctx_ram.g_flops.mem_q[c][SeqW-1:0] == '0));
      pending = SeqW'(acc_q[1] && acc_release_q[1] && acc_ctx_q[1] == CtxW'(c)) +
          SeqW'(acc_q[2] && acc_release_q[2] && acc_ctx_q[2] == CtxW'(c));
      last_agrees[c] = expect_q[c] == (last_valid_q[c] ? last_seq_q[c] + 1'b1 : '0) + pending;
    end
    for (int i = 0; i < Slots; i++) begin
      logic [SlotW-1:0] slot;
      logic young;
      slot = rd_q + SlotW'(i);
      young = (acc_q[1] && acc_slot_q[1] == slot) || (acc_q[2] && acc_slot_q[2] == slot);
      slot_settled[i] = ((SlotW + 1)'(i) >= count_q) ||
          (young ? !slot_noticed_q[slot] : slot_noticed_q[slot] == slot_release_q[slot]);
    end
    for (int i = 0; i < 4; i++) begin
      rsq_out_t entry;
      logic [SlotW-1:0] slot;
      entry = u_reseq.u_out_fifo.mem_q[2'(unit_rd + 2'(i))];
      slot = rd_q + SlotW'(i);
      fifo_agrees[i] = (i >= int'(u_reseq.u_out_fifo.count_q)) ||
          (entry.ctx == slot_ctx_q[slot] && entry.handle == slot_handle_q[slot] &&
           (entry.kind == RsqRelease) == slot_release_q[slot] && entry.kind != RsqGap);
    end
  end

  assign stage_agrees = (u_reseq.s1_valid_q == acc_q[1]) &&
      (!acc_q[1] || (u_reseq.s1_arr_q.ctx == acc_ctx_q[1] && u_reseq.s1_arr_q.seq == acc_seq_q[1] &&
                     u_reseq.s1_arr_q.handle == slot_handle_q[wr_q - 1'b1] &&
                     u_reseq.s1_arr_q.credit_cum == acc_cum_q[1]));
  assign notice_predicted = (done_valid == (acc_q[2] && acc_release_q[2]));

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      h_ram_agrees : assert (&ram_agrees);
      h_init_agrees : assert (&init_agrees);
      h_last_agrees : assert (&last_agrees);
      h_fifo_agrees : assert (&fifo_agrees);
      h_fifo_count : assert (unit_count == count_q && u_reseq.u_out_fifo.count_q <= 3'd4 &&
                             2'(u_reseq.u_out_fifo.wr_ptr_q - unit_rd) ==
                             2'(u_reseq.u_out_fifo.count_q));
      h_stage_agrees : assert (stage_agrees);
      h_notice_predicted : assert (notice_predicted);
      h_slot_noticed : assert (&slot_settled);
      h_held : assert (!u_reseq.held_valid_q || (u_reseq.held_state_q ==
                       u_reseq.u_ctx_ram.g_flops.mem_q[u_reseq.held_ctx_q]));
      h_release_chain : assert (!(acc_q[2] && acc_release_q[2] && last_valid_q[acc_ctx_q[2]]) ||
                                acc_seq_q[2] == last_seq_q[acc_ctx_q[2]] + 1'b1);
      h_no_arrival_in_init : assert (init_done || (!acc_q[1] && !acc_q[2] && count_q == '0));
      h_slot_count : assert (wr_q - rd_q == count_q[SlotW-1:0] && count_q <= (SlotW + 1)'(Slots));
      h_young_slots : assert ((!acc_q[1] || acc_slot_q[1] == wr_q - 1'b1) &&
                              (!acc_q[2] || acc_slot_q[2] == wr_q - 1'b1 - SlotW'(acc_q[1])) &&
                              (!acc_q[2] || count_q > (SlotW + 1)'(acc_q[1])) &&
                              (!acc_q[1] || count_q != '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_release_after_release : cover (done_valid && last_valid_q[acc_ctx_q[2]]);
      c_late_drop : cover (ev.late);
      c_ahead_drop : cover (ev.ahead_drop);
      c_full_stall : cover (arr_valid_i && !arr_ready_o && init_done);
    end
  end
`else
  a_arr_held : assume property (@(posedge clk_i) disable iff (!rst_ni)
      arr_valid_i && !arr_ready_o |=> arr_valid_i && $stable(arr_i));

  a_release_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid && last_valid_q[acc_ctx_q[2]] |-> advance != '0 && advance < SeqW'(SeqWindow));

  a_one_outcome : assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> ##2 $onehot({done_valid, ev.duplicate, ev.late, ev.out_of_window,
                              ev.ahead_drop, ev.unsynced, ev.stash_full}));

  a_no_spare_outcome : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !accept |-> ##2 !done_valid && drops == '0);

  a_notice_matches : assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept ##2 done_valid |-> done.ctx == $past(arr_i.ctx, 2) && !done.skipped &&
      done.credit_cum == $past(arr_i.credit_cum, 2));

  a_item_matches : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire |-> count_q != '0 && out.ctx == slot_ctx_q[rd_q] &&
      out.handle == slot_handle_q[rd_q] && (out.kind == RsqRelease) == head_noticed &&
      out.kind != RsqGap);

  a_within_slots : assert property (@(posedge clk_i) disable iff (!rst_ni) within_slots);
`endif

endmodule
