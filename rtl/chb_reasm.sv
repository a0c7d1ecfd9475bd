// Reassembler: egress buffer, cell writer, packet rebuild, packet queues and packet reader.
module chb_reasm
  import chb_pkg::*;
  import chb_reasm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // LINK RECEIVE BUFFERS
  input logic [NumPlanes-1:0] cell_valid_i,
  output logic [NumPlanes-1:0] cell_ready_o,
  input rxcell_t [NumPlanes-1:0] cell_i,

  // RESEQUENCER
  output logic arr_valid_o,
  input logic arr_ready_i,
  output rsq_arrival_t arr_o,
  input logic rsq_valid_i,
  output logic rsq_ready_o,
  input rsq_out_t rsq_i,

  // EGRESS CREDIT SCHEDULER
  output logic open_valid_o,
  output open_upd_t open_o,

  // EGRESS SCHEDULER
  output logic [1:0] pkt_enq_valid_o,
  output logic [1:0][QueueW-1:0] pkt_enq_queue_o,
  output logic [NumQueues-1:0][PktLanesW-1:0] pkt_lanes_max_o,
  input logic [1:0] pkt_req_valid_i,
  input logic [1:0][QueueW-1:0] pkt_req_queue_i,
  output logic pkt_req_ready_o,
  output logic [1:0] chunk_valid_o,
  output chunk_t [1:0] chunk_o,
  input logic chunk_ready_i,

  output logic [GranuleW:0] free_granules_o,
  output logic [GranuleW:0] bank_free_o,
  output logic init_done_o,
  output reasm_ev_t ev_o
);
  `include "chb_assert.svh"

  // Every table starts from counters and reset flops, so the unit is ready one cycle after reset.
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign init_done_o = ready_q;

  // BUFFER
  logic [1:0] rd_valid;
  granule_t [1:0] rd_granule;
  logic [1:0][GranuleBits-1:0] rd_data;
  logic [NumBanks-1:0] busy;
  logic [NumBanks-1:0] free_valid;
  logic [NumBanks-1:0][IndexW-1:0] free_index;
  logic [NumBanks-1:0] wr_en;
  logic [NumBanks-1:0][GranuleBits-1:0] wr_data;
  logic [2:0] reserve;
  logic [1:0] reclaim_free_valid;
  granule_t [1:0] reclaim_free_granule;
  logic [1:0] reclaim_free_ready;
  logic [NumBanks-1:0][BankCountW-1:0] bank_count;

  chb_reasm_buffer u_buffer (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .rd_valid_i       (rd_valid),
    .rd_granule_i     (rd_granule),
    .rd_data_o        (rd_data),
    .busy_o           (busy),
    .free_valid_o     (free_valid),
    .free_index_o     (free_index),
    .wr_en_i          (wr_en),
    .wr_data_i        (wr_data),
    .reserve_i        (reserve),
    .reclaim_valid_i  (reclaim_free_valid),
    .reclaim_granule_i(reclaim_free_granule),
    .reclaim_ready_o  (reclaim_free_ready),
    .bank_count_o     (bank_count),
    .free_granules_o  (free_granules_o),
    .bank_free_o      (bank_free_o)
  );

  // CELL WRITER
  logic handle_valid;
  logic [HandleW-1:0] handle;
  logic handle_pop;
  logic desc_we;
  logic [HandleW-1:0] desc_wr_handle;
  cell_desc_t desc_wr;
  logic no_buffer;
  logic no_handle;

  chb_reasm_writer u_writer (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (ready_q),
    .cell_valid_i  (cell_valid_i),
    .cell_ready_o  (cell_ready_o),
    .cell_i        (cell_i),
    .busy_i        (busy),
    .free_valid_i  (free_valid),
    .free_index_i  (free_index),
    .bank_count_i  (bank_count),
    .wr_en_o       (wr_en),
    .wr_data_o     (wr_data),
    .credit_i      (free_granules_o),
    .reserve_o     (reserve),
    .handle_valid_i(handle_valid),
    .handle_i      (handle),
    .handle_pop_o  (handle_pop),
    .desc_we_o     (desc_we),
    .desc_handle_o (desc_wr_handle),
    .desc_o        (desc_wr),
    .arr_valid_o   (arr_valid_o),
    .arr_ready_i   (arr_ready_i),
    .arr_o         (arr_o),
    .no_buffer_o   (no_buffer),
    .no_handle_o   (no_handle)
  );

  // DESCRIPTORS AND HANDLES
  logic desc_rd_en;
  logic [HandleW-1:0] desc_rd_handle;
  cell_desc_t desc_rd;
  logic handle_free;
  logic [HandleW-1:0] handle_free_id;

  chb_reasm_desc_store u_desc_store (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .handle_valid_o(handle_valid),
    .handle_o      (handle),
    .handle_pop_i  (handle_pop),
    .wr_en_i       (desc_we),
    .wr_handle_i   (desc_wr_handle),
    .wr_desc_i     (desc_wr),
    .rd_en_i       (desc_rd_en),
    .rd_handle_i   (desc_rd_handle),
    .rd_desc_o     (desc_rd),
    .free_i        (handle_free),
    .free_handle_i (handle_free_id)
  );

  // INTAKE
  logic intake_valid;
  logic intake_ready;
  rsq_out_t intake;

  chb_reasm_intake u_intake (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enable_i   (ready_q),
    .in_valid_i (rsq_valid_i),
    .in_ready_o (rsq_ready_o),
    .in_i       (rsq_i),
    .out_valid_o(intake_valid),
    .out_ready_i(intake_ready),
    .out_o      (intake)
  );

  // REBUILD
  logic link_we;
  granule_t link_granule;
  piece_t link_piece;
  logic enq_room;
  logic [1:0] enq_push;
  pkt_desc_t [1:0] enq;
  logic [1:0] disc_can;
  logic [1:0] disc_push;
  result_t [1:0] disc;

  chb_reasm_rebuild u_rebuild (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .enable_i        (ready_q),
    .rsq_valid_i     (intake_valid),
    .rsq_ready_o     (intake_ready),
    .rsq_i           (intake),
    .desc_rd_en_o    (desc_rd_en),
    .desc_rd_handle_o(desc_rd_handle),
    .desc_i          (desc_rd),
    .handle_free_o   (handle_free),
    .handle_free_id_o(handle_free_id),
    .link_we_o       (link_we),
    .link_granule_o  (link_granule),
    .link_piece_o    (link_piece),
    .enq_room_i      (enq_room),
    .enq_push_o      (enq_push),
    .enq_o           (enq),
    .disc_can_i      (disc_can),
    .disc_push_o     (disc_push),
    .disc_o          (disc),
    .open_valid_o    (open_valid_o),
    .open_o          (open_o)
  );

  // PIECE LINKS
  // Two copies written together: one for the packet reader, one for discards.
  logic [1:0] link_rd_en;
  granule_t [1:0] link_rd_addr;
  piece_t [1:0] link_rdata;

  for (genvar c = 0; c < 2; c++) begin : g_link
    chb_ram_1r1w #(
      .Words(EgressGranules),
      .Width($bits(piece_t))
    ) u_link (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (link_rd_en[c]),
      .rd_addr_i(link_rd_addr[c]),
      .rd_data_o(link_rdata[c]),
      .wr_en_i  (link_we),
      .wr_addr_i(link_granule),
      .wr_data_i(link_piece)
    );
  end

  // PACKET QUEUES
  logic [1:0] deq_offer;
  logic [1:0][QueueW-1:0] deq_queue;
  logic [1:0] deq_take;
  logic [1:0] desc_valid;
  pkt_desc_t [1:0] desc;

  chb_reasm_queues u_queues (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enq_room_o     (enq_room),
    .enq_push_i     (enq_push),
    .enq_i          (enq),
    .pkt_enq_valid_o(pkt_enq_valid_o),
    .pkt_enq_queue_o(pkt_enq_queue_o),
    .pkt_lanes_max_o(pkt_lanes_max_o),
    .deq_offer_i    (deq_offer),
    .deq_queue_i    (deq_queue),
    .deq_take_o     (deq_take),
    .desc_valid_o   (desc_valid),
    .desc_o         (desc)
  );

  // PACKET READER
  logic piece_room;
  logic [1:0] piece_push;
  piece_op_t [1:0] piece;

  chb_reasm_fetch u_fetch (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .enable_i       (ready_q),
    .pkt_req_valid_i(pkt_req_valid_i),
    .pkt_req_queue_i(pkt_req_queue_i),
    .pkt_req_ready_o(pkt_req_ready_o),
    .deq_offer_o    (deq_offer),
    .deq_queue_o    (deq_queue),
    .deq_take_i     (deq_take),
    .desc_valid_i   (desc_valid),
    .desc_i         (desc),
    .link_rd_en_o   (link_rd_en[0]),
    .link_rd_addr_o (link_rd_addr[0]),
    .link_rdata_i   (link_rdata[0]),
    .piece_room_i   (piece_room),
    .piece_push_o   (piece_push),
    .piece_o        (piece)
  );

  chb_reasm_reader u_reader (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .piece_room_o (piece_room),
    .piece_push_i (piece_push),
    .piece_i      (piece),
    .rd_valid_o   (rd_valid),
    .rd_granule_o (rd_granule),
    .rd_data_i    (rd_data),
    .chunk_valid_o(chunk_valid_o),
    .chunk_o      (chunk_o),
    .chunk_ready_i(chunk_ready_i)
  );

  // DISCARDS
  logic reclaim_bad;
  logic reclaim_gap;
  logic reclaim_idle;

  chb_reasm_reclaim u_reclaim (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .can_o         (disc_can),
    .push_i        (disc_push),
    .job_i         (disc),
    .link_rd_en_o  (link_rd_en[1]),
    .link_rd_addr_o(link_rd_addr[1]),
    .link_rdata_i  (link_rdata[1]),
    .free_valid_o  (reclaim_free_valid),
    .free_granule_o(reclaim_free_granule),
    .free_ready_i  (reclaim_free_ready),
    .bad_o         (reclaim_bad),
    .gap_o         (reclaim_gap),
    .idle_o        (reclaim_idle)
  );

  // COUNTER EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ev_o <= '0;
    else begin
      ev_o.no_buffer <= no_buffer;
      ev_o.no_handle <= no_handle;
      ev_o.bad_discard <= reclaim_bad;
      ev_o.gap_discard <= reclaim_gap;
    end
  end

  `CHB_ASSERT(a_not_ready_in_reset,
              !ready_q |-> cell_ready_o == '0 && !rsq_ready_o && !pkt_req_ready_o)
  `CHB_ASSERT(a_free_when_reclaim_idle, reclaim_idle |-> reclaim_free_valid == '0)
  `CHB_ASSERT_KNOWN(a_enq_known, pkt_enq_valid_o)
  `CHB_ASSERT_KNOWN(a_arr_known, arr_valid_o)
  `CHB_ASSERT_KNOWN(a_free_known, free_granules_o)
  `CHB_ASSERT_KNOWN(a_bank_free_known, bank_free_o)

endmodule
