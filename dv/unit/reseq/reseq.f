+incdir+rtl
+define+CHB_PROOF
rtl/chb_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ram_1r1w.sv
rtl/chb_reseq_pkg.sv
rtl/chb_reseq_queue.sv
rtl/chb_reseq_table.sv
rtl/chb_reseq_out.sv
rtl/chb_reseq_select.sv
rtl/chb_reseq_lane.sv
rtl/chb_reseq_classify.sv
rtl/chb_reseq.sv
dv/unit/reseq/tb_reseq_pkg.sv
dv/unit/reseq/tb_reseq.sv
