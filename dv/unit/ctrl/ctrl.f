+incdir+rtl
+define+CHB_PROOF
rtl/chb_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ram_1r1w.sv
rtl/chb_ctrl_pick.sv
rtl/chb_credit_pkg.sv
rtl/chb_credit_lane.sv
rtl/chb_credit_report.sv
rtl/chb_req_credit.sv
rtl/chb_ctrl_grant_sched.sv
rtl/chb_ecs_pkg.sv
rtl/chb_egress_release.sv
rtl/chb_reseq_queue.sv
rtl/chb_egress_focus.sv
rtl/chb_egress_reserve.sv
rtl/chb_egress_sync.sv
rtl/chb_egress_apply.sv
rtl/chb_egress_credit.sv
rtl/chb_ctrl_tx.sv
rtl/chb_ctrl_intake.sv
rtl/chb_ctrl_rx.sv
rtl/chb_ctrl_engine.sv
dv/unit/ctrl/tb_ctrl.sv
