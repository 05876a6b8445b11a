# Common library unit tests for the test runner, one build and three seeds

COMMON_TEST_SOURCES := -f rtl/common/common.f -f rtl/common/macro_models.f \
  rtl/checkers/bth_handshake_chk.sv rtl/checkers/bth_fifo_chk.sv \
  rtl/checkers/bth_rr_arb_chk.sv rtl/checkers/bth_common_bind.sv \
  dv/tests/common/tb_common.sv

TESTS += common_units
common_units.top := tb_common
common_units.sources := $(COMMON_TEST_SOURCES)
common_units.harness := dv/tests/common/test_common.cpp
common_units.args := +seed=1 +cycles=200000

TESTS += common_units_seed2
common_units_seed2.build := common_units
common_units_seed2.args := +seed=2 +cycles=200000

TESTS += common_units_seed3
common_units_seed3.build := common_units
common_units_seed3.args := +seed=3 +cycles=200000
