+incdir+rtl
+define+CHB_MACROS
rtl/chb_ram_1p.sv
rtl/chb_ram_1r1w.sv
syn/models/fakeram7_256x256.sv
syn/models/fakeram7_256x32.sv
syn/models/fakeram7_64x256.sv
syn/models/fakeregfile_128x64.sv
dv/unit/ram/tb_ram.sv
