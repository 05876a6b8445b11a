# bth_slice_tag_lookup at full size: the join decision and the tags of
# pinned frames. The stage is combinational, so one step is the whole proof.
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang bth_pkg.sv bth_slice_pkg.sv bth_slice_tag_lookup.sv formal_tag_lookup.sv --top formal_tag_lookup
prep -top formal_tag_lookup

[files]
../../rtl/common/bth_pkg.sv
../../rtl/slice/bth_slice_pkg.sv
../../rtl/slice/bth_slice_tag_lookup.sv
formal_tag_lookup.sv
