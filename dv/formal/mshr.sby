# bth_slice_mshr and bth_slice_mshr_fill at the full 128 MSHRs, with two
# tracked MSHRs. Neither abc pdr nor k-induction finished, so this is a
# bounded proof from reset: the reset and 19 cycles after it.
[tasks]
bound

[options]
bound: mode bmc
bound: depth 20

[engines]
bound: abc bmc3

[script]
bound: read_slang bth_pkg.sv bth_slice_pkg.sv bth_ffs.sv bth_ram_1r1w.sv formal_macro_free.sv bth_slice_mshr.sv bth_slice_mshr_fill.sv formal_mshr.sv --top formal_mshr
prep -top formal_mshr
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/slice/bth_slice_pkg.sv
../../rtl/common/bth_ffs.sv
../../rtl/common/bth_ram_1r1w.sv
formal_macro_free.sv
../../rtl/slice/bth_slice_mshr.sv
../../rtl/slice/bth_slice_mshr_fill.sv
formal_mshr.sv
