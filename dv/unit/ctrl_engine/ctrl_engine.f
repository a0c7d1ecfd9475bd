+incdir+rtl
rtl/chb_pkg.sv
rtl/chb_ram_1r1w.sv
rtl/chb_fifo.sv
rtl/chb_ctrl_pick.sv
rtl/chb_ctrl_tx.sv
rtl/chb_ctrl_intake.sv
rtl/chb_ctrl_rx.sv
rtl/chb_ctrl_engine.sv
dv/unit/ctrl_engine/tb_ctrl_engine.sv
