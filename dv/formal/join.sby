# The join rule across bth_slice_tag_pipe (tag read, compare and commit
# stage registers, the tag array and the compare logic), bth_slice_data_commit,
# bth_slice_mshr at 4 MSHRs and bth_slice_mshr_fill, for one tracked set. The
# tag RAM's read data is cut free and fixed only for reads of that set, and
# the init walk's done flag is cut free and held high. The prove task is
# k-induction on the invariants that the harness asserts, which are inductive
# in one step. The bmc task checks the join rule alone from reset, for runs
# on planted faults, and the cover task shows that an append is reached.
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -G ENTRIES=4 bth_pkg.sv bth_slice_pkg.sv bth_ffs.sv bth_ram_1r1w.sv formal_macro_free.sv bth_slice_tag_array.sv bth_slice_tag_lookup.sv bth_slice_tag_pipe.sv bth_slice_data_commit.sv bth_slice_mshr.sv bth_slice_mshr_fill.sv formal_join.sv --top formal_join
bmc: read_slang -G ENTRIES=4 -G INVARIANTS=0 bth_pkg.sv bth_slice_pkg.sv bth_ffs.sv bth_ram_1r1w.sv formal_macro_free.sv bth_slice_tag_array.sv bth_slice_tag_lookup.sv bth_slice_tag_pipe.sv bth_slice_data_commit.sv bth_slice_mshr.sv bth_slice_mshr_fill.sv formal_join.sv --top formal_join
cover: read_slang -G ENTRIES=4 -G INVARIANTS=0 bth_pkg.sv bth_slice_pkg.sv bth_ffs.sv bth_ram_1r1w.sv formal_macro_free.sv bth_slice_tag_array.sv bth_slice_tag_lookup.sv bth_slice_tag_pipe.sv bth_slice_data_commit.sv bth_slice_mshr.sv bth_slice_mshr_fill.sv formal_join.sv --top formal_join
prep -top formal_join
cutpoint formal_join/w:u_pipe.u_tag_array.ram_read_data
cutpoint formal_join/w:u_pipe.init_done_q
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/slice/bth_slice_pkg.sv
../../rtl/common/bth_ffs.sv
../../rtl/common/bth_ram_1r1w.sv
formal_macro_free.sv
../../rtl/slice/bth_slice_tag_array.sv
../../rtl/slice/bth_slice_tag_lookup.sv
../../rtl/slice/bth_slice_tag_pipe.sv
../../rtl/slice/bth_slice_data_commit.sv
../../rtl/slice/bth_slice_mshr.sv
../../rtl/slice/bth_slice_mshr_fill.sv
formal_join.sv
