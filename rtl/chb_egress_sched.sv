// Egress scheduler: packet requests to the reassembler and the host transmit bus.
module chb_egress_sched
  import chb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input egr_cfg_t cfg_i,
  input logic [NumPorts-1:0] pause_i,

  // REASSEMBLER
  input logic [1:0] pkt_enq_valid_i,
  input logic [1:0][QueueW-1:0] pkt_enq_queue_i,
  output logic [1:0] pkt_req_valid_o,
  output logic [1:0][QueueW-1:0] pkt_req_queue_o,
  input logic pkt_req_ready_i,
  input logic [NumQueues-1:0][PktLanesW-1:0] pkt_lanes_max_i,
  input logic [1:0] chunk_valid_i,
  input chunk_t [1:0] chunk_i,
  output logic chunk_ready_o,

  // HOST TRANSMIT
  output logic host_valid_o,
  input logic host_ready_i,
  output logic [HostBits-1:0] host_data_o,
  output host_tx_seg_t [HostSegs-1:0] host_seg_o
);

  localparam int unsigned LaneCountW = $clog2(HostLanes) + 1;

  logic [1:0] sop_valid;
  host_tx_meta_t [1:0] sop_meta;
  logic [LaneCountW-1:0] sent_lanes;

  chb_egress_arb u_arb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg_i),
    .pause_i        (pause_i),
    .pkt_enq_valid_i(pkt_enq_valid_i),
    .pkt_enq_queue_i(pkt_enq_queue_i),
    .pkt_req_valid_o(pkt_req_valid_o),
    .pkt_req_queue_o(pkt_req_queue_o),
    .pkt_req_ready_i(pkt_req_ready_i),
    .pkt_lanes_max_i(pkt_lanes_max_i),
    .sop_valid_i    (sop_valid),
    .sop_meta_i     (sop_meta),
    .sent_lanes_i   (sent_lanes)
  );

  chb_egress_out u_out (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .chunk_valid_i(chunk_valid_i),
    .chunk_i      (chunk_i),
    .chunk_ready_o(chunk_ready_o),
    .host_valid_o (host_valid_o),
    .host_ready_i (host_ready_i),
    .host_data_o  (host_data_o),
    .host_seg_o   (host_seg_o),
    .sop_valid_o  (sop_valid),
    .sop_meta_o   (sop_meta),
    .sent_lanes_o (sent_lanes)
  );

endmodule
