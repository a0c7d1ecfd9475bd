[tasks]
tied_off
cover
bmc
prove
bound_cover

[options]
tied_off: mode prove
tied_off: depth 12
cover: mode cover
cover: depth 20
cover: vcd off
bmc: mode bmc
bmc: depth 82
bmc: vcd off
prove: mode prove
bound_cover: mode cover
bound_cover: depth 84
bound_cover: vcd off

[engines]
tied_off: smtbmc yices
cover: smtbmc yices
bmc: smtbmc yices
prove: abc pdr
bound_cover: smtbmc yices

[script]
tied_off: read_slang -D FORMAL -D CHB_PROOF -I rtl --blackboxed-module chb_spray_thresh rtl/chb_pkg.sv rtl/chb_ram_1r1w.sv rtl/chb_spray_arb.sv rtl/chb_spray_thresh.sv rtl/chb_spray.sv rtl/chb_link_crc.sv rtl/chb_link_tx.sv formal/chb_formal_spray_progress.sv --top chb_formal_spray_progress -G Bound=67 -G HandBack=0
cover: read_slang -D FORMAL -D CHB_PROOF -I rtl --blackboxed-module chb_spray_thresh rtl/chb_pkg.sv rtl/chb_ram_1r1w.sv rtl/chb_spray_arb.sv rtl/chb_spray_thresh.sv rtl/chb_spray.sv rtl/chb_link_crc.sv rtl/chb_link_tx.sv formal/chb_formal_spray_progress.sv --top chb_formal_spray_progress -G Bound=74
bmc: read_slang -D FORMAL -D CHB_PROOF -I rtl --blackboxed-module chb_spray_thresh rtl/chb_pkg.sv rtl/chb_ram_1r1w.sv rtl/chb_spray_arb.sv rtl/chb_spray_thresh.sv rtl/chb_spray.sv rtl/chb_link_crc.sv rtl/chb_link_tx.sv formal/chb_formal_spray_progress.sv --top chb_formal_spray_progress -G Bound=74
prove: read_slang -D FORMAL -D CHB_PROOF -I rtl --blackboxed-module chb_spray_thresh rtl/chb_pkg.sv rtl/chb_ram_1r1w.sv rtl/chb_spray_arb.sv rtl/chb_spray_thresh.sv rtl/chb_spray.sv rtl/chb_link_crc.sv rtl/chb_link_tx.sv formal/chb_formal_spray_progress.sv --top chb_formal_spray_progress -G Bound=74
bound_cover: read_slang -D FORMAL -D CHB_PROOF -I rtl --blackboxed-module chb_spray_thresh rtl/chb_pkg.sv rtl/chb_ram_1r1w.sv rtl/chb_spray_arb.sv rtl/chb_spray_thresh.sv rtl/chb_spray.sv rtl/chb_link_crc.sv rtl/chb_link_tx.sv formal/chb_formal_spray_progress.sv --top chb_formal_spray_progress -G Bound=74 -G CoverWait=73
prep -top chb_formal_spray_progress
cutpoint -blackbox
flatten
# The links' payload registers only carry data, so they are cut free and every
# multi-bit cell is split, which leaves just the header bits the rules read.
cutpoint w:*u_link_tx.rest_q w:*u_link_tx.trailer_q w:*u_link_tx.crc_q
splitnets
splitcells
techmap -map +/techmap.v t:$*dff*
opt_clean
splitcells
opt_clean

[files]
rtl/chb_assert.svh ../rtl/chb_assert.svh
rtl/chb_pkg.sv ../rtl/chb_pkg.sv
rtl/chb_ram_1r1w.sv ../rtl/chb_ram_1r1w.sv
rtl/chb_spray_arb.sv ../rtl/chb_spray_arb.sv
rtl/chb_spray_thresh.sv ../rtl/chb_spray_thresh.sv
rtl/chb_spray.sv ../rtl/chb_spray.sv
rtl/chb_link_crc.sv ../rtl/chb_link_crc.sv
rtl/chb_link_tx.sv ../rtl/chb_link_tx.sv
formal/chb_formal_spray_progress.sv chb_formal_spray_progress.sv
