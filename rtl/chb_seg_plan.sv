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
  output logic in_pop_o,
  input logic [NumEntries-1:0] ent_valid_i,
  input logic [NumEntries-1:0][VoqW-1:0] ent_voq_i,
  input logic [NumEntries-1:0] clear_i,  // closed by allocation this cycle

  // FLUSH
  input logic flush_valid_i,
  input logic [VoqW-1:0] flush_voq_i,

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

  assign take = in_valid_i && count_q != 2'(Depth);
  assign in_pop_o = take;

  // PLAN
  always_comb begin
    // Planning reads the sizes and ends of an op and leaves the rest to placement.
    /* verilator lint_off UNUSEDSIGNAL */
    seg_op_t op;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [EntryW-1:0] e;
    logic [7:0] f;
    logic [7:0] n;
    logic [8:0] spill_at;
    logic [8:0] close_at;
    logic place;
    logic spill;
    logic full;
    logic complete;
    logic end_fill;
    logic [7:0] after;
    plan_open_t open_run;
    logic [2:0][7:0] left;

    fill_d = fill_q;
    open_d = open_q;
    plan = '0;
    left = '0;

    // FLUSH
    // The flush comes before the group planned in this cycle and after the groups
    // planned before it, whose starts of the VOQ placement then drops.
    if (flush_valid_i) begin
      if (open_d.active && open_d.voq == flush_voq_i) open_d.dropped = 1'b1;
      for (int i = 0; i < NumEntries; i++) begin
        if (ent_valid_i[i] && ent_voq_i[i] == flush_voq_i) fill_d[i] = '0;
      end
    end

    // OPS
    // Each op takes its fill from the op before it on the same entry. The spill, full and
    // close points are worked out from the op alone, so that an op adds compares to the
    // chain and no sum.
    open_run = open_d;
    for (int k = 0; k < 3; k++) begin
      op = in_i.op[k];
      e = in_i.entry[k];
      n = op.bytes + (op.sop ? 8'(IchBytes) : 8'd0);
      spill_at = CellEnd - 9'(n);
      close_at = 9'(IchLastPos) - 9'(n);

      f = '0;
      for (int i = 0; i < NumEntries; i++) begin
        if (e == EntryW'(i)) f = f | fill_d[i];
      end
      for (int j = 0; j < k; j++) begin
        if (in_i.entry[j] == e) f = left[j];
      end

      if (op.sop) begin
        place = in_i.ok[k] && (!Packing || count_matches(f, op.quot, op.rem, op.cells));
        complete = op.last && op.endev;
      end else begin
        place = open_run.active && !open_run.dropped;
        complete = (open_run.last || op.last) && (open_run.endev || op.endev);
      end
      spill = 9'(f) > spill_at;
      full = !spill && n != '0 && 9'(f) == spill_at && !op.last;
      if (spill) after = 8'(9'(f) - spill_at);
      else if (full) after = '0;
      else after = f + n;
      end_fill = !Packing || (!spill && !full && (9'(f) == spill_at || 9'(f) > close_at));

      plan[k].place = place;
      plan[k].empty = (f == '0);
      plan[k].spill = spill;
      plan[k].full = full;
      plan[k].end_fill = end_fill;
      plan[k].fill = f;
      plan[k].after = after;
      if (!in_i.valid[k] || !place) left[k] = f;
      else if (complete && end_fill) left[k] = '0;
      else left[k] = after;

      if (in_i.valid[k]) begin
        if (op.sop) begin
          open_run = '0;
          open_run.active = 1'b1;
          open_run.dropped = !place;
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
        if (in_i.valid[k]) fill_d[in_i.entry[k]] = left[k];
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
        mem_q[wr_q].grp <= in_i;
        mem_q[wr_q].plan <= plan;
        cut_q[wr_q] <= '0;
        wr_q <= !wr_q;
      end
      if (pop) rd_q <= !rd_q;
      count_q <= count_q + 2'(take) - 2'(pop);
    end
  end

  `CHB_ASSERT(a_count_range, count_q <= 2'(Depth))
  `CHB_ASSERT(a_pop_valid, out_pop_i |-> count_q != '0)
  for (genvar k = 0; k < 3; k++) begin : g_op_check
    `CHB_ASSERT(a_op_size, in_valid_i && in_i.valid[k] |->
                32'(in_i.op[k].bytes) + (in_i.op[k].sop ? IchBytes : 0) <= HostBytes + IchBytes)
    `CHB_ASSERT(a_start_entry,
                in_valid_i && in_i.valid[k] && in_i.op[k].sop && in_i.ok[k] |-> ent_valid_i[in_i.entry[k]])
  end

endmodule
