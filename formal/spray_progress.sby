[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 40
cover: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHB_PROOF -I rtl --blackboxed-module chb_spray_thresh rtl/chb_pkg.sv rtl/chb_ram_1r1w.sv rtl/chb_spray_arb.sv rtl/chb_spray_thresh.sv rtl/chb_spray.sv formal/chb_formal_spray_progress.sv --top chb_formal_spray_progress -G Bound=67
prep -top chb_formal_spray_progress
cutpoint -blackbox

[files]
rtl/chb_assert.svh ../rtl/chb_assert.svh
rtl/chb_pkg.sv ../rtl/chb_pkg.sv
rtl/chb_ram_1r1w.sv ../rtl/chb_ram_1r1w.sv
rtl/chb_spray_arb.sv ../rtl/chb_spray_arb.sv
rtl/chb_spray_thresh.sv ../rtl/chb_spray_thresh.sv
rtl/chb_spray.sv ../rtl/chb_spray.sv
formal/chb_formal_spray_progress.sv chb_formal_spray_progress.sv
