# The retry queue, the tag arbiter and the MSHR table with 4 MSHRs, a retry
# queue of 3 entries and starvation after 2 releases, under a tag pipeline of
# free stalls and outcomes: a reserved retry finds a free MSHR at the compare
# stage, and a starved retry has its MSHRs within the releases it was owed.
# abc pdr had not closed an unbounded proof after ten minutes, and bmc3
# slows sharply past 12 steps, so the task checks it from reset for 16,
# which reaches a head that starves after an entry behind it.
[tasks]
bound

[options]
bound: mode bmc
bound: depth 16

[engines]
bound: abc bmc3

[script]
read_slang -G ENTRIES=4 -G SLOTS=4 -G STARVE=2 bth_pkg.sv bth_slice_pkg.sv bth_ffs.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_fifo.sv bth_slice_retry.sv bth_slice_tag_arb.sv bth_slice_mshr.sv formal_retry_bound.sv --top formal_retry_bound
prep -top formal_retry_bound
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/slice/bth_slice_pkg.sv
../../rtl/common/bth_ffs.sv
../../rtl/common/bth_rr_arb.sv
../../rtl/common/bth_ram_1r1w.sv
../../rtl/common/macro_models/fakeregfile_64x64.sv
../../rtl/common/macro_models/fakeregfile_32x46.sv
../../rtl/common/bth_fifo.sv
../../rtl/slice/bth_slice_retry.sv
../../rtl/slice/bth_slice_tag_arb.sv
../../rtl/slice/bth_slice_mshr.sv
formal_retry_bound.sv
