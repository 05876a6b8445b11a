// Sources of the link unit test: design, macro models and checkers
rtl/common/bth_pkg.sv
-f rtl/common/common.f
-f rtl/common/macro_models.f
-f rtl/link/link.f
-f rtl/xbar/xbar.f
rtl/checkers/bth_handshake_chk.sv
rtl/checkers/bth_fifo_chk.sv
rtl/checkers/bth_rr_arb_chk.sv
rtl/checkers/bth_common_bind.sv
rtl/checkers/bth_link_chk.sv
rtl/checkers/bth_link_issue_chk.sv
rtl/checkers/bth_link_aside_chk.sv
rtl/checkers/bth_link_track_chk.sv
rtl/checkers/bth_link_cmp_chk.sv
rtl/checkers/bth_xbar_lreq_chk.sv
rtl/checkers/bth_xbar_lreq_slice_chk.sv
rtl/checkers/bth_xbar_fill_chk.sv
rtl/checkers/bth_link_bind.sv
