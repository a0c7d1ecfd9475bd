+incdir+rtl
+define+CHB_PNR
rtl/chb_pkg.sv
rtl/chb_seg_pkg.sv
rtl/chb_credit_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ram_1p.sv
rtl/chb_ram_1r1w.sv
rtl/chb_seg_expand.sv
rtl/chb_seg_lookup.sv
rtl/chb_seg_pieces.sv
rtl/chb_seg_parse.sv
rtl/chb_seg_mcast.sv
rtl/chb_seg_request.sv
rtl/chb_seg_timers.sv
rtl/chb_seg_free.sv
rtl/chb_seg_alloc.sv
rtl/chb_seg_plan.sv
rtl/chb_seg_place.sv
rtl/chb_seg_pool.sv
rtl/chb_seg_ret.sv
rtl/chb_seg_queue.sv
rtl/chb_seg_cellbuf.sv
rtl/chb_seg_crc.sv
rtl/chb_segmenter.sv
rtl/chb_voq_admit.sv
rtl/chb_voq_cells.sv
rtl/chb_voq_flush.sv
rtl/chb_voq_mgr.sv
rtl/chb_ctrl_pick.sv
rtl/chb_credit_lane.sv
rtl/chb_credit_report.sv
rtl/chb_req_credit.sv
rtl/chb_spray_arb.sv
rtl/chb_spray_thresh.sv
rtl/chb_spray.sv
rtl/chb_link_crc.sv
rtl/chb_link_tx.sv
dv/unit/latency/tb_latency.sv
