// Proof harness of the resequencer: release order per context and one outcome per arrival.
module chb_formal_reseq
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input rsq_cfg_t cfg_i,
  input logic [NumPlanes-1:0] rx_live_i,
  input logic arr_valid_i,
  input rsq_arrival_t arr_i,
  input logic flush_valid_i,
  input rsq_flush_t flush_i,
  input logic rpt_valid_i,
  input rsq_report_t rpt_i,
  input logic out_ready_i,
  output logic arr_ready_o,
  output logic flush_ready_o,
  output logic rpt_ready_o,
  output logic init_done_o,
  output logic [HandleW-1:0] free_handle_o  // for a testbench: a handle not held now
);

  localparam int unsigned Handles = 1 << HandleW;
  localparam int unsigned CountW = 8;

  // UNIT
  logic out_valid;
  rsq_out_t out;
  logic done_valid;
  seq_done_t done;
  rsq_ev_t ev;

  chb_reseq u_reseq (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .rx_live_i    (rx_live_i),
    .arr_valid_i  (arr_valid_i),
    .arr_ready_o  (arr_ready_o),
    .arr_i        (arr_i),
    .flush_valid_i(flush_valid_i),
    .flush_ready_o(flush_ready_o),
    .flush_i      (flush_i),
    .rpt_valid_i  (rpt_valid_i),
    .rpt_ready_o  (rpt_ready_o),
    .rpt_i        (rpt_i),
    .out_valid_o  (out_valid),
    .out_ready_i  (out_ready_i),
    .out_o        (out),
    .done_valid_o (done_valid),
    .done_o       (done),
    .init_done_o  (init_done_o),
    .ev_o         (ev)
  );

  logic accept;
  logic out_fire;
  logic release_item;
  logic gap_item;
  logic drop_item;
  logic drop_event;

  assign accept = arr_valid_i && arr_ready_o;
  assign out_fire = out_valid && out_ready_i;
  assign release_item = out_fire && out.kind == RsqRelease;
  assign gap_item = out_fire && out.kind == RsqGap;
  assign drop_item = out_fire && out.kind == RsqDrop;
  assign drop_event = ev.duplicate || ev.late || ev.out_of_window || ev.ahead_drop ||
      ev.unsynced || ev.stash_full;

  // INPUT RULES
  // Valid inputs hold with stable data until taken, and the reassembler never hands over a
  // handle that the resequencer still holds.
  logic arr_stall_q;
  rsq_arrival_t arr_stall_data_q;
  logic flush_stall_q;
  rsq_flush_t flush_stall_data_q;
  logic rpt_stall_q;
  rsq_report_t rpt_stall_data_q;
  logic out_stall_q;
  rsq_out_t out_stall_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_stall_q <= 1'b0;
      arr_stall_data_q <= '0;
      flush_stall_q <= 1'b0;
      flush_stall_data_q <= '0;
      rpt_stall_q <= 1'b0;
      rpt_stall_data_q <= '0;
      out_stall_q <= 1'b0;
      out_stall_data_q <= '0;
    end else begin
      arr_stall_q <= arr_valid_i && !arr_ready_o;
      arr_stall_data_q <= arr_i;
      flush_stall_q <= flush_valid_i && !flush_ready_o;
      flush_stall_data_q <= flush_i;
      rpt_stall_q <= rpt_valid_i && !rpt_ready_o;
      rpt_stall_data_q <= rpt_i;
      out_stall_q <= out_valid && !out_ready_i;
      out_stall_data_q <= out;
    end
  end

  // SHADOW OF HELD CELLS
  // Every accepted arrival is held here by its handle until its release or drop item leaves.
  logic [Handles-1:0] held_q;
  logic [Handles-1:0][CtxW-1:0] held_ctx_q;
  logic [Handles-1:0][SeqW-1:0] held_seq_q;
  logic [Handles-1:0][31:0] held_cum_q;
  logic [31:0] out_cum;  // credit_cum of the cell an item names

  // Next sequence number due at the output per context, known from its first release on
  logic [NumContexts-1:0] due_valid_q;
  logic [NumContexts-1:0][SeqW-1:0] due_q;

  // Drop items against counted drops
  logic [CountW-1:0] drop_items_q;
  logic [CountW-1:0] drop_events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      held_ctx_q <= '0;
      held_seq_q <= '0;
      held_cum_q <= '0;
      due_valid_q <= '0;
      due_q <= '0;
      drop_items_q <= '0;
      drop_events_q <= '0;
    end else begin
      if ((release_item || drop_item) && held_q[out.handle]) held_q[out.handle] <= 1'b0;
      if (accept) begin
        held_q[arr_i.handle] <= 1'b1;
        held_ctx_q[arr_i.handle] <= arr_i.ctx;
        held_seq_q[arr_i.handle] <= arr_i.seq;
