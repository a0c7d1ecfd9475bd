+incdir+rtl
+define+CHB_PNR
+define+CHB_NO_PACKING
rtl/chb_pkg.sv
rtl/chb_seg_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ram_1p.sv
rtl/chb_ram_1r1w.sv
rtl/chb_seg_expand.sv
rtl/chb_seg_lookup.sv
rtl/chb_seg_pieces.sv
rtl/chb_seg_parse.sv
rtl/chb_seg_mcast.sv
rtl/chb_seg_request.sv
rtl/chb_seg_timers.sv
rtl/chb_seg_free.sv
rtl/chb_seg_alloc.sv
rtl/chb_seg_plan.sv
rtl/chb_seg_place.sv
rtl/chb_seg_pool.sv
rtl/chb_seg_ret.sv
rtl/chb_seg_queue.sv
rtl/chb_seg_cellbuf.sv
rtl/chb_seg_crc.sv
rtl/chb_segmenter.sv
dv/unit/segmenter/seg_tb_pkg.sv
dv/unit/segmenter/tb_segmenter.sv
dv/unit/segmenter_nopack/tb_segmenter_nopack.sv
