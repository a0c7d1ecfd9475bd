+incdir+dv/sys
-f rtl/chb_nopack.f
dv/sys/sys_pkg.sv
dv/sys/sys_host_src.sv
dv/sys/sys_host_sink.sv
dv/sys/sys_plane.sv
dv/sys/sys_apb_master.sv
dv/sys/tb_sys.sv
dv/sys/sys_wall_clock.c
dv/sys_nopack/tb_sys_nopack.sv
