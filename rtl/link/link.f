rtl/link/bth_link_pkg.sv
rtl/link/bth_link_track.sv
rtl/link/bth_link_aside.sv
rtl/link/bth_link_issue.sv
rtl/link/bth_link_cmp.sv
rtl/link/bth_link.sv
