# bth_link_track tracker ownership at its full 128 trackers a class
[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang bth_pkg.sv bth_link_pkg.sv bth_ffs.sv bth_ram_1r1w.sv fakeregfile_64x64.sv fakeregfile_32x46.sv bth_link_track.sv formal_link_track.sv --top formal_link_track
prep -top formal_link_track
setundef -anyseq

[files]
../../rtl/common/bth_pkg.sv
../../rtl/link/bth_link_pkg.sv
../../rtl/common/bth_ffs.sv
../../rtl/common/bth_ram_1r1w.sv
../../rtl/common/macro_models/fakeregfile_64x64.sv
../../rtl/common/macro_models/fakeregfile_32x46.sv
../../rtl/link/bth_link_track.sv
formal_link_track.sv
