# bth_scope_release with the counters of two contexts and the shared lines,
# unbounded by abc pdr, except for the status task, which abc pdr did not
# close and which is bounded. Bitwuzla takes the status task to 34 steps in
# about ten minutes on an idle machine, where yices needed 15 for 26. At 40
# steps it ran past the 40-minute limit of make formal-long on a loaded one.
[tasks]
drain prove
bound prove
bound_writes prove
status_ok prove
status
cover
status_cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
status: mode bmc
status: depth 34
status_cover: mode cover
status_cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices
status: smtbmc bitwuzla
status_cover: smtbmc yices

[script]
drain: read_slang -G BOUND=0 bth_pkg.sv bth_scope_pkg.sv bth_ffs.sv bth_rr_arb.sv bth_scope_counter.sv bth_scope_release.sv formal_scope_release.sv --top formal_scope_release
bound: read_slang -G BOUND=1 bth_pkg.sv bth_scope_pkg.sv bth_ffs.sv bth_rr_arb.sv bth_scope_counter.sv bth_scope_release.sv formal_scope_release.sv --top formal_scope_release
bound_writes: read_slang -G BOUND=1 -G BOUND_WRITES=1 bth_pkg.sv bth_scope_pkg.sv bth_ffs.sv bth_rr_arb.sv bth_scope_counter.sv bth_scope_release.sv formal_scope_release.sv --top formal_scope_release
status_ok: read_slang -G BOUND=0 -G STATUS=1 -G STATUS_OK_ONLY=1 bth_pkg.sv bth_scope_pkg.sv bth_ffs.sv bth_rr_arb.sv bth_scope_counter.sv bth_scope_release.sv formal_scope_release.sv --top formal_scope_release
status: read_slang -G BOUND=0 -G STATUS=1 bth_pkg.sv bth_scope_pkg.sv bth_ffs.sv bth_rr_arb.sv bth_scope_counter.sv bth_scope_release.sv formal_scope_release.sv --top formal_scope_release
status_cover: read_slang -G BOUND=0 -G STATUS=1 bth_pkg.sv bth_scope_pkg.sv bth_ffs.sv bth_rr_arb.sv bth_scope_counter.sv bth_scope_release.sv formal_scope_release.sv --top formal_scope_release
cover: read_slang -G BOUND=0 bth_pkg.sv bth_scope_pkg.sv bth_ffs.sv bth_rr_arb.sv bth_scope_counter.sv bth_scope_release.sv formal_scope_release.sv --top formal_scope_release
prep -top formal_scope_release
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/scope/bth_scope_pkg.sv
../../rtl/common/bth_ffs.sv
../../rtl/common/bth_rr_arb.sv
../../rtl/scope/bth_scope_counter.sv
../../rtl/scope/bth_scope_release.sv
formal_scope_release.sv
