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

  // STARTS IN ORDER
  // Ops ahead of a start that must wait still go on, because one of them may be the end
  // of the packet the start is waiting for.
  always_comb begin
    logic [1:0] port;
    logic [VoqW-1:0] voq;
    logic [6:0] quot;
    logic [7:0] rem;
    logic [7:0] fill_at;
    logic [6:0] cells;
    logic [7:0] left;
    logic hit;
    logic found;
    logic [TableSize-1:0] fresh;
    logic [TableW-1:0] idx;
    seg_op_t op;

    voq = '0;
    quot = '0;
    rem = '0;
    fill_at = '0;
    cells = '0;
    left = '0;
    hit = 1'b0;
    found = 1'b0;
    fresh = '0;
    idx = '0;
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
          voq = op.voq;
          quot = op.quot;
          rem = op.rem;
          fill_at = '0;
          hit = 1'b0;
          idx = '0;
          if (Packing) begin
            for (int t = 0; t < TableSize; t++) begin
              if (tbl_valid_d[t] && tbl_voq_d[t] == voq) begin
                hit = 1'b1;
                idx = TableW'(t);
              end
            end
            if (hit) begin
              fill_at = tbl_fill_d[idx];
              if (tbl_poison_d[idx]) stall = 1'b1;
            end else begin
              found = 1'b0;
              for (int t = TableSize - 1; t >= 0; t--) begin
                if (!tbl_valid_q[t] && !fresh[t]) begin
                  found = 1'b1;
                  idx   = TableW'(t);
                end
              end
              if (!found) stall = 1'b1;
              for (int e = 0; e < NumEntries; e++) begin
                if (pool_valid_i[e] && pool_voq_i[e] == voq) fill_at = pool_fill_i[e];
              end
            end
            if (flush_valid_i && flush_voq_i == voq) stall = 1'b1;
          end
          if (!stall) begin
            {cells, left} = cell_count(fill_at, quot, rem);
            op.cells = cells;
            op.tbl = idx;
            req_valid_d[port[0]] = 1'b1;
            req_d[port[0]].voq = voq;
            req_d[port[0]].cells = cells;
            req_tbl_d[port[0]] = idx;
            if (Packing) begin
              fresh[idx] = 1'b1;
              tbl_valid_d[idx] = 1'b1;
              tbl_voq_d[idx] = voq;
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

  `CHB_ASSERT(a_rsp_on_time, adm_rsp_valid_i == pend_valid_q[AdmLatency-1])
  `CHB_ASSERT(a_second_port, !adm_req_valid_o[0] |-> !adm_req_valid_o[1])
  for (genvar t = 0; t < TableSize; t++) begin : g_tbl_check
    `CHB_ASSERT(a_cnt_range, tbl_valid_q[t] |-> tbl_cnt_q[t] != '0)
  end

endmodule