`ifndef FORMAL
        held_cum_q[arr_i.handle] <= arr_i.credit_cum;
`endif
      end
      if (release_item) begin
        due_valid_q[out.ctx] <= 1'b1;
        due_q[out.ctx] <= held_seq_q[out.handle] + 1'b1;
      end
      if (gap_item) due_q[out.ctx] <= due_q[out.ctx] + SeqW'(out.credit_cum) + 1'b1;
      drop_items_q <= drop_items_q + CountW'(drop_item);
      drop_events_q <= drop_events_q + CountW'(drop_event);
    end
  end

  // The proof gives every arrival its handle as credit_cum, so the unit's stored copies
  // of the field stay small and the shadow needs none.
`ifdef FORMAL
  assign out_cum = 32'(out.handle);
`else
  assign out_cum = held_cum_q[out.handle];
`endif

  always_comb begin
    free_handle_o = '0;
    for (int h = Handles - 1; h >= 0; h--) if (!held_q[h]) free_handle_o = HandleW'(h);
  end

  // PROPERTIES
  logic release_held;  // a release names a held cell of its context
  logic release_in_order;  // and carries the sequence number due next
  logic drop_held;
  logic drop_counted;  // no more drop items than counted drops
  logic gap_clean;  // a gap names no handle and a run of at most one window
  logic done_matches;

  assign release_held = !release_item ||
      (held_q[out.handle] && held_ctx_q[out.handle] == out.ctx);
  assign release_in_order = !release_item || !due_valid_q[out.ctx] ||
      held_seq_q[out.handle] == due_q[out.ctx];
  assign drop_held = !drop_item || (held_q[out.handle] && held_ctx_q[out.handle] == out.ctx);
  assign drop_counted = drop_items_q + CountW'(drop_item) <=
      drop_events_q + CountW'(drop_event);
  assign gap_clean = !gap_item || (out.handle == '0 && out.credit_cum < SeqWindow);
  assign done_matches = done_valid == (release_item || gap_item) &&
      (!done_valid || (done.ctx == out.ctx && done.skipped == gap_item &&
                       done.credit_cum == (gap_item ? out.credit_cum : out_cum)));

`ifdef FORMAL
  logic first_q = 1'b1;
  rsq_cfg_t cfg_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    cfg_q <= cfg_i;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
    if (!first_q) assume (cfg_i == cfg_q);
    if (rst_ni) begin
      if (arr_stall_q) assume (arr_valid_i && arr_i == arr_stall_data_q);
      if (flush_stall_q) assume (flush_valid_i && flush_i == flush_stall_data_q);
      if (rpt_stall_q) assume (rpt_valid_i && rpt_i == rpt_stall_data_q);
      if (arr_valid_i) assume (!held_q[arr_i.handle] && arr_i.credit_cum == 32'(arr_i.handle));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_release_held : assert (release_held);
      a_release_in_order : assert (release_in_order);
      a_drop_held : assert (drop_held);
      a_drop_counted : assert (drop_counted);
      a_gap_clean : assert (gap_clean);
      a_done_matches : assert (done_matches);
      a_out_held : assert (!out_stall_q || (out_valid && out == out_stall_data_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_cascade : cover (release_item && due_valid_q[out.ctx] && out_stall_q == 1'b0 &&
                         held_seq_q[out.handle] != '0);
      c_gap : cover (gap_item);
      c_duplicate : cover (ev.duplicate);
      c_late : cover (ev.late);
      c_window : cover (ev.out_of_window);
    end
  end
`else
  a_cfg_held : assume property (@(posedge clk_i) disable iff (!rst_ni) $stable(cfg_i));
  a_arr_stable : assume property (@(posedge clk_i) disable iff (!rst_ni)
      arr_valid_i && !arr_ready_o |=> arr_valid_i && $stable(arr_i));
  a_flush_stable : assume property (@(posedge clk_i) disable iff (!rst_ni)
      flush_valid_i && !flush_ready_o |=> flush_valid_i && $stable(flush_i));
  a_rpt_stable : assume property (@(posedge clk_i) disable iff (!rst_ni)
      rpt_valid_i && !rpt_ready_o |=> rpt_valid_i && $stable(rpt_i));
  a_handle_free : assume property (@(posedge clk_i) disable iff (!rst_ni)
      arr_valid_i |-> !held_q[arr_i.handle]);

  a_release_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_item |-> held_q[out.handle] && held_ctx_q[out.handle] == out.ctx);
  a_release_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_item && due_valid_q[out.ctx] |-> held_seq_q[out.handle] == due_q[out.ctx]);
  a_drop_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      drop_item |-> held_q[out.handle] && held_ctx_q[out.handle] == out.ctx);
  a_drop_counted : assert property (@(posedge clk_i) disable iff (!rst_ni) drop_counted);
  a_gap_clean : assert property (@(posedge clk_i) disable iff (!rst_ni) gap_clean);
  a_done_matches : assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid == (release_item || gap_item) and
      (done_valid |-> done.ctx == out.ctx && done.skipped == gap_item &&
       done.credit_cum == (gap_item ? out.credit_cum : held_cum_q[out.handle])));
  a_out_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && !out_ready_i |=> out_valid && $stable(out));
`endif

endmodule
