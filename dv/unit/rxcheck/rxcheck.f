+incdir+rtl
+define+CHB_PNR
rtl/chb_pkg.sv
rtl/chb_ram_1r1w.sv
rtl/chb_ctrl_pick.sv
rtl/chb_link_crc.sv
rtl/chb_link_rx_slots.sv
rtl/chb_link_rx.sv
rtl/chb_egress_check.sv
dv/unit/rxcheck/tb_rxcheck.sv
