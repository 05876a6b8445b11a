# Slice bring-up test: directed hits, misses, flushes and evictions, then
# random traffic against an array model, on both builds
SLICE_SMOKE_SOURCES := rtl/common/bth_pkg.sv -f rtl/common/common.f -f $(MODEL_LIST) \
  -f rtl/slice/slice.f $(filter rtl/checkers/bth_slice_% rtl/checkers/bth_handshake_chk.sv \
  rtl/checkers/bth_fifo_chk.sv rtl/checkers/bth_rr_arb_chk.sv rtl/checkers/bth_common_bind.sv, \
  $(call list_files,$(CHECKER_LIST))) dv/tests/slice_smoke/tb_slice_smoke.sv

TESTS += slice_smoke_large slice_smoke_small
slice_smoke_large.top := tb_slice_smoke
slice_smoke_large.sources := $(SLICE_SMOKE_SOURCES)
slice_smoke_large.harness := dv/tests/slice_smoke/test_slice_smoke.cpp
slice_smoke_large.args := +seed=1 +requests=6000
slice_smoke_small.top := tb_slice_smoke
slice_smoke_small.sources := +define+BTH_SMALL $(SLICE_SMOKE_SOURCES)
slice_smoke_small.harness := dv/tests/slice_smoke/test_slice_smoke.cpp
slice_smoke_small.args := +seed=2 +requests=6000
