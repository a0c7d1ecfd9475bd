+incdir+rtl
+define+CHB_PNR
rtl/chb_pkg.sv
rtl/chb_reasm_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ram_1p.sv
rtl/chb_ram_1r1w.sv
rtl/chb_reasm_fifo2.sv
rtl/chb_reasm_free_list.sv
rtl/chb_reasm_buffer.sv
rtl/chb_reasm_desc_store.sv
rtl/chb_reasm_writer.sv
rtl/chb_reasm_intake.sv
rtl/chb_reasm_rebuild.sv
rtl/chb_reasm_queues.sv
rtl/chb_reasm_fetch.sv
rtl/chb_reasm_reader.sv
rtl/chb_reasm_reclaim.sv
rtl/chb_reasm.sv
dv/unit/reasm/tb_reasm_pkg.sv
dv/unit/reasm/tb_reasm.sv
