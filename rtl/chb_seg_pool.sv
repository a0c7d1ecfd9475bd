// Segmenter pool of open cells: allocation, planning and placement in their own cycles.
module chb_seg_pool
  import chb_pkg::*;
  import chb_seg_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input seg_cfg_t cfg_i,

  // GROUPS
  input logic grp_valid_i,
  input seg_group_t grp_i,
  output logic grp_pop_o,

  // ADMISSION AND REQUEST TRACKING
  input logic [1:0] adm_rsp_valid_i,
  input logic [1:0] adm_rsp_ok_i,
  input logic [TableSize-1:0] tbl_valid_i,
  input logic [TableSize-1:0][VoqW-1:0] tbl_voq_i,
  input logic [TableSize-1:0] tbl_flushed_i,
  input logic [NumEntries-1:0] pin_i,
  output logic [2:0] rel_valid_o,
  output logic [2:0][TableW-1:0] rel_tbl_o,
  output logic [NumEntries-1:0] pool_valid_o,
  output logic [NumEntries-1:0][VoqW-1:0] pool_voq_o,
  output logic [NumEntries-1:0][7:0] pool_fill_o,
  output logic [NumEntries-1:0] pool_moved_o,

  // FLUSH AND CREDIT
  input logic flush_valid_i,
  input logic [VoqW-1:0] flush_voq_i,
  input logic [NumEntries-1:0] flush_hit_i,
  input logic [NumVoqs-1:0] credit_idle_i,

  // CELL BUFFER
  input logic done_valid_i,
  input logic [BufW-1:0] done_buf_i,
  output logic [HostBits-1:0] data_o,
  output seg_wr_t [2:0] rot_o,
  output seg_wr_t [2:0] wr_o,
  output seg_patch_t [2:0] patch_o,
  output logic [CloseSlots-1:0] close_valid_o,
  output seg_close_t [CloseSlots-1:0] close_o,

  // UNUSED ADMITTED CELLS
  input logic ret_room_i,
  output logic [1:0] ret_valid_o,
  output adm_ret_t [1:0] ret_o,

  // EVENTS
  output logic [1:0] ev_adm_drop_o,
  output logic [1:0] ev_len_o,
  output logic [1:0] ev_missing_o,
  output logic [1:0] ev_host_err_o,
  output logic [2:0] ev_flush_cut_o
);
  `include "chb_assert.svh"

  localparam int unsigned CloseW = $clog2(CloseDepth + 1);

  // CLOSE CREDIT
  // Placement takes up to two closes of the credit left, and allocation what remains
  // beyond those two, so both work from the count at the start of the cycle.
  logic [CloseW-1:0] cq_used_q;
  logic [1:0] alloc_room, place_room;
  logic [1:0] alloc_nclose, place_nclose;

  always_comb begin
    int unsigned room;
    room = CloseDepth - 32'(cq_used_q);
    place_room = (room >= 2) ? 2'd2 : 2'(room);
    alloc_room = (room >= 4) ? 2'd2 : (room == 3) ? 2'd1 : 2'd0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cq_used_q <= '0;
    end else begin
      cq_used_q <= cq_used_q + CloseW'(alloc_nclose) + CloseW'(place_nclose) -
                   CloseW'(done_valid_i);
    end
  end

  // ALLOCATION
  logic [NumEntries-1:0] ent_valid;
  logic [NumEntries-1:0][VoqW-1:0] ent_voq;
  logic [NumEntries-1:0] ent_moved;
  logic [NumEntries-1:0][7:0] ent_fill;
  logic [NumEntries-1:0][BufW-1:0] ent_buf;
  cell_acc_t [NumEntries-1:0] ent_acc;
  logic [NumEntries-1:0] clear;
  logic [NumEntries-1:0] released;
  logic [NumEntries-1:0] expired;
  logic [NumEntries-1:0] touched;
  logic [NumEntries-1:0] fresh;
  logic open_valid;
  logic [EntryW-1:0] open_entry;
  logic alloc_valid;
  logic alloc_room_out;
  seg_alloc_t alloc_out;

  chb_seg_alloc u_alloc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .grp_valid_i    (grp_valid_i),
    .grp_i          (grp_i),
    .grp_pop_o      (grp_pop_o),
    .adm_rsp_valid_i(adm_rsp_valid_i),
    .adm_rsp_ok_i   (adm_rsp_ok_i),
    .tbl_valid_i    (tbl_valid_i),
    .tbl_voq_i      (tbl_voq_i),
    .pin_i          (pin_i),
    .open_valid_i   (open_valid),
    .open_entry_i   (open_entry),
    .flush_hit_i    (flush_hit_i),
    .expired_i      (expired),
    .release_i      (released),
    .ent_fill_i     (ent_fill),
    .ent_buf_i      (ent_buf),
    .ent_acc_i      (ent_acc),
    .close_room_i   (alloc_room),
    .clear_o        (clear),
    .nclose_o       (alloc_nclose),
    .close_valid_o  (close_valid_o[1:0]),
    .close_o        (close_o[1:0]),
    .out_room_i     (alloc_room_out),
    .out_valid_o    (alloc_valid),
    .out_o          (alloc_out),
    .ent_valid_o    (ent_valid),
    .ent_voq_o      (ent_voq),
    .ent_moved_o    (ent_moved)
  );

  // PLANNING
  logic place_valid;
  logic place_pop;
  seg_planned_t place_in;
  logic [2:0] place_cut;

  chb_seg_plan u_plan (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (alloc_valid),
    .in_i         (alloc_out),
    .in_ready_o   (alloc_room_out),
    .ent_valid_i  (ent_valid),
    .ent_voq_i    (ent_voq),
    .clear_i      (clear),
    .flush_valid_i(flush_valid_i),
    .flush_voq_i  (flush_voq_i),
    .flush_hit_i  (flush_hit_i),
    .out_valid_o  (place_valid),
    .out_o        (place_in),
    .out_cut_o    (place_cut),
    .out_pop_i    (place_pop)
  );

  // PLACEMENT
  chb_seg_place u_place (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .in_valid_i    (place_valid),
    .in_i          (place_in),
    .in_cut_i      (place_cut),
    .in_pop_o      (place_pop),
    .ent_valid_i   (ent_valid),
    .ent_voq_i     (ent_voq),
    .clear_i       (clear),
    .tbl_flushed_i (tbl_flushed_i),
    .rel_valid_o   (rel_valid_o),
    .rel_tbl_o     (rel_tbl_o),
    .release_o     (released),
    .flush_valid_i (flush_valid_i),
    .flush_voq_i   (flush_voq_i),
    .ent_fill_o    (ent_fill),
    .ent_buf_o     (ent_buf),
    .ent_acc_o     (ent_acc),
    .open_valid_o  (open_valid),
    .open_entry_o  (open_entry),
    .touched_o     (touched),
    .fresh_o       (fresh),
    .close_room_i  (place_room),
    .nclose_o      (place_nclose),
    .done_valid_i  (done_valid_i),
    .done_buf_i    (done_buf_i),
    .data_o        (data_o),
    .rot_o         (rot_o),
    .wr_o          (wr_o),
    .patch_o       (patch_o),
    .close_valid_o (close_valid_o[3:2]),
    .close_o       (close_o[3:2]),
    .ret_room_i    (ret_room_i),
    .ret_valid_o   (ret_valid_o),
    .ret_o         (ret_o),
    .ev_adm_drop_o (ev_adm_drop_o),
    .ev_len_o      (ev_len_o),
    .ev_missing_o  (ev_missing_o),
    .ev_host_err_o (ev_host_err_o),
    .ev_flush_cut_o(ev_flush_cut_o)
  );

  // TIMERS
  logic [NumEntries-1:0] open_cells;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) open_cells[i] = (ent_fill[i] != '0);
  end

  chb_seg_timers u_timers (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cfg_i        (cfg_i),
    .open_i       (open_cells),
    .touch_i      (touched),
    .fresh_i      (fresh),
    .voq_i        (ent_voq),
    .credit_idle_i(credit_idle_i),
    .expired_o    (expired)
  );

  assign pool_valid_o = ent_valid;
  assign pool_voq_o   = ent_voq;
  assign pool_fill_o  = ent_fill;
  assign pool_moved_o = ent_moved;

  `CHB_ASSERT(a_close_credit, 32'(cq_used_q) <= CloseDepth)
  // Buffers in use are the open cells plus the closes not yet read out, so a buffer is
  // always free when close credit is.
  `CHB_ASSERT(a_buffers_counted, NumBufs - 32'(u_place.free_cnt) <= $countones(open_cells)
              + 32'(cq_used_q))

endmodule
