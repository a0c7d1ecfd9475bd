// Segmenter placement: planned ops into the open cells of their entries, and cell closing.
module chb_seg_place
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // PLANNED OPS
  input logic in_valid_i,
  input seg_planned_t in_i,
  input logic [2:0] in_cut_i,  // starts of a VOQ flushed since they were planned
  output logic in_pop_o,
  input logic [NumEntries-1:0] ent_valid_i,
  input logic [NumEntries-1:0][VoqW-1:0] ent_voq_i,
  input logic [NumEntries-1:0] clear_i,  // closed by allocation this cycle

  // REQUEST TRACKING
  input logic [TableSize-1:0] tbl_flushed_i,
  output logic [2:0] rel_valid_o,
  output logic [2:0][TableW-1:0] rel_tbl_o,
  output logic [NumEntries-1:0] release_o,

  // FLUSH
  input logic flush_valid_i,
  input logic [VoqW-1:0] flush_voq_i,

  // OPEN CELLS
  output logic [NumEntries-1:0][7:0] ent_fill_o,
  output logic [NumEntries-1:0][BufW-1:0] ent_buf_o,
  output cell_acc_t [NumEntries-1:0] ent_acc_o,
  output logic open_valid_o,
  output logic [EntryW-1:0] open_entry_o,
  output logic [NumEntries-1:0] touched_o,
  output logic [NumEntries-1:0] fresh_o,

  // CELL BUFFER
  input logic [1:0] close_room_i,
  output logic [1:0] nclose_o,
  input logic done_valid_i,
  input logic [BufW-1:0] done_buf_i,
  output logic [HostBits-1:0] data_o,
  output seg_wr_t [2:0] rot_o,  // each op's offsets, for the rotation of the beat
  output seg_wr_t [2:0] wr_o,
  output seg_patch_t [2:0] patch_o,
  output logic [1:0] close_valid_o,
  output seg_close_t [1:0] close_o,

  // UNUSED ADMITTED CELLS
  input logic ret_room_i,
  output logic [1:0] ret_valid_o,
  output adm_ret_t [1:0] ret_o,

  // EVENTS
  output logic [1:0] ev_adm_drop_o,
  output logic [1:0] ev_len_o,
  output logic [1:0] ev_missing_o,
  output logic [1:0] ev_host_err_o,
  output logic [2:0] ev_flush_cut_o
);
  `include "chb_assert.svh"

  localparam logic [7:0] CellEnd = 8'(PayloadBytes);

  typedef struct packed {
    logic active;
    logic dropped;
    logic owns;  // holds its entry, without packing
    logic [EntryW-1:0] entry;
    logic [VoqW-1:0] voq;
    logic [TableW-1:0] tbl;
    logic ich_open;  // the cell holding the in-cell header is still open
    logic [BufW-1:0] ich_buf;
    logic [7:0] ich_pos;
    logic last;
    logic endev;
    logic mark_cb;
    logic [6:0] left;  // admitted cells not opened yet
  } open_t;

  // OPEN CELLS
  logic [NumEntries-1:0][BufW-1:0] ent_buf_q, ent_buf_d;
  logic [NumEntries-1:0][7:0] ent_fill_q, ent_fill_d;  // 0 when no cell is open
  cell_acc_t [NumEntries-1:0] ent_acc_q, ent_acc_d;
  logic [NumEntries-1:0] touched;
  logic [NumEntries-1:0] fresh;  // took a new cell
  logic [NumEntries-1:0] released;
  open_t open_q, open_d;
  logic [1:0] idx_q, idx_d;

  // FREE BUFFERS
  // Free buffer numbers wait in a list, so a placement takes the next ones in order
  // instead of searching for them.
  localparam int unsigned FreeW = $clog2(NumBufs + 1);
  logic [FreeW-1:0] free_cnt;
  logic [2:0][BufW-1:0] free_next;
  logic [1:0] taken;  // buffers taken this cycle
  logic [1:0] freed_valid;  // read out, dropped by a flush
  logic [1:0][BufW-1:0] freed;

  // OUTPUTS
  // Writes, marks and closes go to the cell buffer's first stage unregistered, because
  // the beat is rotated there from the planned offsets in the same cycle.
  seg_wr_t [2:0] wr_d;
  seg_wr_t [2:0] rot;
  seg_patch_t [2:0] patch_d;
  logic [1:0] close_valid_d;
  seg_close_t [1:0] close_d;
  logic [1:0] ret_valid_q, ret_valid_d;
  adm_ret_t [1:0] ret_q, ret_d;
  logic used_left;
  logic [2:0] rel_valid_q, rel_valid_d;
  logic [2:0][TableW-1:0] rel_tbl_q, rel_tbl_d;
  logic [1:0] adm_n, len_n, missing_n, host_n;
  logic [2:0] cut_n;
  logic [1:0] nclose;

  // PLACEMENT
  // Planning has worked out the fill of every op, so an op here only takes its buffers
  // and closes in order and stops the group where the free list, the close credit or the
  // return queue runs short.
  always_comb begin
    logic go;
    logic [3:0] valid4;
    // The quotient and remainder of an op served planning only.
    /* verilator lint_off UNUSEDSIGNAL */
    seg_op_t op;
    /* verilator lint_on UNUSEDSIGNAL */
    seg_plan_t plan;
    logic ok;
    logic place;
    logic drop;
    logic cut;
    logic feasible;
    logic [EntryW-1:0] e;
    logic [7:0] f;
    logic [7:0] n;
    logic [BufW-1:0] cur;
    logic [BufW-1:0] nxt;
    logic need_buf;
    logic spill;
    logic full;
    logic complete;
    logic end_close;
    logic [7:0] fill_after;
    logic [1:0] need;
    logic [63:0] ich;
    logic [7:0] head_bytes;
    logic [2:0] flush_ends;
    logic [7:0] cell_fill;
    logic [BufW-1:0] cell_buf;
    cell_acc_t cell_acc;
    open_t open_run;
    logic [1:0] taken_run;
    logic [1:0] nclose_run;
    logic ret_run;
    seg_close_t close_cell;
    logic [2:0] res_valid;
    logic [2:0] res_done;
    logic [2:0][EntryW-1:0] res_entry;
    logic [2:0][7:0] res_fill;
    logic [2:0][BufW-1:0] res_buf;
    cell_acc_t [2:0] res_acc;

    ent_buf_d = ent_buf_q;
    ent_fill_d = ent_fill_q;
    ent_acc_d = ent_acc_q;
    taken = '0;
    freed_valid = '0;
    freed = '0;
    open_d = open_q;
    wr_d = '0;
    rot = '0;
    patch_d = '0;
    close_valid_d = '0;
    close_d = '0;
    nclose = '0;
    adm_n = '0;
    len_n = '0;
    missing_n = '0;
    host_n = '0;
    cut_n = '0;
    rel_valid_d = '0;
    rel_tbl_d = '0;
    ret_valid_d = '0;
    ret_d = '0;
    used_left = 1'b0;
    touched = '0;
    fresh = '0;
    released = '0;
    go = in_valid_i;
    valid4 = '0;
    idx_d = idx_q;
    op = '0;
    plan = '0;
    ok = 1'b0;
    place = 1'b0;
    drop = 1'b0;
    cut = 1'b0;
    feasible = 1'b0;
    e = '0;
    f = '0;
    n = '0;
    cur = '0;
    nxt = '0;
    need_buf = 1'b0;
    spill = 1'b0;
    full = 1'b0;
    complete = 1'b0;
    end_close = 1'b0;
    fill_after = '0;
    need = '0;
    ich = '0;
    head_bytes = '0;
    flush_ends = '0;
    cell_fill = '0;
    cell_buf = '0;
    cell_acc = '0;
    close_cell = '0;
    res_valid = '0;
    res_done = '0;
    res_entry = '0;
    res_fill = '0;
    res_buf = '0;
    res_acc = '0;

    // FLUSH
    // The open cell of a flushed VOQ is dropped on the spot. Its writes still in flight
    // land in a buffer that a later cell fully rewrites before it is read. The dropped
    // cell and the cells the packet in progress has not opened yet go back to the VOQ
    // manager, which keeps their reservation across the flush. The entry stays with the
    // VOQ, empty.
    if (flush_valid_i) begin
      ret_d[1].voq = flush_voq_i;
      if (open_d.active && !open_d.dropped && open_d.voq == flush_voq_i) begin
        open_d.dropped = 1'b1;
        ret_d[1].cells = open_d.left;
        cut_n = cut_n + 3'd1;
      end
      // At most one entry of the VOQ has a cell open, so it is read by an OR.
      flush_ends = '0;
      for (int i = 0; i < NumEntries; i++) begin
        if (ent_valid_i[i] && ent_voq_i[i] == flush_voq_i && ent_fill_d[i] != '0) begin
          flush_ends = flush_ends | ent_acc_d[i].ends;
          freed_valid[1] = 1'b1;
          freed[1] = freed[1] | ent_buf_d[i];
          ent_fill_d[i] = '0;
          ent_acc_d[i] = acc_empty();
        end
      end
      cut_n = cut_n + flush_ends;
      ret_d[1].cells = ret_d[1].cells + 7'(freed_valid[1]);
    end

    open_run = open_d;
    taken_run = '0;
    nclose_run = '0;
    ret_run = 1'b0;

    // OPS
    // Ops below the index went on in earlier cycles.
    for (int k = 0; k < 3; k++) begin
      op = in_i.grp.op[k];
      plan = in_i.plan[k];
      n = op.bytes + (op.sop ? 8'(IchBytes) : 8'd0);

      // in-cell header, marked bad at once when the whole packet is here
      ich = '0;
      ich[LenW-1:0] = op.len;
      ich[LenW+:PortW] = op.port;
      ich[LenW+PortW+:ClassIdW] = op.cls;
      if (op.sop && op.endev && op.cause != CauseNone && !plan.spill && !plan.full) begin
        ich[LenW+PortW+ClassIdW] = 1'b1;
      end
      rot[k].pos = plan.fill;
      rot[k].total = n;
      rot[k].ich_en = op.sop;
      rot[k].ich = ich;
      rot[k].src = op.src;
      rot[k].zero = op.zero;
      rot[k].turn = plan.turn;

      if (in_valid_i && in_i.grp.valid[k] && 2'(k) >= idx_q) begin
        ok = in_i.grp.ok[k];
        e = in_i.grp.entry[k];
        f = plan.fill;
        spill = plan.spill;
        full = plan.full;
        fill_after = plan.after;
        need = '0;
        feasible = 1'b1;

        // A start planned before a flush of its VOQ found a cell that the flush dropped.
        cut = op.sop && (in_cut_i[k] || (flush_valid_i && flush_voq_i == op.voq));
        if (op.sop) begin
          place = ok && plan.place && !cut;
          drop = !place;
          complete = op.last && op.endev;
        end else begin
          place = plan.place && open_run.active && !open_run.dropped;
          drop = 1'b0;
          complete = (open_run.last || op.last) && (open_run.endev || op.endev);
        end
        need_buf = place && ((plan.empty && n != '0) || spill);
        end_close = complete && plan.end_fill;
        nxt = free_next[taken_run];

        // buffers and close credit the op needs
        if (op.sop && ok && drop && op.cells != '0 && (ret_run || !ret_room_i)) begin
          feasible = 1'b0;
        end
        if (place && (spill || full)) need = need + 2'd1;
        if (place && end_close) need = need + 2'd1;
        if (need_buf && FreeW'(taken_run) >= free_cnt) feasible = 1'b0;
        if (nclose_run + need > close_room_i) feasible = 1'b0;
        go = go && feasible;

        // its open cell, as the ops before left it
        cell_fill = f;
        cell_buf  = ent_buf_d[e];
        cell_acc  = ent_acc_d[e];
        for (int j = 0; j < k; j++) begin
          if (res_valid[j] && res_entry[j] == e) begin
            cell_buf = res_buf[j];
            cell_acc = res_acc[j];
          end
        end

        // a start that cannot be placed
        if (op.sop && drop) begin
          if (go) begin
            if (!ok || !(tbl_flushed_i[op.tbl] || cut)) begin
              adm_n = adm_n + 2'd1;
            end else begin
              cut_n = cut_n + 3'd1;
            end
            if (ok && op.cells != '0) begin
              ret_valid_d[0] = 1'b1;
              ret_d[0].voq   = op.voq;
              ret_d[0].cells = op.cells;
            end
            if (!Packing && ok) released[e] = 1'b1;
          end
          if (ok && op.cells != '0) ret_run = 1'b1;
          open_run = '0;
          open_run.active = 1'b1;
          open_run.dropped = 1'b1;
          open_run.voq = op.voq;
          open_run.tbl = op.tbl;
        end

        if (place) begin
          // a fresh cell takes a buffer, a spill takes one for the next cell
          cur = cell_buf;
          if (plan.empty) begin
            cell_acc = acc_empty();
            // The end of a packet whose bytes filled their last cell comes as an op with
            // no bytes, which must not take the buffer that its pad opens next.
            if (n != '0) begin
              cur = nxt;
              cell_buf = nxt;
            end
          end
          if (go && (plan.empty || spill || full)) fresh[e] = 1'b1;
          if (go) touched[e] = 1'b1;

          if (go) begin
            wr_d[k] = rot[k];
            wr_d[k].valid = 1'b1;
            wr_d[k].entry = e;
            wr_d[k].buffer = cur;
            wr_d[k].spill = nxt;
          end

          // cell accounting
          if (op.sop && cell_acc.first_offset == OffsetNone) cell_acc.first_offset = f;
          head_bytes = spill ? 8'(PayloadBytes) - f : n;
          cell_acc.charge = cell_acc.charge + head_bytes - (op.sop ? 8'(IchBytes) : 8'd0);
          if (op.sop) begin
            open_run = '0;
            open_run.active = 1'b1;
            open_run.owns = !Packing;
            open_run.left = op.cells;
            open_run.entry = e;
            open_run.voq = op.voq;
            open_run.tbl = op.tbl;
            open_run.ich_open = 1'b1;
            open_run.ich_buf = cur;
            open_run.ich_pos = f;
          end
          if (spill || full) begin
            close_cell = send_close(cur, ent_voq_i[e], CellEnd, cell_acc);
            if (go) begin
              close_valid_d[nclose_run[0]] = 1'b1;
              close_d[nclose_run[0]] = close_cell;
            end
            nclose_run = nclose_run + 2'd1;
            if (open_run.ich_buf == cur) open_run.ich_open = 1'b0;
            cell_acc = acc_empty();
            cell_acc.charge = fill_after;
            cell_buf = nxt;
          end
          if (need_buf) begin
            open_run.left = open_run.left - 7'd1;
            taken_run = taken_run + 2'd1;
          end
          cell_fill = fill_after;
        end

        // end of the packet on the host bus
        if (op.endev && open_run.active && !open_run.dropped) begin
          if (go) begin
            case (op.cause)
              CauseLength: len_n = len_n + 2'd1;
              CauseHostErr: host_n = host_n + 2'd1;
              CauseMissingEop: missing_n = missing_n + 2'd1;
              default: ;
            endcase
          end
          if (op.cause != CauseNone && !(op.sop && !spill && !full)) begin
            if (open_run.ich_open) begin
              if (go) begin
                patch_d[k].valid = 1'b1;
                patch_d[k].buffer = open_run.ich_buf;
                patch_d[k].pos = open_run.ich_pos;
              end
            end else begin
              open_run.mark_cb = 1'b1;
            end
          end
        end

        // completion: the last byte is placed and the end was seen. A packet not
        // dropped completes in the cell of this op's entry.
        if (open_run.active) begin
          if (op.last) open_run.last = 1'b1;
          if (op.endev) open_run.endev = 1'b1;
          if (open_run.last && open_run.endev) begin
            if (!open_run.dropped) begin
              if (go && open_run.left != '0) used_left = 1'b1;
              cell_acc.ends = cell_acc.ends + 3'd1;
              if (open_run.mark_cb) cell_acc.cont_bad = 1'b1;
              if (end_close) begin
                close_cell = send_close(cell_buf, ent_voq_i[e], cell_fill, cell_acc);
                if (go) begin
                  close_valid_d[nclose_run[0]] = 1'b1;
                  close_d[nclose_run[0]] = close_cell;
                end
                nclose_run = nclose_run + 2'd1;
                cell_fill  = '0;
                cell_acc   = acc_empty();
              end
            end
            if (go && open_run.owns) released[open_run.entry] = 1'b1;
            if (go && Packing) begin
              rel_valid_d[k] = 1'b1;
              rel_tbl_d[k]   = open_run.tbl;
            end
            open_run.active = 1'b0;
          end
        end

        res_valid[k] = place;
        res_entry[k] = e;
        res_fill[k]  = cell_fill;
        res_buf[k]   = cell_buf;
        res_acc[k]   = cell_acc;
        if (go) begin
          res_done[k] = 1'b1;
          open_d = open_run;
          taken = taken_run;
          nclose = nclose_run;
          idx_d = 2'(k + 1);
        end
      end
    end

    // COMMIT
    for (int k = 0; k < 3; k++) begin
      if (res_done[k] && res_valid[k]) begin
        ent_fill_d[res_entry[k]] = res_fill[k];
        ent_buf_d[res_entry[k]]  = res_buf[k];
        ent_acc_d[res_entry[k]]  = res_acc[k];
      end
    end

    // CLOSED BY ALLOCATION
    // Allocation closes only idle entries, which no op of this cycle writes, so its
    // clears go last and the ops do not wait for them.
    for (int i = 0; i < NumEntries; i++) begin
      if (clear_i[i]) begin
        ent_fill_d[i] = '0;
        ent_acc_d[i]  = acc_empty();
      end
    end

    ret_valid_d[1] = flush_valid_i && ret_d[1].cells != '0;

    // BUFFERS READ OUT
    freed_valid[0] = done_valid_i;
    freed[0] = done_buf_i;

    // the group is done when no valid op is left after the last one that went on
    valid4 = {1'b0, in_i.grp.valid};
    in_pop_o = 1'b0;
    if (in_valid_i && !valid4[idx_d]) begin
      in_pop_o = 1'b1;
      idx_d = '0;
    end
  end

  chb_seg_free u_free (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .next_o     (free_next),
    .count_o    (free_cnt),
    .take_i     (taken),
    .put_valid_i(freed_valid),
    .put_i      (freed)
  );

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_buf_q  <= '0;
      ent_fill_q <= '0;
      for (int i = 0; i < NumEntries; i++) ent_acc_q[i] <= acc_empty();
      open_q <= '0;
      idx_q <= '0;
      rel_valid_q <= '0;
      rel_tbl_q <= '0;
      ret_valid_q <= '0;
      ret_q <= '0;
    end else begin
      ent_buf_q <= ent_buf_d;
      ent_fill_q <= ent_fill_d;
      ent_acc_q <= ent_acc_d;
      open_q <= open_d;
      idx_q <= idx_d;
      rel_valid_q <= rel_valid_d;
      rel_tbl_q <= rel_tbl_d;
      ret_valid_q <= ret_valid_d;
      ret_q <= ret_d;
    end
  end

  assign data_o = in_i.grp.data;
  assign rot_o = rot;
  assign wr_o = wr_d;
  assign patch_o = patch_d;
  assign close_valid_o = close_valid_d;
  assign close_o = close_d;
  assign nclose_o = nclose;
  assign rel_valid_o = rel_valid_q;
  assign rel_tbl_o = rel_tbl_q;
  assign release_o = released;
  assign ret_valid_o = ret_valid_q;
  assign ret_o = ret_q;
  assign ent_fill_o = ent_fill_q;
  assign ent_buf_o = ent_buf_q;
  assign ent_acc_o = ent_acc_q;
  assign open_valid_o = open_q.active;
  assign open_entry_o = open_q.entry;
  assign touched_o = touched;
  assign fresh_o = fresh;
  assign ev_adm_drop_o = adm_n;
  assign ev_len_o = len_n;
  assign ev_missing_o = missing_n;
  assign ev_host_err_o = host_n;
  assign ev_flush_cut_o = cut_n;

  `CHB_ASSERT(
      a_cont_has_open,
      in_valid_i && idx_q != 2'd3 && in_i.grp.valid[idx_q] && !in_i.grp.op[idx_q].sop |-> open_q.active)
  // A packet that completes has opened exactly the cells it was admitted for.
  `CHB_ASSERT(a_cells_used, !used_left)
  `CHB_ASSERT(a_close_room, nclose <= close_room_i)
`ifndef SYNTHESIS
  logic [NumEntries-1:0] flush_open;
  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      flush_open[i] = ent_valid_i[i] && ent_voq_i[i] == flush_voq_i && ent_fill_q[i] != '0;
    end
  end
  `CHB_ASSERT(a_flush_one_cell, flush_valid_i |-> $countones(flush_open) <= 1)
`endif
  `CHB_ASSERT(a_clear_apart, (clear_i & touched) == '0)
  `CHB_ASSERT(
      a_start_entry,
      in_valid_i && idx_q != 2'd3 && in_i.grp.valid[idx_q] && in_i.grp.op[idx_q].sop && in_i.grp.ok[idx_q] |-> ent_valid_i[in_i.grp.entry[idx_q]])
  for (genvar i = 0; i < NumEntries; i++) begin : g_entry_check
    `CHB_ASSERT(a_fill_range, ent_fill_q[i] <= CellEnd)
  end

endmodule
