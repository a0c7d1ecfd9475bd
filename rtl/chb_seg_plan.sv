// Segmenter planning: the fill each op finds and leaves, a cycle ahead of placement.
module chb_seg_plan
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // GROUPS FROM ALLOCATION
  input logic in_valid_i,
  input seg_alloc_t in_i,
  output logic in_ready_o,
  input logic [NumEntries-1:0] ent_valid_i,
  input logic [NumEntries-1:0][VoqW-1:0] ent_voq_i,
  input logic [NumEntries-1:0] clear_i,  // closed by allocation this cycle

  // FLUSH
  input logic flush_valid_i,
  input logic [VoqW-1:0] flush_voq_i,
  input logic [NumEntries-1:0] flush_hit_i,  // entries of the VOQ as the flush came in

  // GROUPS TO PLACEMENT
  output logic out_valid_o,
  output seg_planned_t out_o,
  output logic [2:0] out_cut_o,  // starts of a VOQ flushed since they were planned
  input logic out_pop_i
);
  `include "chb_assert.svh"

  localparam int unsigned Depth = 2;
  localparam logic [8:0] CellEnd = 9'(PayloadBytes);

  // The packet whose bytes the next op without a start belongs to
  typedef struct packed {
    logic active;
    logic dropped;
    logic [VoqW-1:0] voq;
    logic last;
    logic endev;
  } plan_open_t;

  logic [NumEntries-1:0][7:0] fill_q, fill_d;
  plan_open_t open_q, open_d;
  seg_plan_t [2:0] plan;
  logic take;

  // OUTPUT QUEUE
  seg_planned_t [Depth-1:0] mem_q;
  logic [Depth-1:0][2:0] cut_q;
  logic wr_q, rd_q;
  logic [1:0] count_q;

  // A start matches its request when it opens the cells it asked for at this fill. The
  // count is the quotient, one more when the packet passes a cell end, one more for a
  // partial last cell, and one less for an open cell it lands in. Each term is a compare
  // of the fill with a value of the op alone, so the fill arrives last.
  function automatic logic count_matches(input logic [7:0] fill, input logic [6:0] quot,
                                         input logic [7:0] rem, input logic [6:0] cells);
    logic [8:0] wrap_at;
    logic wraps;
    logic partial;
    logic opened;
    wrap_at = CellEnd - 9'(rem);
    wraps = 9'(fill) >= wrap_at;
    partial = !(9'(fill) == wrap_at || (fill == '0 && rem == '0));
    opened = (fill != '0);
    case ({wraps, partial, opened})
      3'b001: return cells + 7'd1 == quot;
      3'b000, 3'b011, 3'b101: return cells == quot;
      3'b110: return cells == quot + 7'd2;
      default: return cells == quot + 7'd1;
    endcase
  endfunction

  // An op on its entry's cell from the fill it finds, as if it goes on
  typedef struct packed {
    logic match;  // a start's cell count fits the fill
    logic spill;
    logic full;
    logic end_fill;
    logic [7:0] sum;  // fill with the op's bytes
    logic [7:0] wrap;  // the same less a cell, where the op spills
  } op_fit_t;

  typedef enum logic [1:0] {
    LeftKeep = 2'd0,
    LeftZero = 2'd1,
    LeftSum  = 2'd2,
    LeftWrap = 2'd3
  } left_e;

  // The spill, full and close points are worked out from the op alone, so that the fill
  // meets compares and one sum. Planning reads the sizes and ends of an op and leaves the
  // rest to placement.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic op_fit_t fit_op(input logic [7:0] f, input seg_op_t op);
    op_fit_t fit;
    logic [7:0] n;
    logic [8:0] spill_at;
    logic [8:0] close_at;
    n = op.bytes + (op.sop ? 8'(IchBytes) : 8'd0);
    spill_at = CellEnd - 9'(n);
    close_at = 9'(IchLastPos) - 9'(n);
    fit.match = !Packing || count_matches(f, op.quot, op.rem, op.cells);
    fit.spill = 9'(f) > spill_at;
    fit.full = !fit.spill && n != '0 && 9'(f) == spill_at && !op.last;
    fit.sum = f + n;
    fit.wrap = 8'(9'(f) - spill_at);
    fit.end_fill = !Packing || (!fit.spill && !fit.full && (9'(f) == spill_at || 9'(f) > close_at));
    return fit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [7:0] left_of(input left_e sel, input logic [7:0] f,
                                         input logic [7:0] sum, input logic [7:0] wrap);
    case (sel)
      LeftZero: return '0;
      LeftSum: return sum;
      LeftWrap: return wrap;
      default: return f;
    endcase
  endfunction

  // The fill an op leaves on its entry, from the fill base it found. A wrap is the sum
  // less a cell, taken modulo 256 as the fills are.
  function automatic logic [7:0] reach(input left_e sel, input logic [7:0] base,
                                       input logic [7:0] bytes);
    case (sel)
      LeftZero: return '0;
      LeftSum: return base + bytes;
      LeftWrap: return base + bytes - 8'(CellEnd);
      default: return base;
    endcase
  endfunction

  // INPUT QUEUE
  // Two groups let allocation go on while planning takes the group ahead, with a ready
  // that comes from the count alone. The fills of both groups are read side by side and
  // the head is chosen after the read, because the chain of ops takes the rest of the cycle.
  seg_alloc_t [1:0] slot_q;
  logic slot_wr_q, slot_rd_q;
  logic [1:0] slot_cnt_q;
  seg_alloc_t head;
  logic head_valid;
  logic push;

  assign in_ready_o = slot_cnt_q != 2'd2;
  assign push = in_valid_i && in_ready_o;
  assign head_valid = slot_cnt_q != '0;
  assign head = slot_q[slot_rd_q];
  assign take = head_valid && count_q != 2'(Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_wr_q <= 1'b0;
      slot_rd_q <= 1'b0;
      slot_cnt_q <= '0;
    end else begin
      if (push) slot_wr_q <= !slot_wr_q;
      if (take) slot_rd_q <= !slot_rd_q;
      slot_cnt_q <= slot_cnt_q + 2'(push) - 2'(take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) slot_q[slot_wr_q] <= in_i;
  end

  // PLAN
  always_comb begin
    logic [1:0][2:0][7:0] stored_at;  // fills of the entries of both groups waiting
    logic [1:0][2:0] flushed_at;
    logic [2:0][7:0] stored;  // fill of each op's entry before the group
    logic [2:0][7:0] f;
    op_fit_t [2:0] fit;
    logic [1:0][7:0] n;  // bytes of ops 0 and 1, header included
    logic [3:0][7:0] after0;  // fill after op 0, by the way it leaves it
    logic [3:0][7:0] after1;  // fill after op 1 on its own entry
    logic [3:0][3:0][7:0] after01;  // fill after ops 0 and 1 on one entry
    op_fit_t [3:0] fit1_after0;
    op_fit_t [3:0] fit2_after0;
    op_fit_t [3:0] fit2_after1;
    op_fit_t [3:0][3:0] fit2_after01;
    logic [2:0][7:0] turn_zero;  // each op's turn at offset 0
    logic [2:0][7:0] turn;
    logic [3:0][7:0] turn1_after0;
    logic [3:0][7:0] turn2_after0;
    logic [3:0][7:0] turn2_after1;
    logic [3:0][3:0][7:0] turn2_after01;
    left_e [2:0] sel;
    logic [2:0] place;
    logic [2:0] complete;
    logic [2:0][7:0] left;
    plan_open_t open_run;

    fill_d = fill_q;
    open_d = open_q;
    plan = '0;

    // FLUSH
    // The flush comes before the group planned in this cycle and after the groups
    // planned before it, whose starts of the VOQ placement then drops. Its entries were
    // matched a cycle earlier, to keep the compare off the chain of ops. An entry that
    // allocation gave another VOQ since then has an empty cell in planning, so the
    // match is the same.
    if (flush_valid_i) begin
      if (open_d.active && open_d.voq == flush_voq_i) open_d.dropped = 1'b1;
      for (int i = 0; i < NumEntries; i++) begin
        if (flush_hit_i[i]) fill_d[i] = '0;
      end
    end
    // The flush clears a fill after it is read, so that its fan-out comes late.
    for (int k = 0; k < 3; k++) begin
      for (int q = 0; q < 2; q++) begin
        stored_at[q][k] = '0;
        flushed_at[q][k] = 1'b0;
        for (int i = 0; i < NumEntries; i++) begin
          if (slot_q[q].entry[k] == EntryW'(i)) begin
            stored_at[q][k] = stored_at[q][k] | fill_q[i];
            flushed_at[q][k] = flushed_at[q][k] | flush_hit_i[i];
          end
        end
      end
      stored[k] = (flush_valid_i && flushed_at[slot_rd_q][k]) ? '0 : stored_at[slot_rd_q][k];
    end

    // LOOK-AHEAD
    // An op finds the fill that the op before it on its entry leaves: that op's own fill,
    // none, its sum or its wrap. Every such fill, up to two ops back, is a stored fill plus
    // sizes of the ops alone, so the ops are fitted to each of them side by side and the
    // fit is picked as the ops before are decided.
    for (int k = 0; k < 2; k++) n[k] = head.op[k].bytes + (head.op[k].sop ? 8'(IchBytes) : 8'd0);
    for (int k = 0; k < 3; k++) turn_zero[k] = beat_turn('0, head.op[k].sop, head.op[k].src);
    for (int c = 0; c < 4; c++) begin
      after0[c] = reach(left_e'(c), stored[0], n[0]);
      after1[c] = reach(left_e'(c), stored[1], n[1]);
      fit1_after0[c] = fit_op(after0[c], head.op[1]);
      fit2_after0[c] = fit_op(after0[c], head.op[2]);
      fit2_after1[c] = fit_op(after1[c], head.op[2]);
      turn1_after0[c] = turn_at(after0[c], turn_zero[1]);
      turn2_after0[c] = turn_at(after0[c], turn_zero[2]);
      turn2_after1[c] = turn_at(after1[c], turn_zero[2]);
      for (int d = 0; d < 4; d++) begin
        if (left_e'(d) == LeftZero) begin
          after01[c][d] = '0;
        end else if (left_e'(c) == LeftZero) begin
          after01[c][d] = reach(left_e'(d), '0, n[1]);
        end else begin
          after01[c][d] = stored[0] + (reach(left_e'(c), '0, n[0]) + reach(left_e'(d), '0, n[1]));
        end
        fit2_after01[c][d] = fit_op(after01[c][d], head.op[2]);
        turn2_after01[c][d] = turn_at(after01[c][d], turn_zero[2]);
      end
    end

    // OPS
    f = '0;
    fit = '0;
    sel = '{default: LeftKeep};
    place = '0;
    complete = '0;
    left = '0;
    open_run = open_d;
    for (int k = 0; k < 3; k++) begin
      seg_op_t op;
      op = head.op[k];

      // the fill this op finds
      f[k] = stored[k];
      fit[k] = fit_op(stored[k], op);
      turn[k] = turn_at(stored[k], turn_zero[k]);
      if (k == 1 && head.entry[0] == head.entry[1]) begin
        f[k] = after0[sel[0]];
        fit[k] = fit1_after0[sel[0]];
        turn[k] = turn1_after0[sel[0]];
      end
      if (k == 2 && head.entry[1] == head.entry[2]) begin
        if (head.entry[0] == head.entry[1]) begin
          f[k] = after01[sel[0]][sel[1]];
          fit[k] = fit2_after01[sel[0]][sel[1]];
          turn[k] = turn2_after01[sel[0]][sel[1]];
        end else begin
          f[k] = after1[sel[1]];
          fit[k] = fit2_after1[sel[1]];
          turn[k] = turn2_after1[sel[1]];
        end
      end else if (k == 2 && head.entry[0] == head.entry[2]) begin
        f[k] = after0[sel[0]];
        fit[k] = fit2_after0[sel[0]];
        turn[k] = turn2_after0[sel[0]];
      end

      if (op.sop) begin
        place[k] = head.ok[k] && fit[k].match;
        complete[k] = op.last && op.endev;
      end else begin
        place[k] = open_run.active && !open_run.dropped;
        complete[k] = (open_run.last || op.last) && (open_run.endev || op.endev);
      end
      if (!head.valid[k] || !place[k]) sel[k] = LeftKeep;
      else if ((complete[k] && fit[k].end_fill) || fit[k].full) sel[k] = LeftZero;
      else if (fit[k].spill) sel[k] = LeftWrap;
      else sel[k] = LeftSum;
      left[k] = left_of(sel[k], f[k], fit[k].sum, fit[k].wrap);

      plan[k].place = place[k];
      plan[k].empty = (f[k] == '0);
      plan[k].spill = fit[k].spill;
      plan[k].full = fit[k].full;
      plan[k].end_fill = fit[k].end_fill;
      plan[k].fill = f[k];
      plan[k].after = fit[k].spill ? fit[k].wrap : fit[k].full ? '0 : fit[k].sum;
      plan[k].turn = turn[k];

      if (head.valid[k]) begin
        if (op.sop) begin
          open_run = '0;
          open_run.active = 1'b1;
          open_run.dropped = !place[k];
          open_run.voq = op.voq;
        end
        if (open_run.active) begin
          if (op.last) open_run.last = 1'b1;
          if (op.endev) open_run.endev = 1'b1;
          if (open_run.last && open_run.endev) open_run.active = 1'b0;
        end
      end
    end

    if (take) begin
      for (int k = 0; k < 3; k++) begin
        if (head.valid[k]) fill_d[head.entry[k]] = left[k];
      end
      open_d = open_run;
    end

    // CLOSED BY ALLOCATION
    // Allocation closes only idle entries, which no op in flight writes, so its clears go
    // last and the ops do not wait for them.
    for (int i = 0; i < NumEntries; i++) begin
      if (clear_i[i]) fill_d[i] = '0;
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      open_q <= '0;
    end else begin
      fill_q <= fill_d;
      open_q <= open_d;
    end
  end

  // QUEUE TO PLACEMENT
  // Two groups, so that planning sees a ready from the count alone.
  logic pop;

  assign pop = out_pop_i && count_q != '0;
  assign out_valid_o = (count_q != '0);
  assign out_o = mem_q[rd_q];
  assign out_cut_o = cut_q[rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q <= '0;
      cut_q <= '0;
      wr_q <= 1'b0;
      rd_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (flush_valid_i) begin
        for (int s = 0; s < Depth; s++) begin
          for (int k = 0; k < 3; k++) begin
            if (mem_q[s].grp.valid[k] && mem_q[s].grp.op[k].sop &&
                mem_q[s].grp.op[k].voq == flush_voq_i) begin
              cut_q[s][k] <= 1'b1;
            end
          end
        end
      end
      if (take) begin
        mem_q[wr_q].grp <= head;
        mem_q[wr_q].plan <= plan;
        cut_q[wr_q] <= '0;
        wr_q <= !wr_q;
      end
      if (pop) rd_q <= !rd_q;
      count_q <= count_q + 2'(take) - 2'(pop);
    end
  end

  `CHB_ASSERT(a_count_range, count_q <= 2'(Depth))
  `CHB_ASSERT(a_slot_count, slot_cnt_q <= 2'd2)
`ifndef SYNTHESIS
  logic [NumEntries-1:0] flush_now;
  logic [NumEntries-1:0] filled;
  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      flush_now[i] = ent_valid_i[i] && ent_voq_i[i] == flush_voq_i;
      filled[i] = fill_q[i] != '0;
    end
  end
  `CHB_ASSERT(a_flush_match, flush_valid_i |-> ((flush_now ^ flush_hit_i) & filled) == '0)
`endif
  `CHB_ASSERT(a_pop_valid, out_pop_i |-> count_q != '0)
  for (genvar k = 0; k < 3; k++) begin : g_op_check
    `CHB_ASSERT(a_op_size, head_valid && head.valid[k] |->
                32'(head.op[k].bytes) + (head.op[k].sop ? IchBytes : 0) <= HostBytes + IchBytes)
    `CHB_ASSERT(a_start_entry,
                head_valid && head.valid[k] && head.op[k].sop && head.ok[k] |-> ent_valid_i[head.entry[k]])
  end

endmodule
