[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 30
cover: vcd off

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHB_PROOF -I rtl --blackboxed-module chb_spray_thresh rtl/chb_pkg.sv rtl/chb_ram_1r1w.sv rtl/chb_spray_arb.sv rtl/chb_spray_thresh.sv rtl/chb_spray.sv formal/chb_formal_spray_balance.sv --top chb_formal_spray_balance
prep -top chb_formal_spray_balance
cutpoint -blackbox

[files]
rtl/chb_assert.svh ../rtl/chb_assert.svh
rtl/chb_pkg.sv ../rtl/chb_pkg.sv
rtl/chb_ram_1r1w.sv ../rtl/chb_ram_1r1w.sv
rtl/chb_spray_arb.sv ../rtl/chb_spray_arb.sv
rtl/chb_spray_thresh.sv ../rtl/chb_spray_thresh.sv
rtl/chb_spray.sv ../rtl/chb_spray.sv
formal/chb_formal_spray_balance.sv chb_formal_spray_balance.sv
