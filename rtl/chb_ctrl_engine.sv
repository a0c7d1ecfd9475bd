// Control-cell engine: credit messages packed per destination and checked on receipt.
module chb_ctrl_engine
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input glb_cfg_t glb_i,
  input ctrl_cfg_t cfg_i,
  input logic [AdapterIdW-1:0] self_id_i,
  input logic [NumPlanes-1:0] spray_mask_i,
  input logic [NumAdapters-1:0][NumPlanes-1:0] reach_i,

  // LINKS
  input logic [NumPlanes-1:0] rx_valid_i,
  output logic [NumPlanes-1:0] rx_ready_o,
  input rxcell_t [NumPlanes-1:0] rx_cell_i,
  output logic [NumPlanes-1:0] tx_valid_o,
  input logic [NumPlanes-1:0] tx_ready_i,
  output ctrl_cell_t [NumPlanes-1:0] tx_cell_o,
  input logic [NumPlanes-1:0] tx_owed_i,

  // REQUEST AND CREDIT UNIT
  output logic grant_valid_o,
  output ctrl_msg_t grant_msg_o,
  input logic rpt_pend_valid_i,
  input logic [AdapterW-1:0] rpt_pend_dest_i,
  input logic rpt_pend_urgent_i,
  output logic rpt_rd_valid_o,
  output logic [AdapterW-1:0] rpt_rd_dest_o,
  input logic rpt_msg_valid_i,
  input logic rpt_msg_last_i,
  input ctrl_msg_t rpt_msg_i,

  // EGRESS CREDIT SCHEDULER
  output logic report_valid_o,
  output ctrl_msg_t report_msg_o,
  input logic report_room_i,
  input logic gnt_pend_valid_i,
  input logic [AdapterW-1:0] gnt_pend_src_i,
  input logic gnt_pend_urgent_i,
  output logic gnt_rd_valid_o,
  output logic [AdapterW-1:0] gnt_rd_src_o,
  input logic gnt_msg_valid_i,
  input logic gnt_msg_last_i,
  input ctrl_msg_t gnt_msg_i,

  // PAIR RESYNC
  input logic [NumAdapters-1:0] pair_synced_i,
  output logic rsy_valid_o,
  output ctrl_msg_t rsy_msg_o,
  input logic rsy_pend_valid_i,
  input logic [AdapterW-1:0] rsy_pend_dest_i,
  output logic rsy_rd_valid_o,
  output logic [AdapterW-1:0] rsy_rd_dest_o,
  input logic rsy_msg_valid_i,
  input logic rsy_msg_last_i,
  input ctrl_msg_t rsy_msg_i,

  // EVENTS
  output logic [3:0] msg_malformed_o,
  output logic msg_ignored_o,
  output logic ctrl_overrun_o
);
  `include "chb_assert.svh"

  chb_ctrl_tx u_tx (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .hold_i           (cfg_i.hold),
    .spacing_i        (cfg_i.spacing),
    .self_id_i        (self_id_i),
    .spray_mask_i     (spray_mask_i),
    .reach_i          (reach_i),
    .tx_valid_o       (tx_valid_o),
    .tx_ready_i       (tx_ready_i),
    .tx_cell_o        (tx_cell_o),
    .tx_owed_i        (tx_owed_i),
    .rpt_pend_valid_i (rpt_pend_valid_i),
    .rpt_pend_dest_i  (rpt_pend_dest_i),
    .rpt_pend_urgent_i(rpt_pend_urgent_i),
    .rpt_rd_valid_o   (rpt_rd_valid_o),
    .rpt_rd_dest_o    (rpt_rd_dest_o),
    .rpt_msg_valid_i  (rpt_msg_valid_i),
    .rpt_msg_last_i   (rpt_msg_last_i),
    .rpt_msg_i        (rpt_msg_i),
    .gnt_pend_valid_i (gnt_pend_valid_i),
    .gnt_pend_src_i   (gnt_pend_src_i),
    .gnt_pend_urgent_i(gnt_pend_urgent_i),
    .gnt_rd_valid_o   (gnt_rd_valid_o),
    .gnt_rd_src_o     (gnt_rd_src_o),
    .gnt_msg_valid_i  (gnt_msg_valid_i),
    .gnt_msg_last_i   (gnt_msg_last_i),
    .gnt_msg_i        (gnt_msg_i),
    .pair_synced_i    (pair_synced_i),
    .rsy_pend_valid_i (rsy_pend_valid_i),
    .rsy_pend_dest_i  (rsy_pend_dest_i),
    .rsy_rd_valid_o   (rsy_rd_valid_o),
    .rsy_rd_dest_o    (rsy_rd_dest_o),
    .rsy_msg_valid_i  (rsy_msg_valid_i),
    .rsy_msg_last_i   (rsy_msg_last_i),
    .rsy_msg_i        (rsy_msg_i)
  );

  // CONTROL RECEIVE QUEUE
  logic queue_valid;
  logic queue_pop;
  ctrl_rx_entry_t queue_head;

  chb_ctrl_intake u_intake (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rx_valid_i  (rx_valid_i),
    .rx_ready_o  (rx_ready_o),
    .rx_cell_i   (rx_cell_i),
    .head_valid_o(queue_valid),
    .pop_i       (queue_pop),
    .head_o      (queue_head),
    .overrun_o   (ctrl_overrun_o)
  );

  chb_ctrl_rx u_rx (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cell_valid_i  (queue_valid),
    .cell_pop_o    (queue_pop),
    .cell_i        (queue_head),
    .grant_valid_o (grant_valid_o),
    .grant_msg_o   (grant_msg_o),
    .report_valid_o(report_valid_o),
    .report_msg_o  (report_msg_o),
    .report_room_i (report_room_i),
    .pair_synced_i (pair_synced_i),
    .rsy_valid_o   (rsy_valid_o),
    .rsy_msg_o     (rsy_msg_o),
    .malformed_o   (msg_malformed_o),
    .ignored_o     (msg_ignored_o)
  );

  // Outgoing messages are built by the credit units and must carry this adapter as sender.
  `CHB_ASSERT(a_report_sender,
              rpt_msg_valid_i && rpt_msg_i.mtype != MsgNone |-> rpt_msg_i.sender == self_id_i)
  `CHB_ASSERT(a_grant_sender,
              gnt_msg_valid_i && gnt_msg_i.mtype != MsgNone |-> gnt_msg_i.sender == self_id_i)
  `CHB_ASSERT(a_resync_sender,
              rsy_msg_valid_i && rsy_msg_i.mtype != MsgNone |-> rsy_msg_i.sender == self_id_i)

  logic unused_bits;
  assign unused_bits = ^{
    glb_i,
    cfg_i.refresh,
    cfg_i.report_gap,
    cfg_i.grant_cap,
    cfg_i.resync_quiet,
    cfg_i.silent_time,
    self_id_i
  };

endmodule
