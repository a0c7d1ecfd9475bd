+incdir+rtl
+define+CHB_PNR
rtl/chb_pkg.sv
rtl/chb_ram_1r1w.sv
rtl/chb_egress_arb.sv
rtl/chb_egress_out.sv
rtl/chb_egress_sched.sv
dv/unit/egress_sched/tb_egress_sched.sv
