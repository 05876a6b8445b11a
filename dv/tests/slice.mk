# Slice testbench: bth_slice alone against its reference model

SLICE_TB_HARNESS := dv/tests/slice/slice_types.cpp dv/tests/slice/slice_ref.cpp \
  dv/tests/slice/slice_env.cpp dv/tests/slice/slice_tests.cpp

# The checkers bound to the slice and to the common pieces inside it
SLICE_TB_CHECKERS := $(filter rtl/checkers/bth_slice_% rtl/checkers/bth_handshake_chk.sv \
  rtl/checkers/bth_fifo_chk.sv rtl/checkers/bth_rr_arb_chk.sv rtl/checkers/bth_common_bind.sv, \
  $(call list_files,$(CHECKER_LIST)))

SLICE_TB_SOURCES := rtl/common/bth_pkg.sv -f rtl/common/common.f -f $(MODEL_LIST) \
  -f rtl/slice/slice.f $(SLICE_TB_CHECKERS)

SLICE_TB_DIRECTED := init load_store evict system release acquire gen_wrap scrub_lead range_walk \
  fill_errors atomics hit_perf clean_status mshr_full mshr_status retry_order atomic_refetch \
  retry_full sys_atomic_pending flush_replaced poison_refetch

# slice_tb_test PREFIX, OWNER, NAME: one directed test on the build of OWNER
define slice_tb_test
TESTS += $(1)_$(3)
$(1)_$(3).build := $(2)
$(1)_$(3).args := +test=$(3)
endef

# Three builds run every directed test: the large build's slices 0 and 1,
# and the small build

# Large build, slice 0
TESTS += slice_init
slice_init.top := bth_slice
slice_init.sources := $(SLICE_TB_SOURCES)
slice_init.harness := $(SLICE_TB_HARNESS)
slice_init.args := +test=init
$(foreach name,$(filter-out init,$(SLICE_TB_DIRECTED)),$(eval $(call slice_tb_test,slice,slice_init,$(name))))

# Large build, slice 1
TESTS += slice1_init
slice1_init.top := bth_slice
slice1_init.sources := $(SLICE_TB_SOURCES)
slice1_init.harness := $(SLICE_TB_HARNESS)
slice1_init.flags := -GSLICE_ID=1 -CFLAGS -DSLICE_TB_SLICE_ID=1
slice1_init.args := +test=init
$(foreach name,$(filter-out init,$(SLICE_TB_DIRECTED)),$(eval $(call slice_tb_test,slice1,slice1_init,$(name))))

# Small build
TESTS += slice_small_init
slice_small_init.top := bth_slice
slice_small_init.sources := +define+BTH_SMALL $(SLICE_TB_SOURCES)
slice_small_init.harness := $(SLICE_TB_HARNESS)
slice_small_init.flags := -CFLAGS -DSLICE_TB_SMALL
slice_small_init.args := +test=init
$(foreach name,$(filter-out init,$(SLICE_TB_DIRECTED)),$(eval $(call slice_tb_test,slice_small,slice_small_init,$(name))))

# Retry pressure: every MSHR busy and each freed one contested, once with a
# spread of home latencies and once with a fixed one, which gives the longest
# waits for a free MSHR
TESTS += slice_retry_pressure slice_retry_pressure_fixed
slice_retry_pressure.build := slice_init
slice_retry_pressure.args := +test=retry_pressure +seed=1 +cycles=30000
slice_retry_pressure_fixed.build := slice_init
slice_retry_pressure_fixed.args := +test=retry_pressure +seed=7 +cycles=40000 +fresh=90 +fill_min=600 +fill_max=600

# Retry pressure with nearly every load a new line, on seeds whose queues put
# waiting entries ahead of a starved entry that starve later themselves
TESTS += slice_retry_pressure_order_seed103 slice_retry_pressure_order_seed107
slice_retry_pressure_order_seed103.build := slice_init
slice_retry_pressure_order_seed103.args := +test=retry_pressure +seed=103 +cycles=20000 +fresh=95 +fill_min=400 +fill_max=400
slice_retry_pressure_order_seed107.build := slice_init
slice_retry_pressure_order_seed107.args := +test=retry_pressure +seed=107 +cycles=20000 +fresh=90 +fill_min=600 +fill_max=600

# Random traffic on fixed seeds, with backpressure, errors and resets
TESTS += slice_random_seed1 slice_random_seed2 slice_random_seed3 slice1_random_seed4 slice_small_random_seed5
TESTS += slice_random_hot_seed6 slice_random_hot_seed13 slice_random_hot_seed14 slice_random_hot_seed23 \
  slice_random_hot_seed25 slice_random_hot_seed26 slice_random_hot_seed45 slice_random_hot_seed52 \
  slice_random_hot_seed99 slice_random_hot_seed136 slice_random_hot_seed510 \
  slice_random_hot_seed518
