# Top-level tests of bth_top
#
# One simulator build per size, shared by every test of that size; +test=
# picks the test and +seed= its random stream. A name ending in _large runs
# the test of that name on the large build.

TOP_HARNESS := $(sort $(wildcard dv/tb/*.cpp)) $(sort $(wildcard dv/tests/top/*.cpp))
TOP_FLAGS := -CFLAGS -I$(CURDIR)/dv/tb

TESTS += top_smoke
top_smoke.top := bth_top
top_smoke.sources := $(SIM_SOURCES.small)
top_smoke.harness := $(TOP_HARNESS)
top_smoke.flags := $(TOP_FLAGS) -CFLAGS -DBTH_TB_SMALL
top_smoke.args := +test=top_smoke

TESTS += top_smoke_large
EARLY_BUILDS += top_smoke_large top_smoke
top_smoke_large.top := bth_top
top_smoke_large.sources := $(SIM_SOURCES.large)
top_smoke_large.harness := $(TOP_HARNESS)
top_smoke_large.flags := $(TOP_FLAGS)
top_smoke_large.args := +test=top_smoke

# top_test NAME, BUILD, TEST, EXTRA ARGS
define top_test
TESTS += $(1)
$(1).build := $(2)
$(1).args := +test=$(3) $(4)
endef

TOP_RANDOM_TESTS := \
  top_random_device top_random_mixed top_random_evict top_random_hot top_random_backpressure \
  top_random_w_first top_random_link_errors top_random_lost_answers top_random_reset \
  top_random_large_ids top_random_atomics

TOP_TESTS := \
  top_first_access top_refused_requests top_scope_device_ops $(TOP_RANDOM_TESTS) \
  top_r1_flush_read_order top_r2_sys_atomic_store top_r3_fill_generation_wrap top_r4_release_during_pass \
  top_r5_late_write_answer top_r6_reset_with_answers_pending top_r7_acquires_under_hits top_r8_pending_frame \
  top_r9_sticky_status top_s1_inv_range_evicted top_s2_sys_store_over_dirty top_s3_lost_ack_same_line \
  top_s4_shared_failure top_s5_empty_after_flush \
  top_rewrite_behind_scan top_reset_during_flush top_generation_wrap_partial top_sys_atomic_dirty_line \
  top_poison_during_flush top_link_write_after_read top_litmus_gpu_to_cpu top_litmus_cpu_to_gpu \
  top_spurious_completions top_atomics_directed top_atomics_pending_and_poisoned top_atomics_races \
  top_far_atomic_failed_writeback top_atomics_one_location top_secondary_reads_scrub top_release_skips_clean_groups top_release_shared_groups \
  top_regs_reset_values top_regs_command_release top_regs_error_capture top_regs_drop_count \
  top_perf_hit_latency top_perf_empty_release top_perf_release_busy top_perf_release_busy_mixed top_perf_release_busy_random \
  top_perf_read_miss

# Every top-level test runs on both builds
TOP_SMALL_TESTS := $(TOP_TESTS)
TOP_LARGE_TESTS := $(TOP_TESTS)

$(foreach test,$(TOP_SMALL_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_LARGE_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))

# The random tests again on other seeds, with another random initial state
$(eval $(call top_test,top_random_device_seed2,top_smoke,top_random_device,+seed=2 +verilator+seed+2))
$(eval $(call top_test,top_random_device_seed3,top_smoke,top_random_device,+seed=3 +verilator+seed+3))
$(eval $(call top_test,top_random_mixed_seed2,top_smoke,top_random_mixed,+seed=2 +verilator+seed+7))
$(eval $(call top_test,top_random_backpressure_seed2,top_smoke,top_random_backpressure,+seed=2 +verilator+seed+5))
TOP_SEED2_SMALL := $(filter-out top_random_device top_random_mixed top_random_backpressure,$(TOP_RANDOM_TESTS))
$(foreach test,$(TOP_SEED2_SMALL),$(eval $(call top_test,$(test)_seed2,top_smoke,$(test),+seed=2 +verilator+seed+2)))
$(foreach test,$(TOP_RANDOM_TESTS),$(eval $(call top_test,$(test)_seed2_large,top_smoke_large,$(test),+seed=2 +verilator+seed+2)))

# Later review cases without a test elsewhere, and resets at every phase
TOP_LATER_TESTS := \
  top_t2_sys_atomic_pending_fill top_t5_mass_expiry_one_link top_t6_answer_near_timeout \
  top_t10_device_release_owed_failure top_t11_merged_releases_shared_failure top_t15_status_during_init \
  top_t17_load_after_failed_write top_t18_compare_swap_lanes top_t19_merged_all_releases_earlier_failure top_reset_phases \
  top_reset_stale_acks

$(foreach test,$(TOP_LATER_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_LATER_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))

# Releases accepted while a REL_ACQ's acquire waits for the scrub window
TOP_ORDER_TESTS := top_rel_acq_holds_later_release top_rel_acq_all_holds_other_contexts top_rel_acq_spares_other_context \
  top_rel_acq_all_release_chain

$(foreach test,$(TOP_ORDER_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_ORDER_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))

# Seeds found by the seed sweep (make sweep)
# A poisoned write answered while a REL_ACQ of all contexts was open, reported
# by that REL_ACQ after a later release of the context completed
$(eval $(call top_test,top_random_link_errors_seed3,top_smoke,top_random_link_errors,+seed=3 +verilator+seed+3))
# The same on seed 8, for ctx 6 and a link error
$(eval $(call top_test,top_random_link_errors_seed8,top_smoke,top_random_link_errors,+seed=8 +verilator+seed+8))
# And on seed 23, for ctx 7 and a link error
$(eval $(call top_test,top_random_link_errors_seed23,top_smoke,top_random_link_errors,+seed=23 +verilator+seed+23))
# A link error on the writeback of a store of ctx 3, sent by the pass of an
# open REL_ACQ of all contexts, behind which two releases of ctx 3 completed
$(eval $(call top_test,top_random_link_errors_seed64,top_smoke,top_random_link_errors,+seed=64 +verilator+seed+64))
# The case of seed 64 again, with a REL_ACQ of all contexts open ahead of a
# release of ctx 1
$(eval $(call top_test,top_random_link_errors_seed84,top_smoke,top_random_link_errors,+seed=84 +verilator+seed+84))
# On seed 91 the synchronized reset comes up low with no edge, so the slice's
# stages keep their power-up state until the first clock edge
$(eval $(call top_test,top_random_device_seed91,top_smoke,top_random_device,+seed=91 +verilator+seed+91))
$(eval $(call top_test,top_random_reset_seed91_large,top_smoke_large,top_random_reset,+seed=91 +verilator+seed+91))
# Far atomics of hot lines behind failed, expired and racing writebacks, on
# both builds
TOP_FENCE_TESTS := top_far_atomic_fence_hot top_far_atomic_fence_hot_sparse top_far_atomic_fence_pair_aside \
  top_far_atomic_fence_pair_head

$(foreach test,$(TOP_FENCE_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_FENCE_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))
$(foreach test,top_far_atomic_fence_hot top_far_atomic_fence_hot_sparse,$(eval $(call top_test,$(test)_seed2,top_smoke,$(test),+seed=2 +verilator+seed+2)))
$(foreach test,top_far_atomic_fence_hot top_far_atomic_fence_hot_sparse,$(eval $(call top_test,$(test)_seed2_large,top_smoke_large,$(test),+seed=2 +verilator+seed+2)))
# Poisoned lines fetched again once an acquire has made them stale, on both
# builds
TOP_POISON_TESTS := top_poison_clean_refetch top_poison_partly_dirty_refetch

$(foreach test,$(TOP_POISON_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_POISON_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))
# An empty release and a device-scope operation accepted behind a burst of
# acquire completions, on both builds
TOP_BURST_TESTS := top_empty_release_behind_acquires top_device_op_behind_acquires

$(foreach test,$(TOP_BURST_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_BURST_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))
# Random read misses of one address set that makes a starved retry in slice
# 0 wait past the releases its MSHR was kept for, found by make sweep-retry
$(eval $(call top_test,top_read_miss_retry_bound_seed151_large,top_smoke_large,top_read_miss_retry_bound,+seed=151 +verilator+seed+151))

# Random read misses of address sets 110 and 177 on the large build, whose
# lines split most unevenly among sets 1 to 240: 52% go to one slice and
# 48.5% to one link
$(eval $(call top_test,top_perf_read_miss_hard_sets_large,top_smoke_large,top_perf_read_miss,+seed=110 +sets=1))
$(eval $(call top_test,top_perf_read_miss_hard_sets_2_large,top_smoke_large,top_perf_read_miss,+seed=177 +sets=1))
