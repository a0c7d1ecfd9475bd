[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHB_PROOF -I rtl rtl/chb_pkg.sv rtl/chb_fifo.sv rtl/chb_ram_1r1w.sv rtl/chb_reseq.sv formal/chb_formal_reseq.sv --top chb_formal_reseq
prep -top chb_formal_reseq

[files]
rtl/chb_assert.svh ../rtl/chb_assert.svh
rtl/chb_pkg.sv ../rtl/chb_pkg.sv
rtl/chb_fifo.sv ../rtl/chb_fifo.sv
rtl/chb_ram_1r1w.sv ../rtl/chb_ram_1r1w.sv
rtl/chb_reseq.sv ../rtl/chb_reseq.sv
formal/chb_formal_reseq.sv chb_formal_reseq.sv
