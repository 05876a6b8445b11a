# bth_scope_range at two contexts, with two slices and with the small build's
# one: the walk's rules by k-induction over the invariants in the harness,
# its bound with counters that take no write, and the status of a drained
# write by a bounded search
[tasks]
prove proof
bound proof
prove_small proof
bound_small proof
status
cover

[options]
proof: mode prove
proof: depth 3
status: mode bmc
status: depth 24
cover: mode cover
cover: depth 24

[engines]
proof: smtbmc yices
status: smtbmc yices
cover: smtbmc yices

[script]
prove_small: read_slang -D BTH_SMALL -G MODE=0 bth_pkg.sv bth_scope_pkg.sv bth_scope_counter.sv bth_scope_range.sv formal_scope_walk.sv --top formal_scope_walk
bound_small: read_slang -D BTH_SMALL -G MODE=1 bth_pkg.sv bth_scope_pkg.sv bth_scope_counter.sv bth_scope_range.sv formal_scope_walk.sv --top formal_scope_walk
prove: read_slang -G MODE=0 bth_pkg.sv bth_scope_pkg.sv bth_scope_counter.sv bth_scope_range.sv formal_scope_walk.sv --top formal_scope_walk
bound: read_slang -G MODE=1 bth_pkg.sv bth_scope_pkg.sv bth_scope_counter.sv bth_scope_range.sv formal_scope_walk.sv --top formal_scope_walk
status: read_slang -G MODE=2 -G WALK_CHECKS=0 -G SHORT_RANGE=1 bth_pkg.sv bth_scope_pkg.sv bth_scope_counter.sv bth_scope_range.sv formal_scope_walk.sv --top formal_scope_walk
cover: read_slang -G MODE=0 bth_pkg.sv bth_scope_pkg.sv bth_scope_counter.sv bth_scope_range.sv formal_scope_walk.sv --top formal_scope_walk
prep -top formal_scope_walk
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/scope/bth_scope_pkg.sv
../../rtl/scope/bth_scope_counter.sv
../../rtl/scope/bth_scope_range.sv
formal_scope_walk.sv
