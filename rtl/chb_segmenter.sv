// Segmenter: host packets into per-VOQ cells for the VOQ manager.
module chb_segmenter
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input glb_cfg_t glb_i,
  input seg_cfg_t cfg_i,
  input logic init_done_i,

  // HOST RECEIVE
  input logic host_valid_i,
  output logic host_ready_o,
  input logic [HostBits-1:0] host_data_i,
  input host_rx_seg_t [HostSegs-1:0] host_seg_i,

  // VOQ MANAGER
  output logic [1:0] adm_req_valid_o,
  output adm_req_t [1:0] adm_req_o,
  input logic [1:0] adm_rsp_valid_i,
  input logic [1:0] adm_rsp_ok_i,
  output logic adm_ret_valid_o,
  output adm_ret_t adm_ret_o,
  output logic cell_valid_o,
  input logic cell_ready_i,
  output icell_t cell_o,
  input logic flush_valid_i,
  input logic [VoqW-1:0] flush_voq_i,
  input logic [NumVoqs-1:0] credit_idle_i,

  // MULTICAST GROUP TABLE
  input logic mcg_req_valid_i,
  input mcg_req_t mcg_req_i,
  output logic mcg_rsp_valid_o,
  output logic [31:0] mcg_rsp_rdata_o,

  output seg_ev_t ev_o
);
  `include "chb_assert.svh"

  typedef struct packed {
    logic [HostBits-1:0] data;
    seg_piece_t [2:0] pieces;
    logic [1:0] count;
  } beat_t;

  // The adapter enable acts elsewhere, not on the segmenter.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_enable;
  assign unused_enable = glb_i.enable;
  /* verilator lint_on UNUSEDSIGNAL */

  // INPUT
  logic run_q;
  logic beat_ready;
  logic beat_valid;
  beat_t beat_in;
  beat_t beat;
  logic beat_pop;
  logic [1:0] beat_count;
  logic beat_push;
  seg_piece_t [2:0] pieces;
  logic [1:0] npieces;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  assign host_ready_o = run_q && init_done_i && beat_ready;
  assign beat_push = host_valid_i && host_ready_o;

  // The pieces of a beat are stored with it, because parse has no time left to find them.
  chb_seg_pieces u_pieces (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .adapter_count_i(glb_i.adapter_count),
    .take_i         (beat_push),
    .seg_i          (host_seg_i),
    .pieces_o       (pieces),
    .count_o        (npieces)
  );

  assign beat_in = '{data: host_data_i, pieces: pieces, count: npieces};

  chb_fifo #(
    .T    (beat_t),
    .Depth(2)
  ) u_beats (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (beat_push),
    .in_ready_o (beat_ready),
    .in_data_i  (beat_in),
    .out_valid_o(beat_valid),
    .out_ready_i(beat_pop),
    .out_data_o (beat),
    .count_o    (beat_count)
  );

  // FLUSH
  // The flush is taken into a register before any stage sees it, so that the port
  // budget is not spent on the pool's ops. Every stage sees it in the same cycle. The
  // pool entries of its VOQ are matched on the way in, so that allocation's victims
  // start from registers. An entry that allocation gives a VOQ in the same cycle is
  // busy in the next anyway.
  logic flush_q;
  logic [VoqW-1:0] flush_voq_q;
  logic [NumEntries-1:0] flush_hit_q;
  logic [NumEntries-1:0] pool_valid;
  logic [NumEntries-1:0][VoqW-1:0] pool_voq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
      flush_voq_q <= '0;
      flush_hit_q <= '0;
    end else begin
      flush_q <= flush_valid_i;
      flush_voq_q <= flush_voq_i;
      for (int e = 0; e < NumEntries; e++) begin
        flush_hit_q[e] <= flush_valid_i && pool_voq[e] == flush_voq_i;
      end
    end
  end

  // PARSE
  logic parse_valid;
  logic parse_ready;
  seg_group_t parse_group;
  logic lk_read;
  logic lk_req;
  logic [McGroupW-1:0] lk_group;
  logic lk_grant;
  logic lk_valid;
  logic [NumAdapters-1:0] lk_bitmap;
  logic list_free;
  logic [1:0] ev_runt, ev_bad_dest, ev_mc_empty;

  chb_seg_parse u_parse (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .adapter_count_i(glb_i.adapter_count),
    .in_valid_i     (beat_valid),
    .in_data_i      (beat.data),
    .in_pieces_i    (beat.pieces),
    .in_count_i     (beat.count),
    .in_pop_o       (beat_pop),
    .out_valid_o    (parse_valid),
    .out_ready_i    (parse_ready),
    .out_group_o    (parse_group),
    .lk_valid_i     (lk_valid),
    .lk_bitmap_i    (lk_bitmap),
    .list_free_o    (list_free),
    .ev_runt_o      (ev_runt),
    .ev_bad_dest_o  (ev_bad_dest),
    .ev_mc_empty_o  (ev_mc_empty)
  );

  // Group lookups start from the beats taken off the host bus, so that the first
  // destination of a multicast start is known when parse takes the start.
  chb_seg_lookup u_lookup (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .host_valid_i(host_valid_i),
    .host_ready_i(host_ready_o),
    .host_seg_i  (host_seg_i),
    .list_free_i (list_free),
    .lk_read_o   (lk_read),
    .lk_req_o    (lk_req),
    .lk_group_o  (lk_group),
    .lk_grant_i  (lk_grant)
  );

  chb_seg_mcast u_mcast (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(mcg_req_valid_i),
    .req_i      (mcg_req_i),
    .rsp_valid_o(mcg_rsp_valid_o),
    .rsp_rdata_o(mcg_rsp_rdata_o),
    .lk_read_i  (lk_read),
    .lk_req_i   (lk_req),
    .lk_group_i (lk_group),
    .lk_grant_o (lk_grant),
    .lk_valid_o (lk_valid),
    .lk_bitmap_o(lk_bitmap)
  );

  // ADMISSION
  logic req_valid;
  logic req_ready;
  seg_group_t req_group;
  logic [NumEntries-1:0][7:0] pool_fill;
  logic [NumEntries-1:0] pool_moved;
  logic [2:0] rel_valid;
  logic [2:0][TableW-1:0] rel_tbl;
  logic [TableSize-1:0] tbl_valid;
  logic [TableSize-1:0][VoqW-1:0] tbl_voq;
  logic [TableSize-1:0] tbl_flushed;
  logic [NumEntries-1:0] pin;

  chb_seg_request u_request (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .in_valid_i     (parse_valid),
    .in_group_i     (parse_group),
    .in_ready_o     (parse_ready),
    .out_valid_o    (req_valid),
    .out_group_o    (req_group),
    .out_ready_i    (req_ready),
    .adm_req_valid_o(adm_req_valid_o),
    .adm_req_o      (adm_req_o),
    .adm_rsp_valid_i(adm_rsp_valid_i),
    .adm_rsp_ok_i   (adm_rsp_ok_i),
    .pool_valid_i   (pool_valid),
    .pool_voq_i     (pool_voq),
    .pool_fill_i    (pool_fill),
    .pool_moved_i   (pool_moved),
    .rel_valid_i    (rel_valid),
    .rel_tbl_i      (rel_tbl),
    .flush_valid_i  (flush_q),
    .flush_voq_i    (flush_voq_q),
    .tbl_valid_o    (tbl_valid),
    .tbl_voq_o      (tbl_voq),
    .tbl_flushed_o  (tbl_flushed),
    .pin_o          (pin)
  );

  // Groups wait here for their admission answers.
  logic grp_valid;
  logic grp_pop;
  seg_group_t grp;
  logic [$clog2(GroupDepth+4)-1:0] grp_count;

  chb_seg_queue #(
    .T    (seg_group_t),
    .Depth(GroupDepth)
  ) u_groups (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (req_valid),
    .in_ready_o (req_ready),
    .in_data_i  (req_group),
    .out_valid_o(grp_valid),
    .out_ready_i(grp_pop),
    .out_data_o (grp),
    .count_o    (grp_count)
  );

  // PLACEMENT
  logic done_valid;
  logic [BufW-1:0] done_buf;
  logic [HostBits-1:0] wr_data;
  seg_wr_t [2:0] rot;
  seg_wr_t [2:0] wr;
  seg_patch_t [2:0] patch;
  logic [CloseSlots-1:0] close_valid;
  seg_close_t [CloseSlots-1:0] close;
  logic [1:0] ev_adm_drop, ev_len, ev_missing, ev_host_err;
  logic [2:0] ev_cut;
  logic ret_room;
  logic [1:0] ret_valid;
  adm_ret_t [1:0] ret;

  chb_seg_pool u_pool (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .grp_valid_i    (grp_valid),
    .grp_i          (grp),
    .grp_pop_o      (grp_pop),
    .adm_rsp_valid_i(adm_rsp_valid_i),
    .adm_rsp_ok_i   (adm_rsp_ok_i),
    .tbl_valid_i    (tbl_valid),
    .tbl_voq_i      (tbl_voq),
    .tbl_flushed_i  (tbl_flushed),
    .pin_i          (pin),
    .rel_valid_o    (rel_valid),
    .rel_tbl_o      (rel_tbl),
    .pool_valid_o   (pool_valid),
    .pool_voq_o     (pool_voq),
    .pool_fill_o    (pool_fill),
    .pool_moved_o   (pool_moved),
    .flush_valid_i  (flush_q),
    .flush_voq_i    (flush_voq_q),
    .flush_hit_i    (flush_hit_q),
    .credit_idle_i  (credit_idle_i),
    .done_valid_i   (done_valid),
    .done_buf_i     (done_buf),
    .data_o         (wr_data),
    .rot_o          (rot),
    .wr_o           (wr),
    .patch_o        (patch),
    .close_valid_o  (close_valid),
    .close_o        (close),
    .ret_room_i     (ret_room),
    .ret_valid_o    (ret_valid),
    .ret_o          (ret),
    .ev_adm_drop_o  (ev_adm_drop),
    .ev_len_o       (ev_len),
    .ev_missing_o   (ev_missing),
    .ev_host_err_o  (ev_host_err),
    .ev_flush_cut_o (ev_cut)
  );

  chb_seg_ret u_ret (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (ret_valid),
    .in_i       (ret),
    .room_o     (ret_room),
    .out_valid_o(adm_ret_valid_o),
    .out_o      (adm_ret_o)
  );

  // CELLS
  logic rd_valid;
  logic rd_room;
  logic rd_busy;
  icell_t rd_cell;
  logic [2:0] ev_pkts;
  logic crc_valid;
  logic crc_busy;
  icell_t crc_cell;
  logic [$clog2(OutDepth):0] out_count;
  logic out_ready;

  chb_seg_cellbuf u_cellbuf (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .data_i       (wr_data),
    .rot_i        (rot),
    .wr_i         (wr),
    .patch_i      (patch),
    .close_valid_i(close_valid),
    .close_i      (close),
    .done_valid_o (done_valid),
    .done_buf_o   (done_buf),
    .rd_valid_o   (rd_valid),
    .rd_room_i    (rd_room),
    .rd_busy_o    (rd_busy),
    .rd_cell_o    (rd_cell),
    .ev_pkts_o    (ev_pkts)
  );

  assign rd_room = 32'(out_count) + 32'(crc_busy) + 32'(rd_busy) < OutDepth;

  chb_seg_crc u_crc (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (rd_valid),
    .in_cell_i  (rd_cell),
    .out_valid_o(crc_valid),
    .out_cell_o (crc_cell),
    .busy_o     (crc_busy)
  );

  // OUTPUT QUEUE
  // The head has a register of its own, so the cell port is driven straight from flops.
  icell_t out_head_q;
  icell_t out_tail_q;
  logic   out_head_valid_q;
  logic   out_tail_valid_q;

  // The ready input only chooses between two next values of the head, because it fans
  // out to every bit of it. The CRC stage sends only while the tail is empty, so the tail
  // can take every cell it sends and keep it only when the head cannot move.
  icell_t head_moved;

  assign head_moved = out_tail_valid_q ? out_tail_q : crc_cell;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_head_valid_q <= 1'b0;
      out_tail_valid_q <= 1'b0;
      out_head_q <= '0;
      out_tail_q <= '0;
    end else begin
      if (cell_ready_i || !out_head_valid_q) begin
        out_head_valid_q <= out_tail_valid_q || crc_valid;
        out_tail_valid_q <= 1'b0;
        out_head_q <= head_moved;
      end else begin
        out_tail_valid_q <= out_tail_valid_q || crc_valid;
      end
      if (crc_valid) out_tail_q <= crc_cell;
    end
  end

  assign out_ready = !out_tail_valid_q;
  assign out_count = ($clog2(
      OutDepth
  ) + 1)'(out_head_valid_q) + ($clog2(
      OutDepth
  ) + 1)'(out_tail_valid_q);

  if (OutDepth != 2) begin : g_out_depth
    $error("the output queue is written for two cells");
  end
  assign cell_valid_o = out_head_valid_q;
  assign cell_o = out_head_q;

  // COUNTER EVENTS
  // Delivered packets and flush cuts can exceed three in a cycle, so the surplus waits.
  logic [7:0] pkts_acc_q, pkts_acc_d;
  logic [7:0] cut_acc_q, cut_acc_d;
  logic [2:0] cut_q;  // flush cuts of the last cycle, kept off the pool's paths
  seg_ev_t ev_q, ev_d;

  always_comb begin
    logic [7:0] pkts_sum;
    logic [7:0] cut_sum;
    pkts_sum = pkts_acc_q + 8'(ev_pkts);
    cut_sum = cut_acc_q + 8'(cut_q);
    ev_d = '0;
    ev_d.pkts = (pkts_sum > 8'd3) ? 2'd3 : pkts_sum[1:0];
    ev_d.flush_cut = (cut_sum > 8'd3) ? 2'd3 : cut_sum[1:0];
    pkts_acc_d = pkts_sum - 8'(ev_d.pkts);
    cut_acc_d = cut_sum - 8'(ev_d.flush_cut);
    ev_d.runt = ev_runt;
    ev_d.bad_dest = ev_bad_dest;
    ev_d.mc_empty = ev_mc_empty;
    ev_d.adm_drop = ev_adm_drop;
    ev_d.len_mismatch = ev_len;
    ev_d.missing_eop = ev_missing;
    ev_d.host_err = ev_host_err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkts_acc_q <= '0;
      cut_acc_q <= '0;
      cut_q <= '0;
      ev_q <= '0;
    end else begin
      pkts_acc_q <= pkts_acc_d;
      cut_acc_q <= cut_acc_d;
      cut_q <= ev_cut;
      ev_q <= ev_d;
    end
  end

  assign ev_o = ev_q;

  `CHB_ASSERT(a_ready_in_init, !init_done_i |-> !host_ready_o)
  `CHB_ASSERT(a_cell_room, crc_valid |-> out_ready)
  `CHB_ASSERT(a_cell_hold, cell_valid_o && !cell_ready_i |=> cell_valid_o && $stable(cell_o))
  `CHB_ASSERT(a_tail_behind_head, out_tail_valid_q |-> out_head_valid_q)
  `CHB_ASSERT(a_cell_payload, cell_valid_o |-> cell_o.meta.fill != '0)
  `CHB_ASSERT(a_ret_cells, adm_ret_valid_o |-> adm_ret_o.cells != '0)
  `CHB_ASSERT(a_beat_count, beat_count <= 2'd2)
  `CHB_ASSERT(a_group_count, 32'(grp_count) <= GroupDepth + 3)
`ifndef SYNTHESIS
  logic [NumEntries-1:0] flush_now;
  always_comb begin
    for (int e = 0; e < NumEntries; e++) flush_now[e] = pool_voq[e] == flush_voq_q;
  end
  `CHB_ASSERT(a_flush_hit, flush_q |-> (flush_now & ~flush_hit_q & ~pool_moved) == '0)
`endif
  `CHB_ASSERT(a_acc_room, pkts_acc_q < 8'd200 && cut_acc_q < 8'd200)
  `CHB_ASSERT_KNOWN(a_ready_known, host_ready_o)
  `CHB_ASSERT_KNOWN(a_cell_valid_known, cell_valid_o)
  `CHB_ASSERT_KNOWN(a_adm_known, adm_req_valid_o)

endmodule
