[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 21
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
bmc: abc bmc3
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
flatten
techmap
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
