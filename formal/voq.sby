[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 21
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHB_PROOF -I rtl --blackboxed-module chb_ram_1p rtl/chb_pkg.sv rtl/chb_fifo.sv rtl/chb_ram_1p.sv rtl/chb_ram_1r1w.sv rtl/chb_voq_flush.sv rtl/chb_voq_cells.sv rtl/chb_voq_admit.sv rtl/chb_voq_mgr.sv formal/chb_formal_voq.sv --top chb_formal_voq
prep -top chb_formal_voq
cutpoint -blackbox

[files]
rtl/chb_assert.svh ../rtl/chb_assert.svh
rtl/chb_pkg.sv ../rtl/chb_pkg.sv
rtl/chb_fifo.sv ../rtl/chb_fifo.sv
rtl/chb_ram_1p.sv ../rtl/chb_ram_1p.sv
rtl/chb_ram_1r1w.sv ../rtl/chb_ram_1r1w.sv
rtl/chb_voq_flush.sv ../rtl/chb_voq_flush.sv
rtl/chb_voq_cells.sv ../rtl/chb_voq_cells.sv
rtl/chb_voq_admit.sv ../rtl/chb_voq_admit.sv
rtl/chb_voq_mgr.sv ../rtl/chb_voq_mgr.sv
formal/chb_formal_voq.sv chb_formal_voq.sv
