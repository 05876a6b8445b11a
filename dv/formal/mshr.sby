# bth_slice_mshr and bth_slice_mshr_fill at the full 128 MSHRs, with two
# tracked MSHRs. The safety task is unbounded by k-induction. The release
# bound needs an induction depth past the bound, which did not finish, so
# that task is a bounded proof from reset.
[tasks]
safety
bound

[options]
safety: mode prove
safety: depth 4
bound: mode bmc
bound: depth 20

[engines]
safety: smtbmc yices
bound: abc bmc3

[script]
safety: read_slang -G CHECK_BOUND=0 bth_pkg.sv bth_slice_pkg.sv bth_ffs.sv bth_ram_1r1w.sv formal_macro_free.sv bth_slice_mshr.sv bth_slice_mshr_fill.sv formal_mshr.sv --top formal_mshr
bound: read_slang -G CHECK_BOUND=1 bth_pkg.sv bth_slice_pkg.sv bth_ffs.sv bth_ram_1r1w.sv formal_macro_free.sv bth_slice_mshr.sv bth_slice_mshr_fill.sv formal_mshr.sv --top formal_mshr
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
