+incdir+rtl
+define+CHB_PROOF
rtl/chb_pkg.sv
rtl/chb_ram_1r1w.sv
rtl/chb_plane_health.sv
dv/unit/plane_health/tb_plane_health.sv
