+incdir+rtl
+define+CHB_PNR
rtl/chb_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ram_1r1w.sv
rtl/chb_ctrl_pick.sv
rtl/chb_credit_pkg.sv
rtl/chb_credit_lane.sv
rtl/chb_credit_report.sv
rtl/chb_req_credit.sv
rtl/chb_spray_arb.sv
rtl/chb_spray_thresh.sv
rtl/chb_spray.sv
dv/unit/spray/tb_spray.sv
