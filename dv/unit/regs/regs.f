+incdir+rtl
+define+CHB_PNR
rtl/chb_pkg.sv
rtl/chb_regs.sv
dv/unit/regs/tb_regs.sv
