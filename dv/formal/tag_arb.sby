# bth_slice_tag_arb: the grant bound of a retry waiting for a free MSHR
[tasks]
retry

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G RETRY_BOUND=23 bth_pkg.sv bth_slice_pkg.sv bth_rr_arb.sv bth_slice_tag_arb.sv formal_tag_arb.sv --top formal_tag_arb
prep -top formal_tag_arb

[files]
../../rtl/common/bth_pkg.sv
../../rtl/slice/bth_slice_pkg.sv
../../rtl/common/bth_rr_arb.sv
../../rtl/slice/bth_slice_tag_arb.sv
formal_tag_arb.sv
