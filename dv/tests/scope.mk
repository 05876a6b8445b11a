# Scope engine unit testbench: directed cases and random seeds on both builds
SCOPE_TB_SOURCES := rtl/common/bth_pkg.sv -f rtl/common/common.f -f rtl/scope/scope.f \
  rtl/checkers/bth_handshake_chk.sv rtl/checkers/bth_fifo_chk.sv rtl/checkers/bth_rr_arb_chk.sv \
  rtl/checkers/bth_common_bind.sv rtl/checkers/bth_scope_chk.sv dv/tests/scope/bth_scope_tb.sv
SCOPE_TB_HARNESS := dv/tests/scope/scope_env.cpp dv/tests/scope/tb_scope.cpp
SCOPE_DIRECTED := empty_latency second_during_pass shared_after_pass eviction_failure shared_failure \
  shared_failure_once range_waits acquire_window acquire_burst empty_batch empty_shuffled empty_among_rel_acq \
  empty_after_all empty_beside_late_writes range_walks dev_scope all_release \
  lines_saturate reset_midway \
  rel_acq_order rel_acq_all_order rel_acq_other_ctx rel_acq_all_chain rel_acq_cross_source \
  range_after_release_flip range_skips_earlier_failure range_counts_later_failure

TESTS += scope_large_build scope_small_build
scope_large_build.top := bth_scope_tb
scope_large_build.sources := $(SCOPE_TB_SOURCES)
scope_large_build.harness := $(SCOPE_TB_HARNESS)
scope_large_build.flags := -CFLAGS "-DTB_SLICES=2 -DTB_LINKS=2 -DTB_CTX=16"
scope_large_build.args := --test empty_latency --seed 1
scope_small_build.top := bth_scope_tb
scope_small_build.sources := +define+BTH_SMALL $(SCOPE_TB_SOURCES)
scope_small_build.harness := $(SCOPE_TB_HARNESS)
scope_small_build.flags := -CFLAGS "-DTB_SLICES=1 -DTB_LINKS=1 -DTB_CTX=8"
scope_small_build.args := --test empty_latency --seed 1

# scope_test VARIANT, NAME, ARGS
define scope_test
TESTS += scope_$(1)_$(2)
scope_$(1)_$(2).build := scope_$(1)_build
scope_$(1)_$(2).args := $(3)
endef
$(foreach variant,large small,$(foreach name,$(filter-out empty_latency,$(SCOPE_DIRECTED)), \
  $(eval $(call scope_test,$(variant),$(name),--test $(name) --seed 1))))
$(foreach variant,large small,$(foreach seed,1 2 3, \
  $(eval $(call scope_test,$(variant),random_seed$(seed),--test random --seed $(seed) --cycles 30000))))
$(foreach variant,large small,$(foreach seed,1 2, \
  $(eval $(call scope_test,$(variant),busy_seed$(seed),--test random_busy --seed $(seed) --cycles 20000))))

# The range walk's status for one drained write, searched by the formal
# harness to 24 steps, which take about four minutes on a loaded machine
TESTS += scope_walk_status
scope_walk_status.command = sh -c 'cd dv/formal && TMPDIR=/tmp sby -f -d $(CURDIR)/$(TEST_OUT)/scope_walk_status/sby scope_walk.sby status'
scope_walk_status.timeout := 600
