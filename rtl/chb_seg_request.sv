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

  logic stall;
  logic [1:0] r_idx_q, r_idx_d;
  logic [1:0] nout;
  seg_group_t group;

  // LOOKUPS
  // Each start looks up its VOQ in the table and the pool as they stand at the start of
  // the cycle, all in parallel. A VOQ has at most one entry in each, so a match is
  // one-hot and read by an OR. A start behind another start of the same VOQ in this
  // group takes that start's result instead.
  logic [2:0] lk_hit;
  logic [2:0][TableW-1:0] lk_idx;
  logic [2:0][7:0] lk_fill;
  logic [2:0] lk_poison;
  logic [2:0] lk_flush;
  logic [1:0] free_ok;
  logic [1:0][TableW-1:0] free_idx;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      logic [VoqW-1:0] voq;
      logic [7:0] tfill;
      logic [7:0] pfill;
      voq = in_group_i.op[i].voq;
      lk_hit[i] = 1'b0;
      lk_idx[i] = '0;
      lk_poison[i] = 1'b0;
      tfill = '0;
      pfill = '0;
      for (int t = 0; t < TableSize; t++) begin
        if (tbl_valid_q[t] && tbl_voq_q[t] == voq) begin
          lk_hit[i] = 1'b1;
          lk_idx[i] = lk_idx[i] | TableW'(t);
          tfill = tfill | tbl_fill_q[t];
          lk_poison[i] = lk_poison[i] | tbl_poison_q[t];
        end
      end
      for (int e = 0; e < NumEntries; e++) begin
        if (pool_valid_i[e] && pool_voq_i[e] == voq) pfill = pfill | pool_fill_i[e];
      end
      lk_fill[i] = lk_hit[i] ? tfill : pfill;
      lk_flush[i] = flush_valid_i && flush_voq_i == voq;
    end
  end

  // the two lowest free table entries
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

  // STARTS IN ORDER
  // Ops ahead of a start that must wait still go on, because one of them may be the end
  // of the packet the start is waiting for.
  always_comb begin
    logic [1:0] port;
    logic [1:0] nfresh;
    logic [7:0] fill_at;
    logic [6:0] cells;
    logic [7:0] left;
    logic hit;
    logic poison;
    logic [TableW-1:0] idx;
    logic [2:0] went;
    logic [2:0][TableW-1:0] went_idx;
    logic [2:0][7:0] went_left;
    seg_op_t op;

    fill_at = '0;
    cells = '0;
    left = '0;
    hit = 1'b0;
    poison = 1'b0;
    idx = '0;
    went = '0;
    went_idx = '0;
    went_left = '0;
    nfresh = '0;
    op = '0;
    tbl_valid_d = tbl_valid_q;
    tbl_voq_d = tbl_voq_q;
    tbl_cnt_d = tbl_cnt_q;
    tbl_fill_d = tbl_fill_q;
    tbl_poison_d = tbl_poison_q;
    tbl_flushed_d = tbl_flushed_q;
    group = '0;
    group.data = in_group_i.data;
    stall = 1'b0;
    port = '0;
    nout = '0;
    req_valid_d = '0;
    req_d = '0;
    req_tbl_d = '0;

    for (int i = 0; i < 3; i++) begin
      if (in_valid_i && in_group_i.valid[i] && 2'(i) >= r_idx_q && !stall) begin
        op = in_group_i.op[i];
        if (op.sop) begin
          fill_at = '0;
          hit = 1'b0;
          poison = 1'b0;
          idx = '0;
          if (Packing) begin
            hit = lk_hit[i];
            idx = lk_idx[i];
            fill_at = lk_fill[i];
            poison = lk_poison[i];
            for (int j = 0; j < i; j++) begin
              if (went[j] && in_group_i.op[j].voq == op.voq) begin
                hit = 1'b1;
                idx = went_idx[j];
                fill_at = went_left[j];
                poison = 1'b0;
              end
            end
            if (hit) begin
              if (poison) stall = 1'b1;
            end else begin
              idx = free_idx[nfresh[0]];
              if (nfresh == 2'd2 || !free_ok[nfresh[0]]) stall = 1'b1;
            end
            if (lk_flush[i]) stall = 1'b1;
          end
          if (!stall) begin
            {cells, left} = cell_count(fill_at, op.quot, op.rem);
            op.cells = cells;
            op.tbl = idx;
            req_valid_d[port[0]] = 1'b1;
            req_d[port[0]].voq = op.voq;
            req_d[port[0]].cells = cells;
            req_tbl_d[port[0]] = idx;
            if (Packing) begin
              went[i] = 1'b1;
              went_idx[i] = idx;
              went_left[i] = left;
              if (!hit) nfresh = nfresh + 2'd1;
              tbl_valid_d[idx] = 1'b1;
              tbl_voq_d[idx] = op.voq;
              tbl_cnt_d[idx] = (hit ? tbl_cnt_d[idx] : 5'd0) + 5'd1;
              tbl_fill_d[idx] = left;
              if (!hit) begin
                tbl_poison_d[idx]  = 1'b0;
                tbl_flushed_d[idx] = 1'b0;
              end
            end
            port = port + 2'd1;
          end
        end
        if (!stall) begin
          group.op[nout] = op;
          group.valid[nout] = 1'b1;
          nout = nout + 2'd1;
        end
      end
    end

    if (!out_ready_i || nout == '0) begin
      req_valid_d = '0;
      tbl_valid_d = tbl_valid_q;
      tbl_voq_d = tbl_voq_q;
      tbl_cnt_d = tbl_cnt_q;
      tbl_fill_d = tbl_fill_q;
      tbl_poison_d = tbl_poison_q;
      tbl_flushed_d = tbl_flushed_q;
    end

    // the rest of a group waits here
    r_idx_d = r_idx_q;
    if (in_valid_i && out_ready_i) begin
      if (!stall) r_idx_d = '0;
      else r_idx_d = r_idx_q + nout;
    end

    if (Packing) begin
      // RELEASES
      for (int r = 0; r < 3; r++) begin
        if (rel_valid_i[r]) tbl_cnt_d[rel_tbl_i[r]] = tbl_cnt_d[rel_tbl_i[r]] - 5'd1;
      end
      for (int t = 0; t < TableSize; t++) begin
        if (tbl_cnt_d[t] == '0) tbl_valid_d[t] = 1'b0;
      end

      // REFUSALS AND FLUSHES
      // Fills projected past a refused or flushed packet are wrong, so the VOQ takes no
      // new request until its packets in flight have drained.
      for (int p = 0; p < 2; p++) begin
        if (adm_rsp_valid_i[p] && !adm_rsp_ok_i[p] && pend_valid_q[AdmLatency-1][p]) begin
          tbl_poison_d[pend_tbl_q[AdmLatency-1][p]] = 1'b1;
        end
      end
      if (flush_valid_i) begin
        for (int t = 0; t < TableSize; t++) begin
          if (tbl_valid_d[t] && tbl_voq_d[t] == flush_voq_i) begin
            tbl_poison_d[t]  = 1'b1;
            tbl_flushed_d[t] = 1'b1;
          end
        end
      end
    end
  end

  // POOL ENTRIES READ
  // Every start waiting here pins its VOQ's pool entry, whether or not it is requested in
  // this cycle, so the pin comes from registers alone.
  always_comb begin
    pin_o = '0;
    for (int e = 0; e < NumEntries; e++) begin
      for (int i = 0; i < 3; i++) begin
        if (Packing && in_valid_i && in_group_i.valid[i] && in_group_i.op[i].sop &&
            pool_valid_i[e] && pool_voq_i[e] == in_group_i.op[i].voq) begin
          pin_o[e] = 1'b1;
        end
      end
    end
  end

  assign in_ready_o  = out_ready_i && !stall;
  assign out_valid_o = in_valid_i && nout != '0;
  assign out_group_o = group;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_idx_q <= '0;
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
      r_idx_q <= r_idx_d;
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

  assign adm_req_valid_o = req_valid_q;
  assign adm_req_o = req_q;
  assign tbl_valid_o = tbl_valid_q;
  assign tbl_voq_o = tbl_voq_q;
  assign tbl_flushed_o = tbl_flushed_q;

`ifndef SYNTHESIS
  // The lookups read a match by an OR, so a VOQ holds at most one entry in the table and
  // in the pool.
  logic tbl_once;
  logic pool_once;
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
  end
  `CHB_ASSERT(a_table_once, !Packing || tbl_once)
  `CHB_ASSERT(a_pool_once, !Packing || pool_once)
`endif

  `CHB_ASSERT(a_rsp_on_time, adm_rsp_valid_i == pend_valid_q[AdmLatency-1])
  `CHB_ASSERT(a_second_port, !adm_req_valid_o[0] |-> !adm_req_valid_o[1])
  for (genvar t = 0; t < TableSize; t++) begin : g_tbl_check
    `CHB_ASSERT(a_cnt_range, tbl_valid_q[t] |-> tbl_cnt_q[t] != '0)
  end

endmodule
