[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHB_PROOF -I rtl --blackboxed-module chb_credit_report rtl/chb_pkg.sv rtl/chb_fifo.sv rtl/chb_ram_1r1w.sv rtl/chb_ctrl_pick.sv rtl/chb_credit_pkg.sv rtl/chb_credit_lane.sv rtl/chb_credit_report.sv rtl/chb_req_credit.sv formal/chb_formal_credit.sv --top chb_formal_credit
prep -top chb_formal_credit
--pycode-begin--
# The cover task only looks for reachable events, so it leaves the hard check out.
if task == "cover":
    output("chformal -assert -remove")
--pycode-end--
cutpoint -blackbox
--pycode-begin--
# Sequence state and the update lane's copy of the credit feed no credit check, so their
# read data is left free.
if task == "prove":
    output("cutpoint */u_seq_ram */u_credit_b_ram")
--pycode-end--
flatten
--pycode-begin--
if task == "cover":
    output("techmap")
--pycode-end--
opt -fast
setundef -anyseq

[files]
rtl/chb_assert.svh ../rtl/chb_assert.svh
rtl/chb_pkg.sv ../rtl/chb_pkg.sv
rtl/chb_fifo.sv ../rtl/chb_fifo.sv
rtl/chb_ram_1r1w.sv ../rtl/chb_ram_1r1w.sv
rtl/chb_ctrl_pick.sv ../rtl/chb_ctrl_pick.sv
rtl/chb_credit_pkg.sv ../rtl/chb_credit_pkg.sv
rtl/chb_credit_lane.sv ../rtl/chb_credit_lane.sv
rtl/chb_credit_report.sv ../rtl/chb_credit_report.sv
rtl/chb_req_credit.sv ../rtl/chb_req_credit.sv
formal/chb_formal_credit.sv chb_formal_credit.sv
