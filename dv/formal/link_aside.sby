# bth_link_issue with one slice queue and its aside queue at four rows (in
# flops), four line slots and the far-atomic fences, against four modelled
# write trackers. Departures closes by abc pdr, the order and fence tasks by
# k-induction on the invariants of the harness. The progress task bounds the
# aside head's wait under the harness's fairness assumptions, and the tight
# task shows the bound is reached. The behind task bounds the wait of a request
# that stands aside behind others. The reset task lets reset fall in any cycle,
# and reset_rows runs it for 10 steps at the builds' 32 rows in the macro models.
[tasks]
departures
order
fences
progress
progress_tight
behind
reset
reset_cover
reset_rows

[options]
mode prove
order: depth 3
fences: depth 3
progress: depth 3
behind: depth 3
progress_tight: mode bmc
progress_tight: depth 16
progress_tight: expect fail
reset_cover: mode cover
reset_rows: mode bmc
reset_rows: depth 10
reset_cover: depth 16

[engines]
departures: abc pdr
order: smtbmc yices
fences: smtbmc yices
progress: smtbmc yices
progress_tight: smtbmc yices
behind: smtbmc yices
reset: abc pdr
reset_cover: smtbmc yices
reset_rows: smtbmc yices

[script]
departures: read_slang -G ORDER=0 -G FENCES=0 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
order: read_slang -G DEPARTURES=0 -G FENCES=0 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
fences: read_slang -G DEPARTURES=0 -G ORDER=0 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
progress: read_slang -G DEPARTURES=0 -G ORDER=0 -G FENCES=0 -G PROGRESS=1 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
behind: read_slang -G DEPARTURES=0 -G ORDER=0 -G FENCES=0 -G PROGRESS=1 -G BEHIND=1 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
progress_tight: read_slang -G DEPARTURES=0 -G ORDER=0 -G FENCES=0 -G PROGRESS=1 -G PROGRESS_INVARIANTS=0 -G HEAD_WAIT=6 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
reset: read_slang -G ORDER=0 -G FENCES=0 -G RESET_ANY=1 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
reset_rows: read_slang -G ROWS=32 -G ORDER=0 -G FENCES=0 -G RESET_ANY=1 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
reset_cover: read_slang -G ORDER=0 -G FENCES=0 -G RESET_ANY=1 bth_pkg.sv bth_link_pkg.sv bth_rr_arb.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_ram_queue.sv bth_link_aside.sv bth_link_issue.sv formal_link_aside.sv --top formal_link_aside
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
