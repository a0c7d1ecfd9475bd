+incdir+rtl
+define+CHB_PNR
rtl/chb_pkg.sv
rtl/chb_ram_1r1w.sv
rtl/chb_spray_arb.sv
rtl/chb_spray_thresh.sv
rtl/chb_spray.sv
rtl/chb_link_crc.sv
rtl/chb_link_tx.sv
dv/unit/spill/tb_spill.sv
