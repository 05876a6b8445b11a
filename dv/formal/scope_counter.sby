# bth_scope_counter of a context and of the shared lines, unbounded by abc pdr
[tasks]
context
shared

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
context: read_slang -G SHARED=0 bth_pkg.sv bth_scope_pkg.sv bth_scope_counter.sv formal_scope_counter.sv --top formal_scope_counter
shared: read_slang -G SHARED=1 bth_pkg.sv bth_scope_pkg.sv bth_scope_counter.sv formal_scope_counter.sv --top formal_scope_counter
prep -top formal_scope_counter
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/scope/bth_scope_pkg.sv
../../rtl/scope/bth_scope_counter.sv
formal_scope_counter.sv
