# bth_link_issue with one slice queue and its aside queue at four rows (in
# flops), four line slots and the far-atomic fences, against four modelled
# write trackers. Departures closes by abc pdr, the order and fence tasks by
# k-induction on the invariants of the harness.
[tasks]
departures
order
fences

[options]
mode prove
order: depth 3
fences: depth 3

[engines]
departures: abc pdr
order: smtbmc yices
fences: smtbmc yices

[script]
departures: read_slang -G ORDER=0 -G FENCES=0 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
order: read_slang -G DEPARTURES=0 -G FENCES=0 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
fences: read_slang -G DEPARTURES=0 -G ORDER=0 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
prep -top formal_link_aside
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
formal_link_aside.sv
