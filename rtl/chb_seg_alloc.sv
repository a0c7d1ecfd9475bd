// Segmenter allocation: the pool entry of each start, evictions and closes on time.
module chb_seg_alloc
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // GROUPS IN
  input logic grp_valid_i,
  input seg_group_t grp_i,
  output logic grp_pop_o,

  // ADMISSION ANSWERS
  input logic [1:0] adm_rsp_valid_i,
  input logic [1:0] adm_rsp_ok_i,

  // ENTRIES IN USE
  input logic [TableSize-1:0] tbl_valid_i,
  input logic [TableSize-1:0][VoqW-1:0] tbl_voq_i,
  input logic [NumEntries-1:0] pin_i,  // fill read by the request stage this cycle
  input logic open_valid_i,
  input logic [EntryW-1:0] open_entry_i,
  input logic [NumEntries-1:0] flush_hit_i,  // entries of the VOQ flushed in this cycle
  input logic [NumEntries-1:0] expired_i,
  input logic [NumEntries-1:0] release_i,  // freed by placement, without packing

  // OPEN CELLS
  input logic [NumEntries-1:0][7:0] ent_fill_i,
  input logic [NumEntries-1:0][BufW-1:0] ent_buf_i,
  input cell_acc_t [NumEntries-1:0] ent_acc_i,
  input logic [1:0] close_room_i,
  output logic [NumEntries-1:0] clear_o,
  output logic [1:0] nclose_o,
  output logic [1:0] close_valid_o,
  output seg_close_t [1:0] close_o,

  // GROUPS OUT
  input logic out_room_i,
  output logic out_valid_o,
  output seg_alloc_t out_o,

  output logic [NumEntries-1:0] ent_valid_o,
  output logic [NumEntries-1:0][VoqW-1:0] ent_voq_o,
  output logic [NumEntries-1:0] ent_moved_o  // given a new VOQ in the cycle before
);
  `include "chb_assert.svh"

  localparam int unsigned RspW = $clog2(RspDepth);

  // ENTRIES
  logic [NumEntries-1:0] valid_q, valid_d;
  logic [NumEntries-1:0][VoqW-1:0] voq_q, voq_d;
  logic [NumEntries-1:0][NumEntries-1:0] lru_q, lru_d;  // [i][j]: i used after j
  logic [NumEntries-1:0] moved_q, moved_d;
  logic open_q, open_d;
  logic [EntryW-1:0] open_entry_q, open_entry_d;
  logic [1:0] idx_q, idx_d;

  // RESPONSES
  logic [RspDepth-1:0] rsp_ok_q;
  logic [RspW-1:0] rsp_wr_q, rsp_rd_q;
  logic [RspW:0] rsp_cnt_q;
  logic [1:0] rsp_used;

  // CLOSES
  logic [1:0] close_valid_q, close_valid_d;
  seg_close_t [1:0] close_q, close_d;
  logic [1:0] nclose;

  // Any bit and at least two bits of a vector, by a tree.
  function automatic logic [1:0] any_two(input logic [NumEntries-1:0] vector);
    logic [NumEntries-1:0] any;
    logic [NumEntries-1:0] two;
    any = vector;
    two = '0;
    for (int step = 1; step < NumEntries; step = step * 2) begin
      for (int i = 0; i + step < NumEntries; i = i + 2 * step) begin
        two[i] = two[i] | two[i+step] | (any[i] & any[i+step]);
        any[i] = any[i] | any[i+step];
      end
    end
    return {two[0], any[0]};
  endfunction

  function automatic logic [EntryW-1:0] encode(input logic [NumEntries-1:0] onehot);
    logic [EntryW-1:0] index;
    index = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (onehot[i]) index = index | EntryW'(i);
    end
    return index;
  endfunction

  function automatic logic [NumEntries-1:0] lowest(input logic [NumEntries-1:0] vector);
    logic [NumEntries-1:0] below;
    logic [NumEntries-1:0] result;
    below = '0;
    for (int i = 1; i < NumEntries; i++) below[i] = below[i-1] | vector[i-1];
    result = vector & ~below;
    return result;
  endfunction

  // BUSY ENTRIES
  // An entry whose VOQ has packets requested or in progress keeps its cell, because the
  // requested cell counts were worked out from that cell's fill. The request stage pins
  // the entries it reads in this cycle, so no cell closes under a count being made.
  // The match with the request table is taken a cycle late, so that the candidates
  // start from registers. An entry pinned or taken in the cycle before stays busy, which
  // covers a VOQ that entered the table or the entry in that cycle.
  logic [NumEntries-1:0] busy;
  logic [NumEntries-1:0] tracked_q, tracked_d;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      tracked_d[i] = pin_i[i];
      for (int t = 0; t < TableSize; t++) begin
        if (tbl_valid_i[t] && tbl_voq_i[t] == voq_q[i]) tracked_d[i] = 1'b1;
      end
      busy[i] = pin_i[i] || (open_valid_i && open_entry_i == EntryW'(i)) || flush_hit_i[i] ||
                tracked_q[i] || moved_q[i];
    end
  end

  // CANDIDATES
  // Two entries are chosen ahead of the ops from the state at the start of the cycle:
  // free entries first, lowest first, then the least recently used idle entries. A
  // start that misses takes the next one.
  logic [1:0][EntryW-1:0] cand;
  logic [1:0][NumEntries-1:0] cand_hot;
  logic [1:0] cand_ok;

  always_comb begin
    logic [NumEntries-1:0] free;
    logic [NumEntries-1:0] first_free;
    logic [NumEntries-1:0] idle;
    logic [NumEntries-1:0] oldest;
    logic [NumEntries-1:0] second;
    logic [1:0] free_count;
    logic [1:0] older;

    free = ~valid_q;
    first_free = lowest(free);
    free_count = any_two(free);
    idle = valid_q & ~busy;
    for (int i = 0; i < NumEntries; i++) begin
      older = any_two(idle & lru_q[i]);
      oldest[i] = idle[i] && !older[0];
      second[i] = idle[i] && older[0] && !older[1];
    end
    if (!Packing) begin
      oldest = '0;
      second = '0;
    end

    cand_hot[0] = free_count[0] ? first_free : oldest;
    cand_ok[0] = free_count[0] || oldest != '0;
    if (free_count[1]) cand_hot[1] = lowest(free & ~first_free);
    else if (free_count[0]) cand_hot[1] = oldest;
    else cand_hot[1] = second;
    cand_ok[1] = free_count[1] || (free_count[0] && oldest != '0) || second != '0;
    for (int c = 0; c < 2; c++) cand[c] = encode(cand_hot[c]);
  end

  // CLOSES OF THE CANDIDATES AND ON TIME
  // Worked out ahead of the ops, so that the ops only choose among them. The entries are
  // read by their one-hot vectors, which come sooner than their numbers.
  logic [1:0] cand_evict;
  seg_close_t [1:0] cand_close;
  logic [NumEntries-1:0] timed_vec;
  logic [NumEntries-1:0] timed_onehot;
  seg_close_t timed_close;

  always_comb begin
    logic [NumEntries-1:0] filled;
    seg_close_t [NumEntries-1:0] closes;
    for (int i = 0; i < NumEntries; i++) begin
      filled[i] = valid_q[i] && ent_fill_i[i] != '0;
      closes[i] = send_close(ent_buf_i[i], voq_q[i], ent_fill_i[i], ent_acc_i[i]);
      timed_vec[i] = expired_i[i] && filled[i] && !busy[i];
    end
    timed_onehot = lowest(timed_vec);
    cand_evict = '0;
    cand_close = '0;
    timed_close = '0;
    for (int i = 0; i < NumEntries; i++) begin
      for (int c = 0; c < 2; c++) begin
        if (cand_hot[c][i]) begin
          cand_evict[c] = cand_evict[c] | filled[i];
          cand_close[c] = cand_close[c] | closes[i];
        end
      end
      if (timed_onehot[i]) timed_close = timed_close | closes[i];
    end
  end

  // LOOKUP
  logic [2:0] hit;
  logic [2:0][EntryW-1:0] hit_entry;

  always_comb begin
    hit = '0;
    hit_entry = '0;
    for (int k = 0; k < 3; k++) begin
      for (int i = 0; i < NumEntries; i++) begin
        if (Packing && valid_q[i] && voq_q[i] == grp_i.op[k].voq) begin
          hit[k] = 1'b1;
          hit_entry[k] = hit_entry[k] | EntryW'(i);
        end
      end
    end
  end

  // OPS
  // Every op is worked out as if the ops before it in this cycle went on, because an op
  // only goes when they did. Only the stop runs from op to op.
  always_comb begin
    logic [3:0] valid4;
    seg_op_t [3:0] ops4;
    logic [3:0] hit4;
    logic [3:0][EntryW-1:0] hit_entry4;
    logic [2:0] at;
    logic [2:0] here;
    seg_op_t [2:0] op;
    logic [2:0] ok;
    logic [2:0] feasible;
    logic [2:0] alloc;
    logic [2:0] evict;
    logic [2:0] pick;
    logic [2:0] opened;  // the op's packet has an entry
    logic [2:0] placed_sop;
    logic [2:0][EntryW-1:0] e;
    logic [2:0][1:0] slot_close;
    logic [1:0] used;
    logic [1:0] nalloc;
    logic [1:0] slot;
    logic [1:0] idx;
    logic open_now;
    logic [EntryW-1:0] open_entry_now;
    logic stop;
    logic [2:0] go;
    logic found;
    logic [1:0] closes;

    valid4 = {1'b0, grp_i.valid};
    ops4 = {seg_op_t'('0), grp_i.op};
    hit4 = {1'b0, hit};
    hit_entry4 = {EntryW'(0), hit_entry};

    // EACH OP ALONE
    op = '0;
    e = '0;
    placed_sop = '0;
    used = '0;
    nalloc = '0;
    closes = '0;
    open_now = open_q;
    open_entry_now = open_entry_q;
    for (int it = 0; it < 3; it++) begin
      // Op it sits at idx_q + it.
      at = 3'(idx_q) + 3'(it);
      here[it] = grp_valid_i && at < 3'd3 && valid4[at[1:0]];
      op[it] = ops4[at[1:0]];
      ok[it] = 1'b1;
      feasible[it] = 1'b1;
      alloc[it] = 1'b0;
      evict[it] = 1'b0;
      pick[it] = nalloc[0];
      slot_close[it] = closes;
      e[it] = open_entry_now;
      opened[it] = open_now;
      found = 1'b0;
      if (here[it] && op[it].sop) begin
        ok[it] = rsp_ok_q[rsp_rd_q+RspW'(used)];
        feasible[it] = (RspW + 1)'(used) < rsp_cnt_q;
        if (ok[it]) begin
          // a start of this cycle for the same VOQ has the entry already
          found = Packing && hit4[at[1:0]];
          e[it] = hit_entry4[at[1:0]];
          for (int k = 0; k < it; k++) begin
            if (Packing && placed_sop[k] && op[k].voq == op[it].voq) begin
              found = 1'b1;
              e[it] = e[k];
            end
          end
          if (!found) begin
            e[it] = cand[pick[it]];
            alloc[it] = 1'b1;
            evict[it] = cand_evict[pick[it]];
            if (nalloc == 2'd2 || !cand_ok[pick[it]]) feasible[it] = 1'b0;
            if (evict[it] && closes >= close_room_i) feasible[it] = 1'b0;
          end
        end
        used = used + 2'd1;
        opened[it] = ok[it];
        open_now = ok[it];
        open_entry_now = e[it];
        if (alloc[it]) nalloc = nalloc + 2'd1;
        if (evict[it]) closes = closes + 2'd1;
      end
      placed_sop[it] = here[it] && op[it].sop && ok[it];
    end

    // OPS THAT GO
    stop = !out_room_i;
    for (int it = 0; it < 3; it++) begin
      go[it] = !stop && here[it] && feasible[it];
      if (here[it] && !feasible[it]) stop = 1'b1;
    end

    valid_d = valid_q;
    voq_d = voq_q;
    moved_d = '0;
    lru_d = lru_q;
    open_d = open_q;
    open_entry_d = open_entry_q;
    close_valid_d = '0;
    close_d = '0;
    clear_o = '0;
    nclose = '0;
    nalloc = '0;
    rsp_used = '0;
    slot = '0;
    out_o = '0;
    out_o.data = grp_i.data;
    for (int it = 0; it < 3; it++) begin
      if (go[it]) begin
        if (op[it].sop) begin
          rsp_used = rsp_used + 2'd1;
          open_d = ok[it];
          open_entry_d = e[it];
        end
        if (alloc[it]) begin
          valid_d[e[it]] = 1'b1;
          voq_d[e[it]] = op[it].voq;
          moved_d[e[it]] = 1'b1;
          nalloc = nalloc + 2'd1;
        end
        if (evict[it]) begin
          close_valid_d[slot_close[it][0]] = 1'b1;
          close_d[slot_close[it][0]] = cand_close[pick[it]];
          clear_o[e[it]] = 1'b1;
          nclose = nclose + 2'd1;
        end
        if (Packing && opened[it]) begin
          for (int j = 0; j < NumEntries; j++) begin
            lru_d[e[it]][j] = (j != int'(e[it]));
            lru_d[j][e[it]] = 1'b0;
          end
        end
        out_o.valid[it] = 1'b1;
        out_o.op[it] = op[it];
        out_o.ok[it] = ok[it];
        out_o.entry[it] = e[it];
        slot = slot + 2'd1;
      end
    end
    idx = idx_q + slot;

    // CLOSES ON TIME
    // Only in a cycle without a new entry, so the closed cell is never also a victim. Such
    // a cycle has no eviction either, so the close takes slot 0.
    if (Packing && nalloc == '0 && timed_vec != '0 && close_room_i != '0) begin
      close_valid_d[0] = 1'b1;
      close_d[0] = timed_close;
      clear_o = clear_o | timed_onehot;
      nclose = 2'd1;
    end

    out_valid_o = slot != '0;
    if (grp_valid_i && !valid4[idx]) begin
      grp_pop_o = 1'b1;
      idx_d = '0;
    end else begin
      grp_pop_o = 1'b0;
      idx_d = idx;
    end
  end

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      voq_q <= '0;
      moved_q <= '0;
      tracked_q <= '0;
      lru_q <= '0;
      open_q <= 1'b0;
      open_entry_q <= '0;
      idx_q <= '0;
      rsp_ok_q <= '0;
      rsp_wr_q <= '0;
      rsp_rd_q <= '0;
      rsp_cnt_q <= '0;
      close_valid_q <= '0;
      close_q <= '0;
    end else begin
      logic [RspW-1:0] wr;
      logic [  RspW:0] cnt;
      // Placement frees entries only without packing, never one taken in this cycle.
      valid_q <= Packing ? valid_d : (valid_d & ~release_i);
      voq_q <= voq_d;
      moved_q <= moved_d;
      tracked_q <= tracked_d;
      lru_q <= lru_d;
      open_q <= open_d;
      open_entry_q <= open_entry_d;
      idx_q <= idx_d;
      close_valid_q <= close_valid_d;
      close_q <= close_d;

      // answers in request order, port 0 first
      wr  = rsp_wr_q;
      cnt = rsp_cnt_q - (RspW + 1)'(rsp_used);
      for (int p = 0; p < 2; p++) begin
        if (adm_rsp_valid_i[p]) begin
          rsp_ok_q[wr] <= adm_rsp_ok_i[p];
          wr  = wr + 1'b1;
          cnt = cnt + 1'b1;
        end
      end
      rsp_wr_q  <= wr;
      rsp_rd_q  <= rsp_rd_q + RspW'(rsp_used);
      rsp_cnt_q <= cnt;
    end
  end

  assign nclose_o = nclose;
  assign close_valid_o = close_valid_q;
  assign close_o = close_q;
  assign ent_valid_o = valid_q;
  assign ent_voq_o = voq_q;
  assign ent_moved_o = moved_q;

  `CHB_ASSERT(a_rsp_room, rsp_cnt_q <= (RspW + 1)'(RspDepth))
  `CHB_ASSERT(a_close_room, nclose <= close_room_i)
  `CHB_ASSERT(a_cand_onehot, $onehot0(cand_hot[0]) && $onehot0(cand_hot[1]))
  // A victim is never an entry that an op in flight writes.
  `CHB_ASSERT(a_clear_idle, (clear_o & busy) == '0)
`ifndef SYNTHESIS
  // The late table match must still cover every entry whose VOQ is in the table now.
  logic [NumEntries-1:0] in_table;
  always_comb begin
    in_table = '0;
    for (int i = 0; i < NumEntries; i++) begin
      for (int t = 0; t < TableSize; t++) begin
        if (tbl_valid_i[t] && tbl_voq_i[t] == voq_q[i]) in_table[i] = 1'b1;
      end
    end
  end
  `CHB_ASSERT(a_busy_cover, (in_table & valid_q & ~busy) == '0)
`endif
  `CHB_ASSERT(a_release_used, (release_i & ~valid_q) == '0)

endmodule
