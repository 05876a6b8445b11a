# The request side of link_aside with two slice queues and their aside queues
# at two rows each, the smallest size that keeps both slices. The tracked
# requests belong to either slice, and slice 1's lines share their keys with
# slice 0's. All tasks close by k-induction on the harness's invariants. The
# progress task adds to the one-slice fairness that no request of the aside
# head's line key as old as it waits at the other slice's front, and the
# tight task shows that its bound is reached.
[tasks]
order
fences
rounds
progress
progress_tight
cover

[options]
order: mode prove
order: depth 3
fences: mode prove
fences: depth 3
rounds: mode prove
rounds: depth 3
progress: mode prove
progress: depth 3
progress_tight: mode bmc
progress_tight: depth 16
progress_tight: expect fail
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
order: read_slang -G SLICES=2 -G ROWS=2 -G FENCES=0 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
fences: read_slang -G SLICES=2 -G ROWS=2 -G DEPARTURES=0 -G ORDER=0 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
rounds: read_slang -G SLICES=2 -G ROWS=2 -G DEPARTURES=0 -G ORDER=0 -G FENCES=0 -G ROUNDS=1 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
progress: read_slang -G SLICES=2 -G ROWS=2 -G DEPARTURES=0 -G ORDER=0 -G FENCES=0 -G ROUNDS=1 -G PROGRESS=1 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
progress_tight: read_slang -G SLICES=2 -G ROWS=2 -G DEPARTURES=0 -G ORDER=0 -G FENCES=0 -G ROUNDS=1 -G PROGRESS=1 -G PROGRESS_INVARIANTS=0 -G HEAD_WAIT=10 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
cover: read_slang -G SLICES=2 -G ROWS=2 -G ROUNDS=1 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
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
