rtl/chb_pkg.sv
rtl/chb_seg_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ram_1p.sv
rtl/chb_ram_1r1w.sv
rtl/chb_rst_sync.sv
rtl/chb_seg_crc.sv
rtl/chb_seg_expand.sv
rtl/chb_seg_lookup.sv
rtl/chb_seg_pieces.sv
rtl/chb_seg_parse.sv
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
rtl/chb_seg_mcast.sv
rtl/chb_segmenter.sv
rtl/chb_link_crc.sv
rtl/chb_link_tx.sv
rtl/chb_link_rx_slots.sv
rtl/chb_link_rx.sv
rtl/chb_plane_health.sv
rtl/chb_reseq_pkg.sv
rtl/chb_reseq_queue.sv
rtl/chb_reseq_table.sv
rtl/chb_reseq_out.sv
rtl/chb_reseq_select.sv
rtl/chb_reseq_lane.sv
rtl/chb_reseq_classify.sv
rtl/chb_reseq.sv
rtl/chb_reasm_pkg.sv
rtl/chb_reasm_fifo2.sv
rtl/chb_reasm_free_list.sv
rtl/chb_reasm_buffer.sv
rtl/chb_reasm_desc_store.sv
rtl/chb_reasm_writer.sv
rtl/chb_reasm_intake.sv
rtl/chb_reasm_rebuild.sv
rtl/chb_reasm_queues.sv
rtl/chb_reasm_fetch.sv
rtl/chb_reasm_reader.sv
rtl/chb_reasm_reclaim.sv
rtl/chb_reasm.sv
rtl/chb_egress_arb.sv
rtl/chb_egress_out.sv
rtl/chb_egress_sched.sv
rtl/chb_ctrl_pick.sv
rtl/chb_ctrl_grant_sched.sv
rtl/chb_ctrl_tx.sv
rtl/chb_ctrl_intake.sv
rtl/chb_ctrl_rx.sv
rtl/chb_credit_pkg.sv
rtl/chb_credit_lane.sv
rtl/chb_credit_report.sv
rtl/chb_req_credit.sv
rtl/chb_ecs_pkg.sv
rtl/chb_egress_release.sv
rtl/chb_egress_focus.sv
rtl/chb_egress_reserve.sv
rtl/chb_egress_sync.sv
rtl/chb_egress_apply.sv
rtl/chb_egress_credit.sv
rtl/chb_egress_check.sv
rtl/chb_ctrl_engine.sv
rtl/chb_ctrl_resync_tx.sv
rtl/chb_ctrl_resync_job.sv
rtl/chb_ctrl_resync.sv
rtl/chb_resync_gate.sv
rtl/chb_regs.sv
rtl/chb_voq_flush.sv
rtl/chb_voq_cells.sv
rtl/chb_voq_admit.sv
rtl/chb_voq_mgr.sv
rtl/chb_spray_arb.sv
rtl/chb_spray_thresh.sv
rtl/chb_spray.sv
rtl/chb_fabric_adapter.sv
