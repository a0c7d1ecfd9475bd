// Segmenter admission requests, with the fill each VOQ will have when its packet lands.
module chb_seg_request
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // GROUPS
  input logic in_valid_i,
  input seg_group_t in_group_i,
  output logic in_ready_o,
  output logic out_valid_o,
  output seg_group_t out_group_o,
  input logic out_ready_i,

  // ADMISSION
  output logic [1:0] adm_req_valid_o,
  output adm_req_t [1:0] adm_req_o,
  input logic [1:0] adm_rsp_valid_i,
  input logic [1:0] adm_rsp_ok_i,

  // PLACEMENT STATE
  input logic [NumEntries-1:0] pool_valid_i,
  input logic [NumEntries-1:0][VoqW-1:0] pool_voq_i,
  input logic [NumEntries-1:0][7:0] pool_fill_i,
  input logic [NumEntries-1:0] pool_moved_i,
  input logic [2:0] rel_valid_i,
  input logic [2:0][TableW-1:0] rel_tbl_i,
  input logic flush_valid_i,
  input logic [VoqW-1:0] flush_voq_i,
  output logic [TableSize-1:0] tbl_valid_o,
  output logic [TableSize-1:0][VoqW-1:0] tbl_voq_o,
  output logic [TableSize-1:0] tbl_flushed_o,
  output logic [NumEntries-1:0] pin_o
);
  `include "chb_assert.svh"

  typedef struct packed {
    logic [2:0] valid;
    seg_op_t [2:0] op;
  } ops_t;

  // Where each op's VOQ stands, found a cycle before the op is decided
  typedef struct packed {
    logic [2:0][TableSize-1:0] tbl;  // table entries holding the VOQ, valid or not
    logic [2:0][NumEntries-1:0] pool;  // pool entries holding it, valid or not
    logic [2:0][2:0] ahead;  // [i][j]: op j of the group decided in that cycle has it
    logic [2:0][2:0] same;  // [i][j]: op j of the same group has it
  } lookup_t;

  // TRACKING TABLE
  // One entry per VOQ with packets requested and not yet complete at placement.
  logic [TableSize-1:0] tbl_valid_q, tbl_valid_d;
  logic [TableSize-1:0][VoqW-1:0] tbl_voq_q, tbl_voq_d;
  logic [TableSize-1:0][4:0] tbl_cnt_q, tbl_cnt_d;
  logic [TableSize-1:0][7:0] tbl_fill_q, tbl_fill_d;
  logic [TableSize-1:0] tbl_poison_q, tbl_poison_d;
  logic [TableSize-1:0] tbl_flushed_q, tbl_flushed_d;

  // REQUESTS IN FLIGHT
  logic [AdmLatency-1:0][1:0] pend_valid_q;
  logic [AdmLatency-1:0][1:0][TableW-1:0] pend_tbl_q;
  logic [1:0] req_valid_q, req_valid_d;
  adm_req_t [1:0] req_q, req_d;
  logic [1:0][TableW-1:0] req_tbl_q, req_tbl_d;

  // GROUPS WAITING
  // Two groups wait here, so that parse sees a ready from a count. The ops of the head
  // and their lookups have registers of their own, loaded as the group becomes the head.
  seg_group_t [1:0] slot_q;
  logic wr_ptr_q, rd_ptr_q;
  logic [1:0] count_q, count_d;
  logic hd_valid_q, hd_valid_d;
  ops_t hd_q, hd_d;
  lookup_t hd_lk_q, hd_lk_d;
  logic [1:0] r_idx_q, r_idx_d;  // first op of the head still to go
  logic push;
  logic pop;

  // GROUP OUT
  logic out_valid_q;
  seg_group_t out_group_q;
  logic out_room;
  seg_group_t group;

  // DECIDED IN THE CYCLE BEFORE
  logic [2:0] prev_went_q, prev_went_d;
  logic [2:0][TableSize-1:0] prev_hot_q, prev_hot_d;  // entry each start took
  logic [TableSize-1:0] fresh_q, fresh_d;  // entries taken anew

  assign out_room = !out_valid_q || out_ready_i;
  assign push = in_valid_i && count_q != 2'd2;
  assign in_ready_o = count_q != 2'd2;

  // LOOKUPS AHEAD
  // The ops that can be the head in the next cycle are the head itself, the other group
  // waiting and the group coming in. Each is compared with the table and the pool as
  // they stand now. The entries that the decision of this cycle takes are not in those
  // compares, so the next cycle takes them from the ahead matrix and masks the entries
  // taken anew. Pool entries that allocation gives a new VOQ in this cycle are masked
  // in the next.
  ops_t [2:0] cand;
  lookup_t [2:0] cand_lk;

  always_comb begin
    cand[0] = hd_q;
    cand[1] = '{valid: slot_q[!rd_ptr_q].valid, op: slot_q[!rd_ptr_q].op};
    cand[2] = '{valid: in_group_i.valid, op: in_group_i.op};
    cand_lk = '0;
    if (Packing) begin
      for (int c = 0; c < 3; c++) begin
        for (int i = 0; i < 3; i++) begin
          for (int t = 0; t < TableSize; t++) begin
            cand_lk[c].tbl[i][t] = tbl_voq_q[t] == cand[c].op[i].voq;
          end
          for (int e = 0; e < NumEntries; e++) begin
            cand_lk[c].pool[i][e] = pool_voq_i[e] == cand[c].op[i].voq;
          end
          for (int j = 0; j < 3; j++) begin
            cand_lk[c].ahead[i][j] = hd_q.op[j].voq == cand[c].op[i].voq;
            cand_lk[c].same[i][j]  = cand[c].op[j].voq == cand[c].op[i].voq;
          end
        end
      end
    end
  end

  // POOL ENTRIES READ
  // The pool entry of every start of the head is pinned, so that its cell neither
  // closes nor leaves its VOQ while a count is made from its fill. The pin comes from
  // registers alone, because allocation chooses its victims from it.
  logic [2:0][NumEntries-1:0] held;

  always_comb begin
    pin_o = '0;
    for (int i = 0; i < 3; i++) begin
      held[i] = hd_lk_q.pool[i] & pool_valid_i & ~pool_moved_i;
      if (Packing && hd_valid_q && hd_q.valid[i] && hd_q.op[i].sop) pin_o = pin_o | held[i];
    end
  end

  // LOOKUPS
  // A start's table entry is the one that a start of its VOQ took in the cycle before,
  // else its compare of the cycle before among the entries valid now. A VOQ has at most
  // one entry in each of table and pool, so a match is one-hot and read by an OR.
  logic [2:0] lk_hit;
  logic [2:0][TableW-1:0] lk_idx;
  logic [2:0][7:0] lk_fill;
  logic [2:0] lk_poison;
  logic [2:0] lk_flush;

  always_comb begin
    logic [2:0][7:0] hot_fill;  // what each start of the cycle before took
    logic [2:0][TableW-1:0] hot_idx;
    logic [2:0] hot_poison;
    logic [2:0] hot_any;
    for (int j = 0; j < 3; j++) begin
      hot_fill[j] = '0;
      hot_idx[j] = '0;
      hot_poison[j] = 1'b0;
      for (int t = 0; t < TableSize; t++) begin
        if (prev_hot_q[j][t]) begin
          hot_fill[j] = hot_fill[j] | tbl_fill_q[t];
          hot_idx[j] = hot_idx[j] | TableW'(t);
          hot_poison[j] = hot_poison[j] | tbl_poison_q[t];
        end
      end
      hot_any[j] = prev_hot_q[j] != '0;
    end

    // The entries taken in the cycle before and those listed now are read side by side,
    // and the choice between them comes last.
    for (int i = 0; i < 3; i++) begin
      logic [TableSize-1:0] listed;
      logic took;
      logic [7:0] took_fill;
      logic [TableW-1:0] took_idx;
      logic took_poison;
      logic [TableW-1:0] tidx;
      logic [7:0] tfill;
      logic tpoison;
      logic [7:0] pfill;
      took = 1'b0;
      took_fill = '0;
      took_idx = '0;
      took_poison = 1'b0;
      for (int j = 0; j < 3; j++) begin
        if (prev_went_q[j] && hd_lk_q.ahead[i][j] && hot_any[j]) begin
          took = 1'b1;
          took_fill = took_fill | hot_fill[j];
          took_idx = took_idx | hot_idx[j];
          took_poison = took_poison | hot_poison[j];
        end
      end
      listed = hd_lk_q.tbl[i] & tbl_valid_q & ~fresh_q;
      tidx = '0;
      tfill = '0;
      tpoison = 1'b0;
      for (int t = 0; t < TableSize; t++) begin
        if (listed[t]) begin
          tidx = tidx | TableW'(t);
          tfill = tfill | tbl_fill_q[t];
          tpoison = tpoison | tbl_poison_q[t];
        end
      end
      pfill = '0;
      for (int e = 0; e < NumEntries; e++) begin
        if (held[i][e]) pfill = pfill | pool_fill_i[e];
      end
      lk_hit[i] = took || listed != '0;
      lk_idx[i] = took ? took_idx : tidx;
      lk_poison[i] = took ? took_poison : tpoison;
      lk_fill[i] = took ? took_fill : (listed != '0) ? tfill : pfill;
      lk_flush[i] = flush_valid_i && flush_voq_i == hd_q.op[i].voq;
    end
  end

  // the two lowest free table entries
  logic [1:0] free_ok;
  logic [1:0][TableW-1:0] free_idx;

  always_comb begin
    logic [TableSize-1:0] free;
    logic [TableSize-1:0] below;
    logic [TableSize-1:0] first;
    logic [TableSize-1:0] rest;
    free = ~tbl_valid_q;
    below = '0;
    for (int t = 1; t < TableSize; t++) below[t] = below[t-1] | free[t-1];
    first = free & ~below;
    rest = free & ~first;
    below = '0;
    for (int t = 1; t < TableSize; t++) below[t] = below[t-1] | rest[t-1];
    rest = rest & ~below;
    free_ok = {rest != '0, first != '0};
    free_idx = '0;
    for (int t = 0; t < TableSize; t++) begin
      if (first[t]) free_idx[0] = free_idx[0] | TableW'(t);
      if (rest[t]) free_idx[1] = free_idx[1] | TableW'(t);
    end
  end

  // STARTS
  // Every op is worked out as if the ops before it went on, so only the stall runs from
  // op to op. A group holds at most two starts, so a start that takes the fill of an
  // earlier start of its VOQ takes one that was worked out from a lookup.

  // Cells and fill of start b behind start a of its VOQ, from a's fill. The fill that a
  // leaves is its fill plus its remainder, less a cell where it wraps, cut to 8 bits, or
  // none. Each case adds b's remainder in the same sum, so that no count waits for a's.
  function automatic logic [14:0] count_behind(input logic [7:0] fill_a, input logic [7:0] rem_a,
                                               input logic [6:0] quot_b, input logic [7:0] rem_b);
    logic [8:0] sum_a;
    logic [7:0] wrapped;  // a's remainder less a cell, modulo 256
    logic [8:0] plain_sum;
    logic [8:0] wrap_sum;
    logic wrap_carry;  // the fill that a leaves passed 255 before the cut
    logic [6:0] unused_cells;
    logic [7:0] left_a;
    sum_a = 9'(fill_a) + 9'(rem_a);
    {unused_cells, left_a} = cells_from_sum(sum_a, 1'b0, '0);
    if (left_a == 8'd0) return cell_count(8'd0, quot_b, rem_b);
    wrapped = rem_a - 8'(PayloadBytes);
    wrap_carry = 9'(fill_a) + 9'(wrapped) > 9'd255;
    plain_sum = 9'(fill_a) + (9'(rem_a) + 9'(rem_b));
    wrap_sum = 9'(fill_a) + (9'(wrapped) + 9'(rem_b)) - {wrap_carry, 8'd0};
    if (sum_a >= 9'(PayloadBytes)) return cells_from_sum(wrap_sum, 1'b1, quot_b);
    return cells_from_sum(plain_sum, 1'b1, quot_b);
  endfunction

  logic [2:0] eligible;
  logic [2:0] start;
  logic [2:0] hit;
  logic [2:0][TableW-1:0] idx;
  logic [2:0][6:0] cells;
  logic [2:0][7:0] left;
  logic [2:0] port;
  logic [2:0] own_stall;
  logic [2:0] goes;
  logic [2:0] went;
  logic stall;
  logic [1:0] nout;

  always_comb begin
    logic [1:0] nfresh;
    logic [1:0] nstart;
    logic [7:0] fill_at;
    logic poison;

    nfresh = '0;
    nstart = '0;
    for (int i = 0; i < 3; i++) begin
      eligible[i] = hd_valid_q && out_room && hd_q.valid[i] && 2'(i) >= r_idx_q;
      start[i] = eligible[i] && hd_q.op[i].sop;

      hit[i] = Packing && lk_hit[i];
      idx[i] = Packing ? lk_idx[i] : '0;
      fill_at = Packing ? lk_fill[i] : 8'd0;
      poison = lk_poison[i];
      {cells[i], left[i]} = cell_count(fill_at, hd_q.op[i].quot, hd_q.op[i].rem);
      for (int j = 0; j < i; j++) begin
        if (Packing && start[j] && hd_lk_q.same[i][j]) begin
          hit[i] = 1'b1;
          idx[i] = idx[j];
          poison = 1'b0;
          {cells[i], left[i]} = count_behind(lk_fill[j], hd_q.op[j].rem, hd_q.op[i].quot,
                                             hd_q.op[i].rem);
        end
      end
      if (Packing && !hit[i]) idx[i] = free_idx[nfresh[0]];

      own_stall[i] = 1'b0;
      if (Packing && start[i]) begin
        if (hit[i]) own_stall[i] = poison;
        else own_stall[i] = nfresh == 2'd2 || !free_ok[nfresh[0]];
        if (lk_flush[i]) own_stall[i] = 1'b1;
      end

      port[i] = nstart[0];
      if (start[i]) begin
        nstart = nstart + 2'd1;
        if (!hit[i]) nfresh = nfresh + 2'd1;
      end
    end

    stall = 1'b0;
    nout = '0;
    for (int i = 0; i < 3; i++) begin
      stall = stall || (eligible[i] && own_stall[i]);
      goes[i] = eligible[i] && !stall;
      went[i] = goes[i] && start[i];
      if (goes[i]) nout = nout + 2'd1;
    end
  end

  // GROUP OUT AND REQUESTS
  // The ops that go are those from r_idx_q up to the first that stalls. An index past
  // the last op reads an empty fourth op.
  always_comb begin
    logic [3:0] goes4;
    seg_op_t [3:0] ops4;
    logic [1:0] at;
    goes4 = {1'b0, goes};
    ops4 = {seg_op_t'('0), hd_q.op};
    for (int i = 0; i < 3; i++) begin
      if (hd_q.op[i].sop) begin
        ops4[i].cells = cells[i];
        ops4[i].tbl = idx[i];
      end
    end
    group = '0;
    group.data = slot_q[rd_ptr_q].data;
    for (int k = 0; k < 3; k++) begin
      at = r_idx_q + 2'(k);
      if (goes4[at]) begin
        group.valid[k] = 1'b1;
        group.op[k] = ops4[at];
      end
    end

    req_valid_d = '0;
    req_d = '0;
    req_tbl_d = '0;
    for (int i = 0; i < 3; i++) begin
      if (went[i]) begin
        req_valid_d[port[i]] = 1'b1;
        req_d[port[i]].voq = hd_q.op[i].voq;
        req_d[port[i]].cells = cells[i];
        req_tbl_d[port[i]] = idx[i];
      end
    end
  end

  // HEAD
  // The head leaves once all its ops have gone. The rest of a group waits here.
  always_comb begin
    pop = hd_valid_q && out_room && !stall;
    r_idx_d = r_idx_q;
    if (hd_valid_q && out_room) r_idx_d = stall ? r_idx_q + nout : '0;
    count_d = count_q + 2'(push) - 2'(pop);

    hd_valid_d = count_d != '0;
    hd_d = cand[0];
    hd_lk_d = cand_lk[0];
    if (pop || !hd_valid_q) begin
      hd_d = (count_q == 2'd2) ? cand[1] : cand[2];
      hd_lk_d = (count_q == 2'd2) ? cand_lk[1] : cand_lk[2];
    end
    if (!hd_valid_d) begin
      hd_d = '0;
      hd_lk_d = '0;
    end
  end

  // TABLE UPDATE
  // Releases are counted off first, from registers, and the starts of this cycle are
  // added to what is left. A flush and a refusal mark entries as they stand now: a start
  // of the flushed VOQ stalls in this cycle, and a refused start's entry is in use.
  always_comb begin
    tbl_valid_d = tbl_valid_q;
    tbl_voq_d = tbl_voq_q;
    tbl_cnt_d = tbl_cnt_q;
    tbl_fill_d = tbl_fill_q;
    tbl_poison_d = tbl_poison_q;
    tbl_flushed_d = tbl_flushed_q;
    prev_went_d = '0;
    prev_hot_d = '0;
    fresh_d = '0;

    if (Packing) begin
      for (int t = 0; t < TableSize; t++) begin
        logic [4:0] kept;
        logic [1:0] added;
        logic flushed;
        kept = tbl_cnt_q[t];
        for (int r = 0; r < 3; r++) begin
          if (rel_valid_i[r] && rel_tbl_i[r] == TableW'(t)) kept = kept - 5'd1;
        end
        flushed = flush_valid_i && tbl_valid_q[t] && kept != '0 && tbl_voq_q[t] == flush_voq_i;
        added = '0;
        for (int i = 0; i < 3; i++) begin
          if (went[i] && idx[i] == TableW'(t)) begin
            added = added + 2'd1;
            tbl_voq_d[t]  = hd_q.op[i].voq;
            tbl_fill_d[t] = left[i];
            if (!hit[i]) fresh_d[t] = 1'b1;
          end
        end
        tbl_cnt_d[t] = kept + 5'(added);
        tbl_valid_d[t] = kept != '0 || added != '0;
        if (fresh_d[t]) begin
          tbl_poison_d[t]  = 1'b0;
          tbl_flushed_d[t] = 1'b0;
        end
        if (flushed) begin
          tbl_poison_d[t]  = 1'b1;
          tbl_flushed_d[t] = 1'b1;
        end
      end

      // Fills projected past a refused or flushed packet are wrong, so the VOQ takes no
      // new request until its packets in flight have drained.
      for (int p = 0; p < 2; p++) begin
        if (adm_rsp_valid_i[p] && !adm_rsp_ok_i[p] && pend_valid_q[AdmLatency-1][p]) begin
          tbl_poison_d[pend_tbl_q[AdmLatency-1][p]] = 1'b1;
        end
      end

      prev_went_d = went;
      for (int i = 0; i < 3; i++) prev_hot_d[i] = TableSize'(1) << idx[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
      count_q <= '0;
      hd_valid_q <= 1'b0;
      hd_q <= '0;
      hd_lk_q <= '0;
      r_idx_q <= '0;
      slot_q <= '0;
      out_valid_q <= 1'b0;
      out_group_q <= '0;
      prev_went_q <= '0;
      prev_hot_q <= '0;
      fresh_q <= '0;
      tbl_valid_q <= '0;
      tbl_voq_q <= '0;
      tbl_cnt_q <= '0;
      tbl_fill_q <= '0;
      tbl_poison_q <= '0;
      tbl_flushed_q <= '0;
      pend_valid_q <= '0;
      pend_tbl_q <= '0;
      req_valid_q <= '0;
      req_q <= '0;
      req_tbl_q <= '0;
    end else begin
      if (push) begin
        slot_q[wr_ptr_q] <= in_group_i;
        wr_ptr_q <= !wr_ptr_q;
      end
      if (pop) rd_ptr_q <= !rd_ptr_q;
      count_q <= count_d;
      hd_valid_q <= hd_valid_d;
      hd_q <= hd_d;
      hd_lk_q <= hd_lk_d;
      r_idx_q <= r_idx_d;
      if (out_room) begin
        out_valid_q <= nout != '0;
        out_group_q <= group;
      end
      prev_went_q <= prev_went_d;
      prev_hot_q <= prev_hot_d;
      fresh_q <= fresh_d;
      tbl_valid_q <= tbl_valid_d;
      tbl_voq_q <= tbl_voq_d;
      tbl_cnt_q <= tbl_cnt_d;
      tbl_fill_q <= tbl_fill_d;
      tbl_poison_q <= tbl_poison_d;
      tbl_flushed_q <= tbl_flushed_d;
      req_valid_q <= req_valid_d;
      req_q <= req_d;
      req_tbl_q <= req_tbl_d;
      pend_valid_q[0] <= req_valid_q;
      pend_tbl_q[0] <= req_tbl_q;
      for (int i = 1; i < AdmLatency; i++) begin
        pend_valid_q[i] <= pend_valid_q[i-1];
        pend_tbl_q[i]   <= pend_tbl_q[i-1];
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_group_o = out_group_q;
  assign adm_req_valid_o = req_valid_q;
  assign adm_req_o = req_q;
  assign tbl_valid_o = tbl_valid_q;
  assign tbl_voq_o = tbl_voq_q;
  assign tbl_flushed_o = tbl_flushed_q;

`ifndef SYNTHESIS
  // The lookups read a match by an OR, so a VOQ holds at most one entry in the table and
  // in the pool. The lookups found a cycle ahead must equal a search of the state now.
  logic tbl_once;
  logic pool_once;
  logic [2:0] lk_same;
  always_comb begin
    tbl_once = 1'b1;
    pool_once = 1'b1;
    for (int t = 0; t < TableSize; t++) begin
      for (int u = t + 1; u < TableSize; u++) begin
        if (tbl_valid_q[t] && tbl_valid_q[u] && tbl_voq_q[t] == tbl_voq_q[u]) tbl_once = 1'b0;
      end
    end
    for (int e = 0; e < NumEntries; e++) begin
      for (int f = e + 1; f < NumEntries; f++) begin
        if (pool_valid_i[e] && pool_valid_i[f] && pool_voq_i[e] == pool_voq_i[f]) pool_once = 1'b0;
      end
    end
    for (int i = 0; i < 3; i++) begin
      logic found;
      logic [TableW-1:0] at;
      logic [7:0] fill;
      found = 1'b0;
      at = '0;
      fill = '0;
      for (int t = 0; t < TableSize; t++) begin
        if (tbl_valid_q[t] && tbl_voq_q[t] == hd_q.op[i].voq) begin
          found = 1'b1;
          at = TableW'(t);
          fill = tbl_fill_q[t];
        end
      end
      if (!found) begin
        for (int e = 0; e < NumEntries; e++) begin
          if (pool_valid_i[e] && pool_voq_i[e] == hd_q.op[i].voq) fill = pool_fill_i[e];
        end
      end
      lk_same[i] = lk_hit[i] == found && lk_fill[i] == fill &&
                   (!found || (lk_idx[i] == at && lk_poison[i] == tbl_poison_q[at]));
    end
  end
  `CHB_ASSERT(a_table_once, !Packing || tbl_once)
  `CHB_ASSERT(a_pool_once, !Packing || pool_once)
  for (genvar i = 0; i < 3; i++) begin : g_lookup_check
    `CHB_ASSERT(a_lookup_now, hd_valid_q && hd_q.valid[i] && hd_q.op[i].sop |->
                !Packing || lk_same[i])
  end
`endif

  `CHB_ASSERT(a_rsp_on_time, adm_rsp_valid_i == pend_valid_q[AdmLatency-1])
  `CHB_ASSERT(a_second_port, !adm_req_valid_o[0] |-> !adm_req_valid_o[1])
  `CHB_ASSERT(a_two_starts, hd_valid_q |-> $countones(hd_q.valid & {hd_q.op[2].sop,
              hd_q.op[1].sop, hd_q.op[0].sop}) <= 2)
  `CHB_ASSERT(a_head_slot, hd_valid_q |-> hd_q.valid == slot_q[rd_ptr_q].valid &&
              hd_q.op == slot_q[rd_ptr_q].op)
  `CHB_ASSERT(a_head_count, hd_valid_q == (count_q != '0))
  `CHB_ASSERT(a_count_range, count_q <= 2'd2)
  `CHB_ASSERT(a_out_hold, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_group_o))
  for (genvar t = 0; t < TableSize; t++) begin : g_tbl_check
    `CHB_ASSERT(a_cnt_range, tbl_valid_q[t] |-> tbl_cnt_q[t] != '0)
  end

endmodule
