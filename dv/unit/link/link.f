+incdir+rtl
+define+CHB_PNR
rtl/chb_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ram_1r1w.sv
rtl/chb_link_crc.sv
rtl/chb_link_tx.sv
rtl/chb_link_rx_slots.sv
rtl/chb_link_rx.sv
rtl/chb_plane_health.sv
dv/unit/link/tb_link.sv
