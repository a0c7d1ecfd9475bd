+incdir+rtl
+define+CHB_PROOF
rtl/chb_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ram_1p.sv
rtl/chb_ram_1r1w.sv
rtl/chb_ctrl_pick.sv
rtl/chb_voq_flush.sv
rtl/chb_voq_cells.sv
rtl/chb_voq_admit.sv
rtl/chb_voq_mgr.sv
rtl/chb_spray_arb.sv
rtl/chb_spray_thresh.sv
rtl/chb_spray.sv
rtl/chb_link_crc.sv
rtl/chb_link_tx.sv
rtl/chb_credit_pkg.sv
rtl/chb_credit_lane.sv
rtl/chb_credit_report.sv
rtl/chb_req_credit.sv
rtl/chb_reseq_pkg.sv
rtl/chb_reseq_queue.sv
rtl/chb_reseq_table.sv
rtl/chb_reseq_out.sv
rtl/chb_reseq_select.sv
rtl/chb_reseq_lane.sv
rtl/chb_reseq_classify.sv
rtl/chb_reseq.sv
formal/chb_formal_reseq.sv
formal/chb_formal_voq.sv
formal/chb_formal_spray_balance.sv
formal/chb_formal_spray_progress.sv
formal/chb_formal_credit.sv
dv/unit/props/tb_props.sv
