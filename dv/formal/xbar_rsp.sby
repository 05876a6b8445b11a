# bth_xbar_rsp at two slices and two ports, unbounded by abc pdr
[options]
mode prove

[engines]
abc pdr

[script]
read_slang bth_pkg.sv bth_rr_arb.sv bth_xbar_rsp.sv formal_xbar_rsp.sv --top formal_xbar_rsp
prep -top formal_xbar_rsp
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/common/bth_rr_arb.sv
../../rtl/xbar/bth_xbar_rsp.sv
formal_xbar_rsp.sv
