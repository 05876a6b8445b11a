# bth_link_issue with two slice queues and their aside queues at two rows,
# against four modelled write trackers: the same-line rule across slices,
# the discard order by stamp and the round robin seen from an aside head.
# abc pdr did not close these in half an hour, so they are bounded.
[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 20
cover: mode cover
cover: depth 12

[engines]
bounded: smtbmc yices
cover: smtbmc yices

[script]
read_slang bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside_two.sv --top formal_link_aside_two
prep -top formal_link_aside_two
flatten
opt_clean -purge
opt -full
wreduce
memory -nomap
opt_clean -purge
opt -full
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/link/bth_link_pkg.sv
../../rtl/common/bth_rr_arb.sv
../../rtl/common/bth_ram_1r1w.sv
../../rtl/common/macro_models/fakeregfile_64x64.sv
../../rtl/common/macro_models/fakeregfile_32x46.sv
../../rtl/common/bth_ram_queue.sv
../../rtl/link/bth_link_aside.sv
../../rtl/link/bth_link_issue.sv
formal_link_aside_two.sv
