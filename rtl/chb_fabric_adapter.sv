// Top level of the fabric adapter: host bus, eight fabric links and APB.
module chb_fabric_adapter
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic [AdapterIdW-1:0] adapter_id_i,

  // HOST RECEIVE
  input logic host_rx_valid_i,
  output logic host_rx_ready_o,
  input logic [HostBits-1:0] host_rx_data_i,
  input host_rx_seg_t [HostSegs-1:0] host_rx_seg_i,

  // HOST TRANSMIT
  output logic host_tx_valid_o,
  input logic host_tx_ready_i,
  output logic [HostBits-1:0] host_tx_data_o,
  output host_tx_seg_t [HostSegs-1:0] host_tx_seg_o,
  input logic [NumPorts-1:0] host_tx_pause_i,

  // FABRIC LINKS
  output logic [NumPlanes-1:0] link_tx_valid_o,
  output logic [NumPlanes-1:0] link_tx_start_o,
  output logic [NumPlanes-1:0][BeatBits-1:0] link_tx_data_o,
  input logic [NumPlanes-1:0] link_tx_ready_i,
  input logic [NumPlanes-1:0] link_rx_valid_i,
  input logic [NumPlanes-1:0] link_rx_start_i,
  input logic [NumPlanes-1:0][BeatBits-1:0] link_rx_data_i,
  input logic [NumPlanes-1:0] link_up_i,
  input logic [NumPlanes-1:0][NumClasses-1:0] link_xoff_i,

  // APB
  input logic psel_i,
  input logic penable_i,
  input logic pwrite_i,
  input logic [15:0] paddr_i,
  input logic [31:0] pwdata_i,
  input logic [3:0] pstrb_i,
  input logic [2:0] pprot_i,
  output logic pready_o,
  output logic [31:0] prdata_o,
  output logic pslverr_o,
  output logic irq_o
);

  `include "chb_assert.svh"

  // CONFIGURATION AND STATUS
  cfg_t cfg;
  logic sw_flush_valid;
  logic [VoqW-1:0] sw_flush_voq;
  logic mcg_req_valid;
  mcg_req_t mcg_req;
  logic mcg_rsp_valid;
  logic [31:0] mcg_rsp_rdata;
  logic init_done;
  logic voq_init_done;
  logic rsq_init_done;
  logic rsq_flush_ready;
  logic rsq_rpt_ready;
  logic rsq_rpt_room;
  logic rsq_rpt_valid;
  logic reasm_init_done;

  seg_ev_t seg_ev;
  voq_ev_t voq_ev;
  link_ev_t [NumPlanes-1:0] link_ev;
  ctrl_ev_t ctrl_ev;
  rsq_ev_t rsq_ev;
  reasm_ev_t reasm_ev;
  ph_ev_t ph_ev;

  // INGRESS
  logic [1:0] adm_req_valid;
  adm_req_t [1:0] adm_req;
  logic [1:0] adm_rsp_valid;
  logic [1:0] adm_rsp_ok;
  logic adm_ret_valid;
  adm_ret_t adm_ret;
  logic icell_valid;
  logic icell_ready;
  icell_t icell;
  logic voq_flush_valid;
  logic [VoqW-1:0] voq_flush_voq;
  logic voq_upd_valid;
  voq_upd_t voq_upd;
  logic deq_valid;
  logic [VoqW-1:0] deq_voq;
  logic deq_rsp_valid;
  icell_t deq_rsp;
  logic elig_valid;
  elig_upd_t elig;
  logic [NumVoqs-1:0] credit_idle;
  logic dep_valid;
  departure_t dep;
  logic stamp_valid;
  stamp_t stamp;
  logic [NumPlanes-1:0] tx_data_valid;
  logic [NumPlanes-1:0] tx_data_ready;
  logic [NumPlanes-1:0] tx_data_open;
  logic [NumPlanes-1:0] tx_ret_valid;
  logic [NumPlanes-1:0] tx_ret_ready;
  txcell_t [NumPlanes-1:0] tx_ret_cell;
  txcell_t tx_data_cell;

  // CONTROL LOOP
  logic [NumPlanes-1:0] tx_ctrl_valid;
  logic [NumPlanes-1:0] tx_ctrl_ready;
  logic [NumPlanes-1:0] tx_ctrl_owed;
  ctrl_cell_t [NumPlanes-1:0] tx_ctrl_cell;
  logic [NumPlanes-1:0] rx_ctrl_valid;
  logic [NumPlanes-1:0] rx_ctrl_ready;
  rxcell_t [NumPlanes-1:0] rx_ctrl_cell;
  logic grant_valid;
  ctrl_msg_t grant_msg;
  logic rpt_pend_valid;
  logic [AdapterW-1:0] rpt_pend_dest;
  logic rpt_pend_urgent;
  logic rpt_rd_valid;
  logic [AdapterW-1:0] rpt_rd_dest;
  logic rpt_msg_valid;
  logic rpt_msg_last;
  ctrl_msg_t rpt_msg;
  logic report_valid;
  ctrl_msg_t report_msg;
  logic gnt_pend_valid;
  logic [AdapterW-1:0] gnt_pend_src;
  logic gnt_pend_urgent;
  logic gnt_rd_valid;
  logic [AdapterW-1:0] gnt_rd_src;
  logic gnt_msg_valid;
  logic gnt_msg_last;
  ctrl_msg_t gnt_msg;

  // PAIR RESYNC
  logic [NumAdapters-1:0] pair_synced;
  logic rsy_rx_valid;
  ctrl_msg_t rsy_rx_msg;
  logic rsy_pend_valid;
  logic [AdapterW-1:0] rsy_pend_dest;
  logic rsy_rd_valid;
  logic [AdapterW-1:0] rsy_rd_dest;
  logic rsy_msg_valid;
  logic rsy_msg_last;
  ctrl_msg_t rsy_msg;
  logic rsy_rc_valid;
  logic rsy_rc_ready;
  rsy_credit_op_t rsy_rc_op;
  logic rsy_rc_res_valid;
  rsy_credit_res_t rsy_rc_res;
  logic rsy_ec_valid;
  logic rsy_ec_ready;
  rsy_egress_op_t rsy_ec_op;
  logic rsy_ec_res_valid;
  rsy_egress_res_t rsy_ec_res;
  logic rsy_rl_valid;
  logic rsy_rl_ready;
  rsy_release_op_t rsy_rl_op;
  logic rsy_rl_res_valid;
  logic [SeqW-1:0] rsy_rl_done_next;
  logic rsy_fl_valid;
  rsq_flush_t rsy_fl;
  // The resequencer leaves its unsynced count at 0, and the gate's count takes its place.
  /* verilator lint_off UNUSEDSIGNAL */
  rsq_ev_t rsq_core_ev;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] rsq_unsynced;
  logic [NumPlanes-1:0] reasm_cell_valid;
  logic [NumPlanes-1:0] reasm_cell_ready;
  logic [NumPlanes-1:0] check_cell_valid;
  logic [NumPlanes-1:0] check_cell_ready;
  logic issued_wr;
  logic [CtxW-1:0] issued_ctx;
  logic [chb_ecs_pkg::IssuedW-1:0] issued;
  logic [NumVoqs-1:0] issued_known;
  logic far_valid;
  logic [AdapterW-1:0] far_src;
  logic [ClassW-1:0] far_cls;
  logic class_busy;
  logic [AdapterW-1:0] class_src;
  logic [ClassW-1:0] class_cls;
  logic rsy_msg_ignored;
  logic rsy_ignored;
  logic [NumAdapters-1:0] src_busy;
  logic heard_valid;
  logic [AdapterW-1:0] heard_src;
  logic pairs_synced;

  // EGRESS
  logic [NumPlanes-1:0] rx_data_valid;
  logic [NumPlanes-1:0] rx_data_ready;
  rxcell_t [NumPlanes-1:0] rx_data_cell;
  logic [NumPlanes-1:0][AdapterW-1:0] rx_data_src;
  logic [NumPlanes-1:0][ClassW-1:0] rx_data_cls;
  logic [NumPlanes-1:0] rx_data_beyond;
  logic [NumPlanes-1:0] rx_check_valid;
  rx_check_t [NumPlanes-1:0] rx_check;
  logic [NumPlanes-1:0] rx_verdict_valid;
  rx_verdict_t rx_verdict;
  logic arr_valid;
  logic arr_ready;
  rsq_arrival_t arr;
  logic rsq_valid;
  logic rsq_ready;
  rsq_out_t rsq_out;
  logic done_valid;
  logic rpt_kept_valid;
  rsq_report_t rpt_kept;
  logic open_valid;
  open_upd_t open_upd;
  seq_done_t done;
  logic [GranuleW:0] free_granules;
  logic [1:0] pkt_enq_valid;
  logic [1:0][QueueW-1:0] pkt_enq_queue;
  logic [NumQueues-1:0][PktLanesW-1:0] pkt_lanes_max;
  logic [1:0] pkt_req_valid;
  logic [1:0][QueueW-1:0] pkt_req_queue;
  logic pkt_req_ready;
  logic [1:0] chunk_valid;
  chunk_t [1:0] chunk;
  logic chunk_ready;

  // PLANE HEALTH
  logic [NumPlanes-1:0] rx_keepalive;
  logic [NumPlanes-1:0] rx_error;
  logic [NumPlanes-1:0] reach_valid;
  reach_upd_t [NumPlanes-1:0] reach_upd;
  logic [NumPlanes-1:0] spray_mask;
  logic [NumAdapters-1:0][NumPlanes-1:0] reach;
  logic [NumPlanes-1:0] rx_live;
  logic ph_flush_valid;
  logic [AdapterW-1:0] ph_flush_dest;

  // SEGMENTER
  chb_segmenter u_segmenter (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .glb_i          (cfg.glb),
    .cfg_i          (cfg.seg),
    .init_done_i    (init_done),
    .host_valid_i   (host_rx_valid_i),
    .host_ready_o   (host_rx_ready_o),
    .host_data_i    (host_rx_data_i),
    .host_seg_i     (host_rx_seg_i),
    .adm_req_valid_o(adm_req_valid),
    .adm_req_o      (adm_req),
    .adm_rsp_valid_i(adm_rsp_valid),
    .adm_rsp_ok_i   (adm_rsp_ok),
    .adm_ret_valid_o(adm_ret_valid),
    .adm_ret_o      (adm_ret),
    .cell_valid_o   (icell_valid),
    .cell_ready_i   (icell_ready),
    .cell_o         (icell),
    .flush_valid_i  (voq_flush_valid),
    .flush_voq_i    (voq_flush_voq),
    .credit_idle_i  (credit_idle),
    .mcg_req_valid_i(mcg_req_valid),
    .mcg_req_i      (mcg_req),
    .mcg_rsp_valid_o(mcg_rsp_valid),
    .mcg_rsp_rdata_o(mcg_rsp_rdata),
    .ev_o           (seg_ev)
  );

  // VOQ MANAGER
  chb_voq_mgr u_voq_mgr (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg.voq),
    .adm_req_valid_i (adm_req_valid),
    .adm_req_i       (adm_req),
    .adm_rsp_valid_o (adm_rsp_valid),
    .adm_rsp_ok_o    (adm_rsp_ok),
    .adm_ret_valid_i (adm_ret_valid),
    .adm_ret_i       (adm_ret),
    .cell_valid_i    (icell_valid),
    .cell_ready_o    (icell_ready),
    .cell_i          (icell),
    .deq_valid_i     (deq_valid),
    .deq_voq_i       (deq_voq),
    .deq_rsp_valid_o (deq_rsp_valid),
    .deq_rsp_o       (deq_rsp),
    .upd_valid_o     (voq_upd_valid),
    .upd_o           (voq_upd),
    .ph_flush_valid_i(ph_flush_valid),
    .ph_flush_dest_i (ph_flush_dest),
    .sw_flush_valid_i(sw_flush_valid),
    .sw_flush_voq_i  (sw_flush_voq),
    .flush_valid_o   (voq_flush_valid),
    .flush_voq_o     (voq_flush_voq),
    .init_done_o     (voq_init_done),
    .ev_o            (voq_ev)
  );

  // REQUEST AND CREDIT
  chb_req_credit #(
    .DepLag(2)
  ) u_req_credit (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .glb_i           (cfg.glb),
    .cfg_i           (cfg.ctrl),
    .self_id_i       (adapter_id_i),
    .voq_upd_valid_i (voq_upd_valid),
    .voq_upd_i       (voq_upd),
    .flush_valid_i   (voq_flush_valid),
    .flush_voq_i     (voq_flush_voq),
    .dep_valid_i     (dep_valid),
    .dep_i           (dep),
    .stamp_valid_o   (stamp_valid),
    .stamp_o         (stamp),
    .elig_valid_o    (elig_valid),
    .elig_o          (elig),
    .credit_idle_o   (credit_idle),
    .grant_valid_i   (grant_valid),
    .grant_msg_i     (grant_msg),
    .rpt_pend_valid_o(rpt_pend_valid),
    .rpt_pend_dest_o (rpt_pend_dest),
    .rpt_pend_urgent_o(rpt_pend_urgent),
    .rpt_rd_valid_i  (rpt_rd_valid),
    .rpt_rd_dest_i   (rpt_rd_dest),
    .rpt_msg_valid_o (rpt_msg_valid),
    .rpt_msg_last_o  (rpt_msg_last),
    .rpt_msg_o       (rpt_msg),
    .rsy_op_valid_i  (rsy_rc_valid),
    .rsy_op_ready_o  (rsy_rc_ready),
    .rsy_op_i        (rsy_rc_op),
    .rsy_res_valid_o (rsy_rc_res_valid),
    .rsy_res_o       (rsy_rc_res),
    .grant_stale_o   (ctrl_ev.grant_stale),
    .grant_over_cap_o(ctrl_ev.grant_over_cap)
  );

  // SPRAY SCHEDULER
  chb_spray u_spray (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg.spray),
    .self_id_i      (adapter_id_i),
    .voq_upd_valid_i(voq_upd_valid),
    .voq_upd_i      (voq_upd),
    .elig_valid_i   (elig_valid),
    .elig_i         (elig),
    .flush_valid_i  (voq_flush_valid),
    .flush_voq_i    (voq_flush_voq),
    .spray_mask_i   (spray_mask),
    .reach_i        (reach),
    .xoff_i         (link_xoff_i),
    .deq_valid_o    (deq_valid),
    .deq_voq_o      (deq_voq),
    .deq_rsp_valid_i(deq_rsp_valid),
    .deq_rsp_i      (deq_rsp),
    .dep_valid_o    (dep_valid),
    .dep_o          (dep),
    .stamp_valid_i  (stamp_valid),
    .stamp_i        (stamp),
    .tx_valid_o     (tx_data_valid),
    .tx_cell_o      (tx_data_cell),
    .tx_ready_i     (tx_data_ready),
    .tx_open_i      (tx_data_open),
    .ret_valid_i    (tx_ret_valid),
    .ret_ready_o    (tx_ret_ready),
    .ret_cell_i     (tx_ret_cell)
  );

  // LINK LAYER
  for (genvar l = 0; l < NumPlanes; l++) begin : g_link
    chb_link_tx #(
      .LinkId(l)
    ) u_link_tx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg.link),
      .self_id_i    (adapter_id_i),
      .init_done_i  (init_done),
      .data_valid_i (tx_data_valid[l]),
      .data_ready_o (tx_data_ready[l]),
      .data_cell_i  (tx_data_cell),
      .ctrl_valid_i (tx_ctrl_valid[l]),
      .ctrl_ready_o (tx_ctrl_ready[l]),
      .ctrl_cell_i  (tx_ctrl_cell[l]),
      .ctrl_owed_o  (tx_ctrl_owed[l]),
      .xoff_i       (link_xoff_i[l]),
      .plane_live_i (spray_mask[l]),
      .gap_timeout_i(cfg.rsq.gap_timeout),
      .data_open_o  (tx_data_open[l]),
      .ret_valid_o  (tx_ret_valid[l]),
      .ret_ready_i  (tx_ret_ready[l]),
      .ret_cell_o   (tx_ret_cell[l]),
      .tx_valid_o   (link_tx_valid_o[l]),
      .tx_start_o   (link_tx_start_o[l]),
      .tx_data_o    (link_tx_data_o[l]),
      .tx_ready_i   (link_tx_ready_i[l])
    );

    // Data cells are handed back rather than dropped, so no transmit drop remains.
    assign link_ev[l].tx_down_drop = 1'b0;

    chb_link_rx #(
      .LinkId(l)
    ) u_link_rx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .glb_i        (cfg.glb),
      .self_id_i    (adapter_id_i),
      .init_done_i  (init_done),
      .rx_valid_i   (link_rx_valid_i[l]),
      .rx_start_i   (link_rx_start_i[l]),
      .rx_data_i    (link_rx_data_i[l]),
      .data_valid_o (rx_data_valid[l]),
      .data_ready_i (rx_data_ready[l]),
      .data_cell_o  (rx_data_cell[l]),
      .data_beyond_o(rx_data_beyond[l]),
      .check_valid_o(rx_check_valid[l]),
      .check_o      (rx_check[l]),
      .verdict_valid_i(rx_verdict_valid[l]),
      .verdict_i    (rx_verdict),
      .ctrl_valid_o (rx_ctrl_valid[l]),
      .ctrl_ready_i (rx_ctrl_ready[l]),
      .ctrl_cell_o  (rx_ctrl_cell[l]),
      .reach_valid_o(reach_valid[l]),
      .reach_o      (reach_upd[l]),
      .keepalive_o  (rx_keepalive[l]),
      .error_o      (rx_error[l]),
      .framing_o    (link_ev[l].framing),
      .hdr_crc_o    (link_ev[l].hdr_crc),
      .pay_crc_o    (link_ev[l].pay_crc),
      .bad_type_o   (link_ev[l].bad_type),
      .not_self_o   (link_ev[l].not_self),
      .bad_src_o    (link_ev[l].bad_src),
      .bad_plane_o  (link_ev[l].bad_plane),
      .overrun_o    (link_ev[l].rx_overrun)
    );

    assign rx_data_src[l] = AdapterW'(rx_data_cell[l].hdr.src);
    assign rx_data_cls[l] = ClassW'(rx_data_cell[l].hdr.cls);
  end

  // CONTROL-CELL ENGINE
  chb_ctrl_engine u_ctrl_engine (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .glb_i           (cfg.glb),
    .cfg_i           (cfg.ctrl),
    .self_id_i       (adapter_id_i),
    .spray_mask_i    (spray_mask),
    .reach_i         (reach),
    .rx_valid_i      (rx_ctrl_valid),
    .rx_ready_o      (rx_ctrl_ready),
    .rx_cell_i       (rx_ctrl_cell),
    .tx_valid_o      (tx_ctrl_valid),
    .tx_ready_i      (tx_ctrl_ready),
    .tx_cell_o       (tx_ctrl_cell),
    .tx_owed_i       (tx_ctrl_owed),
    .grant_valid_o   (grant_valid),
    .grant_msg_o     (grant_msg),
    .rpt_pend_valid_i(rpt_pend_valid),
    .rpt_pend_dest_i (rpt_pend_dest),
    .rpt_pend_urgent_i(rpt_pend_urgent),
    .rpt_rd_valid_o  (rpt_rd_valid),
    .rpt_rd_dest_o   (rpt_rd_dest),
    .rpt_msg_valid_i (rpt_msg_valid),
    .rpt_msg_last_i  (rpt_msg_last),
    .rpt_msg_i       (rpt_msg),
    .report_valid_o  (report_valid),
    .report_msg_o    (report_msg),
    .report_room_i   (rsq_rpt_room),
    .gnt_pend_valid_i(gnt_pend_valid),
    .gnt_pend_src_i  (gnt_pend_src),
    .gnt_pend_urgent_i(gnt_pend_urgent),
    .gnt_rd_valid_o  (gnt_rd_valid),
    .gnt_rd_src_o    (gnt_rd_src),
    .gnt_msg_valid_i (gnt_msg_valid),
    .gnt_msg_last_i  (gnt_msg_last),
    .gnt_msg_i       (gnt_msg),
    .pair_synced_i   (pair_synced),
    .rsy_valid_o     (rsy_rx_valid),
    .rsy_msg_o       (rsy_rx_msg),
    .rsy_pend_valid_i(rsy_pend_valid),
    .rsy_pend_dest_i (rsy_pend_dest),
    .rsy_rd_valid_o  (rsy_rd_valid),
    .rsy_rd_dest_o   (rsy_rd_dest),
    .rsy_msg_valid_i (rsy_msg_valid),
    .rsy_msg_last_i  (rsy_msg_last),
    .rsy_msg_i       (rsy_msg),
    .msg_malformed_o (ctrl_ev.msg_malformed),
    .msg_ignored_o   (rsy_msg_ignored),
    .ctrl_overrun_o  (ctrl_ev.ctrl_overrun)
  );

  // PAIR RESYNC
  chb_ctrl_resync u_resync (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .glb_i         (cfg.glb),
    .quiet_i       (cfg.ctrl.resync_quiet),
    .silent_time_i (cfg.ctrl.silent_time),
    .self_id_i     (adapter_id_i),
    .heard_valid_i (heard_valid),
    .heard_src_i   (heard_src),
    .src_busy_i    (src_busy),
    .far_valid_i   (far_valid),
    .far_src_i     (far_src),
    .far_cls_i     (far_cls),
    .class_busy_o  (class_busy),
    .class_src_o   (class_src),
    .class_cls_o   (class_cls),
    .rx_valid_i    (rsy_rx_valid),
    .rx_msg_i      (rsy_rx_msg),
    .pend_valid_o  (rsy_pend_valid),
    .pend_dest_o   (rsy_pend_dest),
    .rd_valid_i    (rsy_rd_valid),
    .rd_dest_i     (rsy_rd_dest),
    .msg_valid_o   (rsy_msg_valid),
    .msg_last_o    (rsy_msg_last),
    .msg_o         (rsy_msg),
    .pair_synced_o (pair_synced),
    .rc_valid_o    (rsy_rc_valid),
    .rc_ready_i    (rsy_rc_ready),
    .rc_op_o       (rsy_rc_op),
    .rc_res_valid_i(rsy_rc_res_valid),
    .rc_res_i      (rsy_rc_res),
    .ec_valid_o    (rsy_ec_valid),
    .ec_ready_i    (rsy_ec_ready),
    .ec_op_o       (rsy_ec_op),
    .ec_res_valid_i(rsy_ec_res_valid),
    .ec_res_i      (rsy_ec_res),
    .rl_valid_o    (rsy_rl_valid),
    .rl_ready_i    (rsy_rl_ready),
    .rl_op_o       (rsy_rl_op),
    .rl_res_valid_i(rsy_rl_res_valid),
    .rl_done_next_i(rsy_rl_done_next),
    .fl_valid_o    (rsy_fl_valid),
    .fl_ready_i    (rsq_flush_ready),
    .fl_o          (rsy_fl),
    .served_o      (ctrl_ev.resync_served),
    .adopted_o     (ctrl_ev.resync_adopted),
    .ignored_o     (rsy_ignored),
    .silent_o      (ctrl_ev.silent_source),
    .far_o         (ctrl_ev.far_resync)
  );

  // RESYNC GATE
  chb_resync_gate u_resync_gate (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .adapter_count_i   (cfg.glb.adapter_count),
    .pair_synced_i     (pair_synced),
    .class_busy_i      (class_busy),
    .class_src_i       (class_src),
    .class_cls_i       (class_cls),
    .rsy_ignored_i     (rsy_ignored),
    .msg_ignored_i     (rsy_msg_ignored),
    .pairs_synced_o    (pairs_synced),
    .resync_ignored_o  (ctrl_ev.resync_ignored),
    .report_valid_i    (report_valid),
    .report_src_i      (AdapterW'(report_msg.sender)),
    .grant_valid_i     (grant_valid),
    .grant_src_i       (AdapterW'(grant_msg.sender)),
    .rsy_valid_i       (rsy_rx_valid),
    .rsy_src_i         (AdapterW'(rsy_rx_msg.sender)),
    .heard_valid_o     (heard_valid),
    .heard_src_o       (heard_src),
    .cell_valid_i      (rx_data_valid),
    .cell_src_i        (rx_data_src),
    .cell_cls_i        (rx_data_cls),
    .cell_ready_o      (rx_data_ready),
    .check_cell_valid_o(check_cell_valid),
    .check_cell_ready_i(check_cell_ready),
    .unsynced_o        (rsq_unsynced),
    .voq_init_done_i   (voq_init_done),
    .rsq_init_done_i   (rsq_init_done),
    .reasm_init_done_i (reasm_init_done),
    .init_done_o       (init_done),
    .rpt_kept_valid_i  (rpt_kept_valid),
    .rsq_rpt_ready_i   (rsq_rpt_ready),
    .rsq_rpt_valid_o   (rsq_rpt_valid)
  );

  // Resequencer events with the gate's drops
  assign rsq_ev = '{
    duplicate: rsq_core_ev.duplicate,
    late: rsq_core_ev.late,
    out_of_window: rsq_core_ev.out_of_window,
    ahead_drop: rsq_core_ev.ahead_drop,
    unsynced: rsq_unsynced,
    stash_full: rsq_core_ev.stash_full,
    gap_skip: rsq_core_ev.gap_skip
  };

  // Data cells whose credit count lies beyond the grants issued to their context are
  // dropped before they take buffer.
  chb_egress_check u_egress_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .issued_wr_i   (issued_wr),
    .issued_ctx_i  (issued_ctx),
    .issued_i      (issued),
    .issued_known_i(issued_known),
    .check_valid_i (rx_check_valid),
    .check_i       (rx_check),
    .verdict_valid_o(rx_verdict_valid),
    .verdict_o     (rx_verdict),
    .cell_valid_i  (check_cell_valid),
    .cell_beyond_i (rx_data_beyond),
    .cell_ready_o  (check_cell_ready),
    .cell_valid_o  (reasm_cell_valid),
    .cell_ready_i  (reasm_cell_ready),
    .drop_o        (ctrl_ev.grant_drop)
  );

  // EGRESS CREDIT SCHEDULER
  chb_egress_credit u_egress_credit (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .glb_i           (cfg.glb),
    .cfg_i           (cfg.ecs),
    .self_id_i       (adapter_id_i),
    .grant_cap_i     (cfg.ctrl.grant_cap),
    .pause_i         (host_tx_pause_i),
    .free_granules_i (free_granules),
    .open_valid_i    (open_valid),
    .open_i          (open_upd),
    .done_valid_i    (done_valid),
    .done_i          (done),
    .kept_valid_o    (rpt_kept_valid),
    .kept_o          (rpt_kept),
    .report_valid_i  (report_valid),
    .report_msg_i    (report_msg),
    .gnt_pend_valid_o(gnt_pend_valid),
    .gnt_pend_src_o  (gnt_pend_src),
    .gnt_pend_urgent_o(gnt_pend_urgent),
    .gnt_rd_valid_i  (gnt_rd_valid),
    .gnt_rd_src_i    (gnt_rd_src),
    .gnt_msg_valid_o (gnt_msg_valid),
    .gnt_msg_last_o  (gnt_msg_last),
    .gnt_msg_o       (gnt_msg),
    .rsy_op_valid_i  (rsy_ec_valid),
    .rsy_op_ready_o  (rsy_ec_ready),
    .rsy_op_i        (rsy_ec_op),
    .rsy_res_valid_o (rsy_ec_res_valid),
    .rsy_res_o       (rsy_ec_res),
    .rsy_rel_valid_i (rsy_rl_valid),
    .rsy_rel_ready_o (rsy_rl_ready),
    .rsy_rel_i       (rsy_rl_op),
    .rsy_rel_res_valid_o(rsy_rl_res_valid),
    .rsy_rel_done_next_o(rsy_rl_done_next),
    .src_busy_o      (src_busy),
    .issued_wr_o     (issued_wr),
    .issued_ctx_o    (issued_ctx),
    .issued_o        (issued),
    .issued_known_o  (issued_known),
    .far_valid_o     (far_valid),
    .far_src_o       (far_src),
    .far_cls_o       (far_cls),
    .report_stale_o  (ctrl_ev.report_stale),
    .report_bad_o    (ctrl_ev.report_bad),
    .release_bad_o   (ctrl_ev.release_bad),
    .focus_grant_o   (ctrl_ev.focus_grant)
  );

  // RESEQUENCER
  chb_reseq u_reseq (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg.rsq),
    .rx_live_i    (rx_live),
    .arr_valid_i  (arr_valid),
    .arr_ready_o  (arr_ready),
    .arr_i        (arr),
    .flush_valid_i(rsy_fl_valid),
    .flush_ready_o(rsq_flush_ready),
    .flush_i      (rsy_fl),
    .rpt_valid_i  (rsq_rpt_valid),
    .rpt_ready_o  (rsq_rpt_ready),
    .rpt_room_o   (rsq_rpt_room),
    .rpt_i        (rpt_kept),
    .out_valid_o  (rsq_valid),
    .out_ready_i  (rsq_ready),
    .out_o        (rsq_out),
    .done_valid_o (done_valid),
    .done_o       (done),
    .init_done_o  (rsq_init_done),
    .ev_o         (rsq_core_ev)
  );

  // REASSEMBLER
  chb_reasm u_reasm (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cell_valid_i     (reasm_cell_valid),
    .cell_ready_o     (reasm_cell_ready),
    .cell_i           (rx_data_cell),
    .arr_valid_o      (arr_valid),
    .arr_ready_i      (arr_ready),
    .arr_o            (arr),
    .rsq_valid_i      (rsq_valid),
    .rsq_ready_o      (rsq_ready),
    .rsq_i            (rsq_out),
    .open_valid_o     (open_valid),
    .open_o           (open_upd),
    .pkt_enq_valid_o  (pkt_enq_valid),
    .pkt_enq_queue_o  (pkt_enq_queue),
    .pkt_lanes_max_o  (pkt_lanes_max),
    .pkt_req_valid_i  (pkt_req_valid),
    .pkt_req_queue_i  (pkt_req_queue),
    .pkt_req_ready_o  (pkt_req_ready),
    .chunk_valid_o    (chunk_valid),
    .chunk_o          (chunk),
    .chunk_ready_i    (chunk_ready),
    // The writer admits cells against the total free count inside the unit. Credit takes the
    // worst-bank figure.
    /* verilator lint_off PINCONNECTEMPTY */
    .free_granules_o  (),
    /* verilator lint_on PINCONNECTEMPTY */
    .bank_free_o      (free_granules),
    .init_done_o      (reasm_init_done),
    .ev_o             (reasm_ev)
  );

  // EGRESS SCHEDULER
  chb_egress_sched u_egress_sched (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg.egr),
    .pause_i        (host_tx_pause_i),
    .pkt_enq_valid_i(pkt_enq_valid),
    .pkt_enq_queue_i(pkt_enq_queue),
    .pkt_req_valid_o(pkt_req_valid),
    .pkt_req_queue_o(pkt_req_queue),
    .pkt_req_ready_i(pkt_req_ready),
    .pkt_lanes_max_i(pkt_lanes_max),
    .chunk_valid_i  (chunk_valid),
    .chunk_i        (chunk),
    .chunk_ready_o  (chunk_ready),
    .host_valid_o   (host_tx_valid_o),
    .host_ready_i   (host_tx_ready_i),
    .host_data_o    (host_tx_data_o),
    .host_seg_o     (host_tx_seg_o)
  );

  // PLANE HEALTH
  chb_plane_health u_plane_health (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .glb_i         (cfg.glb),
    .cfg_i         (cfg.ph),
    .link_up_i     (link_up_i),
    .rx_error_i    (rx_error),
    .rx_keepalive_i(rx_keepalive),
    .reach_valid_i (reach_valid),
    .reach_i       (reach_upd),
    .spray_mask_o  (spray_mask),
    .reach_o       (reach),
    .rx_live_o     (rx_live),
    .flush_valid_o (ph_flush_valid),
    .flush_dest_o  (ph_flush_dest),
    .ev_o          (ph_ev)
  );

  // REGISTERS
  chb_regs u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .paddr_i        (paddr_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .pready_o       (pready_o),
    .prdata_o       (prdata_o),
    .pslverr_o      (pslverr_o),
    .irq_o          (irq_o),
    .cfg_o          (cfg),
    .sw_flush_valid_o(sw_flush_valid),
    .sw_flush_voq_o (sw_flush_voq),
    .mcg_req_valid_o(mcg_req_valid),
    .mcg_req_o      (mcg_req),
    .mcg_rsp_valid_i(mcg_rsp_valid),
    .mcg_rsp_rdata_i(mcg_rsp_rdata),
    .init_done_i    (init_done),
    .pairs_synced_i (pairs_synced),
    .spray_mask_i   (spray_mask),
    .rx_live_i      (rx_live),
    .link_up_i      (link_up_i),
    .seg_ev_i       (seg_ev),
    .voq_ev_i       (voq_ev),
    .link_ev_i      (link_ev),
    .ctrl_ev_i      (ctrl_ev),
    .rsq_ev_i       (rsq_ev),
    .reasm_ev_i     (reasm_ev),
    .ph_ev_i        (ph_ev)
  );

endmodule
