rtl/slice/bth_slice_pkg.sv
rtl/slice/bth_slice_tag_lookup.sv
rtl/slice/bth_slice_tag_array.sv
rtl/slice/bth_slice_tag_arb.sv
rtl/slice/bth_slice_tag_inv.sv
rtl/slice/bth_slice_tag_pipe.sv
rtl/slice/bth_slice_data_banks.sv
rtl/slice/bth_slice_data_commit.sv
rtl/slice/bth_slice_atomic.sv
rtl/slice/bth_slice_mshr.sv
rtl/slice/bth_slice_mshr_fill.sv
rtl/slice/bth_slice_retry.sv
rtl/slice/bth_slice_scan.sv
rtl/slice/bth_slice_scan_count.sv
rtl/slice/bth_slice_scan_group.sv
rtl/slice/bth_slice_scan_issue.sv
rtl/slice/bth_slice.sv
