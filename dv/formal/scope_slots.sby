# bth_scope_slots at two contexts with the command queue idle, unbounded by
# k-induction over the invariants in the harness
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang bth_pkg.sv bth_scope_pkg.sv bth_ffs.sv bth_rr_arb.sv bth_scope_slots.sv formal_scope_slots.sv --top formal_scope_slots
prep -top formal_scope_slots
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/scope/bth_scope_pkg.sv
../../rtl/common/bth_ffs.sv
../../rtl/common/bth_rr_arb.sv
../../rtl/scope/bth_scope_slots.sv
formal_scope_slots.sv
