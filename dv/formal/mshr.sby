# bth_slice_mshr and bth_slice_mshr_fill with two tracked MSHRs. At the full
# 128 MSHRs neither abc pdr nor k-induction closed the table rules, so the
# bound task is a bounded proof from reset (the reset and 19 cycles after it).
# The small and frame tasks build the table with 4 MSHRs. The small task
# proves the table rules unbounded with pdr. The frame task proves the
# one-MSHR-per-frame rule unbounded by induction, on its own, because pdr
# stalls on its word compare; at 128 MSHRs the induction step had not
# finished after ten minutes.
[tasks]
bound
small
frame

[options]
bound: mode bmc
bound: depth 20
small: mode prove
frame: mode prove
frame: depth 2

[engines]
bound: abc bmc3
small: abc pdr
frame: smtbmc yices

[script]
bound: read_slang bth_pkg.sv bth_slice_pkg.sv bth_ffs.sv bth_ram_1r1w.sv formal_macro_free.sv bth_slice_mshr.sv bth_slice_mshr_fill.sv formal_mshr.sv --top formal_mshr
small: read_slang -G ENTRIES=4 -G FRAME_RULE=0 bth_pkg.sv bth_slice_pkg.sv bth_ffs.sv bth_ram_1r1w.sv formal_macro_free.sv bth_slice_mshr.sv bth_slice_mshr_fill.sv formal_mshr.sv --top formal_mshr
frame: read_slang -G ENTRIES=4 -G TABLE_RULES=0 bth_pkg.sv bth_slice_pkg.sv bth_ffs.sv bth_ram_1r1w.sv formal_macro_free.sv bth_slice_mshr.sv bth_slice_mshr_fill.sv formal_mshr.sv --top formal_mshr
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
