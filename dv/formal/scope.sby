# bth_scope at two contexts, one slice and one link, with the command queue
# idle and at most three operations in flight. Neither abc pdr nor
# k-induction closed on the whole engine, so this is a bounded proof from
# reset, deep enough for the first system-scope release to complete.
[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang bth_pkg.sv bth_scope_pkg.sv bth_ffs.sv bth_rr_arb.sv bth_scope_counter.sv bth_scope_slots.sv bth_scope_release.sv bth_scope_range.sv bth_scope_acquire.sv bth_scope.sv formal_scope.sv --top formal_scope
prep -top formal_scope
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/scope/bth_scope_pkg.sv
../../rtl/common/bth_ffs.sv
../../rtl/common/bth_rr_arb.sv
../../rtl/scope/bth_scope_counter.sv
../../rtl/scope/bth_scope_slots.sv
../../rtl/scope/bth_scope_release.sv
../../rtl/scope/bth_scope_range.sv
../../rtl/scope/bth_scope_acquire.sv
../../rtl/scope/bth_scope.sv
formal_scope.sv
