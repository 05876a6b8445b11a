# Dirty bitmap and release scan unit test on both builds
SCAN_SOURCES := rtl/common/bth_pkg.sv -f rtl/common/common.f -f rtl/common/macro_models.f \
  rtl/slice/bth_slice_scan_count.sv rtl/slice/bth_slice_scan_group.sv \
  rtl/slice/bth_slice_scan_issue.sv rtl/slice/bth_slice_scan.sv \
  rtl/checkers/bth_handshake_chk.sv rtl/checkers/bth_fifo_chk.sv rtl/checkers/bth_rr_arb_chk.sv \
  rtl/checkers/bth_common_bind.sv rtl/checkers/bth_slice_scan_chk.sv dv/tests/scan/tb_scan.sv

TESTS += scan_summary scan_summary_seed1 scan_small
scan_summary.top := tb_scan
scan_summary.sources := $(SCAN_SOURCES)
scan_summary.harness := dv/tests/scan/test_scan.cpp
scan_summary.args := +seed=2 +cycles=200000
scan_summary_seed1.build := scan_summary
scan_summary_seed1.args := +seed=1 +cycles=200000 +verilator+seed+2
scan_small.top := tb_scan
scan_small.sources := $(SCAN_SOURCES)
scan_small.harness := dv/tests/scan/test_scan.cpp
scan_small.flags := +define+BTH_SMALL
scan_small.args := +seed=3 +cycles=200000
