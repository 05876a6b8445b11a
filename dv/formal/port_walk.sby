# bth_port_order's tail walk after reset at the full 256 IDs, unbounded by abc
# pdr. The order proof starts where this one ends.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang bth_pkg.sv bth_port_pkg.sv bth_ffs.sv bth_ram_1r1w.sv formal_macro_free.sv bth_port_order.sv formal_port_walk.sv --top formal_port_walk
prep -top formal_port_walk
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/port/bth_port_pkg.sv
../../rtl/common/bth_ffs.sv
../../rtl/common/bth_ram_1r1w.sv
../../rtl/port/bth_port_order.sv
formal_macro_free.sv
formal_port_walk.sv
