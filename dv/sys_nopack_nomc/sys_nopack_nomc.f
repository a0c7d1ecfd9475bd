+incdir+dv/sys
-f rtl/chb_nopack_nomc.f
dv/sys/sys_pkg.sv
dv/sys/sys_host_src.sv
dv/sys/sys_host_sink.sv
dv/sys/sys_plane.sv
dv/sys/sys_apb_master.sv
dv/sys/tb_sys.sv
dv/sys/sys_wall_clock.c
dv/sys_nopack_nomc/tb_sys_nopack_nomc.sv
