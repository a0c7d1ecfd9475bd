[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHB_PROOF -I rtl rtl/chb_pkg.sv rtl/chb_fifo.sv rtl/chb_ram_1r1w.sv rtl/chb_reseq_pkg.sv rtl/chb_reseq_queue.sv rtl/chb_reseq_table.sv rtl/chb_reseq_out.sv rtl/chb_reseq_select.sv rtl/chb_reseq_lane.sv rtl/chb_reseq_classify.sv rtl/chb_reseq.sv formal/chb_formal_reseq.sv --top chb_formal_reseq
prep -top chb_formal_reseq

[files]
rtl/chb_assert.svh ../rtl/chb_assert.svh
rtl/chb_pkg.sv ../rtl/chb_pkg.sv
rtl/chb_fifo.sv ../rtl/chb_fifo.sv
rtl/chb_ram_1r1w.sv ../rtl/chb_ram_1r1w.sv
rtl/chb_reseq_pkg.sv ../rtl/chb_reseq_pkg.sv
rtl/chb_reseq_queue.sv ../rtl/chb_reseq_queue.sv
rtl/chb_reseq_table.sv ../rtl/chb_reseq_table.sv
rtl/chb_reseq_out.sv ../rtl/chb_reseq_out.sv
rtl/chb_reseq_select.sv ../rtl/chb_reseq_select.sv
rtl/chb_reseq_lane.sv ../rtl/chb_reseq_lane.sv
rtl/chb_reseq_classify.sv ../rtl/chb_reseq_classify.sv
rtl/chb_reseq.sv ../rtl/chb_reseq.sv
formal/chb_formal_reseq.sv chb_formal_reseq.sv
