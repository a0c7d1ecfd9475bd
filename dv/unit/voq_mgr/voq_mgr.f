+incdir+rtl
+define+CHB_PROOF
rtl/chb_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ram_1p.sv
rtl/chb_ram_1r1w.sv
rtl/chb_voq_flush.sv
rtl/chb_voq_cells.sv
rtl/chb_voq_admit.sv
rtl/chb_voq_mgr.sv
dv/unit/voq_mgr/tb_voq_mgr.sv
