# bth_slice_tag_array at full size, one tracked set. The RAM's read data is
# cut free, and the harness fixes it only for reads of the tracked set.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang bth_pkg.sv bth_slice_pkg.sv bth_ram_1r1w.sv formal_macro_free.sv bth_slice_tag_array.sv formal_tag_array.sv --top formal_tag_array
prep -top formal_tag_array
cutpoint formal_tag_array/w:u_array.ram_read_data
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/slice/bth_slice_pkg.sv
../../rtl/common/bth_ram_1r1w.sv
formal_macro_free.sv
../../rtl/slice/bth_slice_tag_array.sv
formal_tag_array.sv
