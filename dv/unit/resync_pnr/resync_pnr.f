+incdir+rtl
+define+CHB_PNR
rtl/chb_pkg.sv
rtl/chb_fifo.sv
rtl/chb_ctrl_pick.sv
rtl/chb_ctrl_resync_tx.sv
rtl/chb_ctrl_resync_job.sv
rtl/chb_ctrl_resync.sv
dv/unit/resync/tb_resync.sv
dv/unit/resync_pnr/tb_resync_pnr.sv
