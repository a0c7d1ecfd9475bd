+incdir+rtl
+define+CHB_PROOF
rtl/chb_pkg.sv
rtl/chb_ram_1r1w.sv
rtl/chb_ctrl_pick.sv
rtl/chb_reseq_queue.sv
rtl/chb_ctrl_grant_sched.sv
rtl/chb_ecs_pkg.sv
rtl/chb_egress_release.sv
rtl/chb_egress_focus.sv
rtl/chb_egress_reserve.sv
rtl/chb_egress_sync.sv
rtl/chb_egress_apply.sv
rtl/chb_egress_credit.sv
rtl/chb_egress_check.sv
dv/unit/ecs_water/tb_ecs_water.sv
