# bth_rr_arb at four and five requesters
[tasks]
four
five

[options]
mode prove

[engines]
abc pdr

[script]
four: read_slang -G N=4 bth_rr_arb.sv formal_rr_arb.sv --top formal_rr_arb
five: read_slang -G N=5 bth_rr_arb.sv formal_rr_arb.sv --top formal_rr_arb
prep -top formal_rr_arb

[files]
../../rtl/common/bth_rr_arb.sv
formal_rr_arb.sv
