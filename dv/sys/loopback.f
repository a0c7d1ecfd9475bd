+incdir+rtl
+define+CHB_PNR
+define+SYS_LOOPBACK
rtl/chb_pkg.sv
dv/sys/sys_pkg.sv
dv/sys/sys_loopback_adapter.sv
dv/sys/sys_host_src.sv
dv/sys/sys_host_sink.sv
dv/sys/sys_plane.sv
dv/sys/sys_apb_master.sv
dv/sys/tb_sys.sv