slice_random_seed1.build := slice_init
slice_random_seed1.args := +test=random +seed=1 +cycles=200000 +resets=3
slice_random_seed2.build := slice_init
slice_random_seed2.args := +test=random +seed=2 +cycles=200000 +resets=3
slice_random_seed3.build := slice_init
slice_random_seed3.args := +test=random +seed=3 +cycles=200000 +resets=3
slice1_random_seed4.build := slice1_init
slice1_random_seed4.args := +test=random +seed=4 +cycles=150000 +resets=2
slice_small_random_seed5.build := slice_small_init
slice_small_random_seed5.args := +test=random +seed=5 +cycles=150000 +resets=2
# Three sets of twelve lines: evictions and same-line races on every access
slice_random_hot_seed6.build := slice_init
slice_random_hot_seed6.args := +test=random +seed=6 +cycles=150000 +resets=2 +sets=3 +tags=12
# Device and system atomics racing stores and writebacks of their line
slice_random_hot_seed13.build := slice_init
slice_random_hot_seed13.args := +test=random +seed=13 +cycles=150000 +resets=2 +sets=3 +tags=12
slice_random_hot_seed14.build := slice_init
slice_random_hot_seed14.args := +test=random +seed=14 +cycles=150000 +resets=2 +sets=3 +tags=12
slice_random_hot_seed23.build := slice_init
slice_random_hot_seed23.args := +test=random +seed=23 +cycles=150000 +resets=2 +sets=3 +tags=12
slice_random_hot_seed25.build := slice_init
slice_random_hot_seed25.args := +test=random +seed=25 +cycles=150000 +resets=2 +sets=3 +tags=12
# A store that a pass's flush carries while a device atomic on its bytes is
# still open
slice_random_hot_seed510.build := slice_init
slice_random_hot_seed510.args := +test=random +seed=510 +cycles=150000 +resets=2 +sets=3 +tags=12
# An eviction of a line with a device atomic of one context open across a
# system atomic's writeback of another
slice_random_hot_seed518.build := slice_init
slice_random_hot_seed518.args := +test=random +seed=518 +cycles=150000 +resets=2 +sets=3 +tags=12
# A far atomic's drop is at the writeback ahead of it, not at a write-through
# of an earlier system store
slice_random_hot_seed26.build := slice_init
slice_random_hot_seed26.args := +test=random +seed=26 +cycles=150000 +resets=2 +sets=3 +tags=12
# A device atomic that answered just before a system atomic's writeback,
# which carried its result
slice_random_hot_seed45.build := slice_init
slice_random_hot_seed45.args := +test=random +seed=45 +cycles=150000 +resets=2 +sets=3 +tags=12
# A device atomic that ran on the refetched result of a far atomic of its
# bytes, answered after a store to those bytes that it ran ahead of
slice_random_hot_seed52.build := slice_init
slice_random_hot_seed52.args := +test=random +seed=52 +cycles=150000 +resets=2 +sets=3 +tags=12
# A store accepted just after the pass read its group, and the same pass
# flushes the line a second time
slice_random_hot_seed99.build := slice_init
slice_random_hot_seed99.args := +test=random +seed=99 +cycles=150000 +resets=2 +sets=3 +tags=12
# Two system atomics of one line with the same op and place and different
# widths, whose far atomics leave in the other order
slice_random_hot_seed136.build := slice_init
slice_random_hot_seed136.args := +test=random +seed=136 +cycles=150000 +resets=2 +sets=3 +tags=12
# A system atomic refused on a dirty line that a poisoned fill marked while
# it waited, whose dirty bytes an eviction took home before its answer
TESTS += slice_random_hot_seed15
slice_random_hot_seed15.build := slice_init
slice_random_hot_seed15.args := +test=random +seed=15 +cycles=150000 +resets=2 +sets=3 +tags=12 +verilator+seed+15
# A device atomic answered in the cycle a store of its bytes was accepted,
# then a system atomic whose writeback carried the device atomic's result
# and not the store
TESTS += slice_random_hot_seed107
slice_random_hot_seed107.build := slice_init
slice_random_hot_seed107.args := +test=random +seed=107 +cycles=150000 +resets=2 +sets=3 +tags=12 +verilator+seed+107
# A system atomic whose writeback carried a device atomic's result, where
# that device atomic had been placed ahead of a system store of other bytes
TESTS += slice_random_hot_seed103
slice_random_hot_seed103.build := slice_init
slice_random_hot_seed103.args := +test=random +seed=103 +cycles=150000 +resets=2 +sets=3 +tags=12 +verilator+seed+103
# A writeback carried a device atomic's result before its response was
# taken, then a far atomic of the same bytes was sent behind it
TESTS += slice_random_hot_seed117
slice_random_hot_seed117.build := slice_init
slice_random_hot_seed117.args := +test=random +seed=117 +cycles=150000 +resets=2 +sets=3 +tags=12 +verilator+seed+117
# A device atomic's result stayed optional after a writeback, a store of
# another context shared the line, and the atomic's context then stored
# every byte, so the line may stay shared with its new owner
TESTS += slice_random_hot_seed164
slice_random_hot_seed164.build := slice_init
slice_random_hot_seed164.args := +test=random +seed=164 +cycles=150000 +resets=2 +sets=3 +tags=12 +verilator+seed+164
