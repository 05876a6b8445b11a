# bth_port_order with issues to four slots and two IDs. The table keeps its
# full slot and ID space, and no unbounded engine closed on it, so this is a
# bounded proof of ten steps, the reset and nine cycles after it. The cover
# task shows that the successor cases and a reissued slot fit in those steps.
# Its traces are kept as witness files only, because a VCD of the full RAMs
# took about 30 seconds a trace.
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
cover: vcd off
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang bth_pkg.sv bth_port_pkg.sv bth_ffs.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_port_order.sv formal_port_order.sv --top formal_port_order
prep -top formal_port_order
cutpoint formal_port_order/w:u_order.walk_done_q
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/port/bth_port_pkg.sv
../../rtl/common/bth_ffs.sv
../../rtl/common/bth_ram_1r1w.sv
../../rtl/common/macro_models/fakeregfile_64x64.sv
../../rtl/common/macro_models/fakeregfile_32x46.sv
../../rtl/port/bth_port_order.sv
formal_port_order.sv
