# Hot lines and replaced frames beside a release, on both builds
TOP_CONTENTION_TESTS := top_hot_counter top_hot_counter_baseline top_replaced_frame_flush

$(foreach test,$(TOP_CONTENTION_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_CONTENTION_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))
# Empty releases queued among releases and REL_ACQs of other contexts, on both
# builds. The queued form runs on seed 2, the first seed on which the small
# build shows an empty release over the bound.
$(eval $(call top_test,top_empty_release_burst,top_smoke,top_empty_release_burst))
$(eval $(call top_test,top_empty_release_burst_large,top_smoke_large,top_empty_release_burst))
$(eval $(call top_test,top_empty_release_mixed_queue,top_smoke,top_empty_release_mixed_queue,+seed=2))
$(eval $(call top_test,top_empty_release_mixed_queue_large,top_smoke_large,top_empty_release_mixed_queue,+seed=2))
# A release of 2,048 lines beside a hot counter and read misses, on the large
# build: streams 1 to 4, and streams 5 to 12 in the second form
$(eval $(call top_test,top_release_beside_counter_large,top_smoke_large,top_release_beside_counter))
$(eval $(call top_test,top_release_beside_counter_more_large,top_smoke_large,top_release_beside_counter,+seed=5 +streams=8))
# Empty releases accepted while releases of other contexts wait for system-scope
# stores in flight, once and over store-to-release gaps and distances. Both go
# on past a failed assertion of the design, so that the testbench still judges
# and reports every empty release.
$(eval $(call top_test,top_empty_release_after_stores,top_smoke,top_empty_release_after_stores,+continue_after_assertion))
$(eval $(call top_test,top_empty_release_after_stores_large,top_smoke_large,top_empty_release_after_stores,+continue_after_assertion))
$(eval $(call top_test,top_empty_release_after_stores_sweep,top_smoke,top_empty_release_after_stores_sweep,+continue_after_assertion))
$(eval $(call top_test,top_empty_release_after_stores_sweep_large,top_smoke_large,top_empty_release_after_stores_sweep,+continue_after_assertion))
# Empty releases whose own system-scope stores and atomics, or other contexts'
# writes of shared lines, reach the bridge in the cycles around their
# acceptance, on both builds
TOP_PROBE_TESTS := top_empty_release_store_offset top_empty_release_shared_writes top_empty_release_store_burst \
  top_empty_release_store_queued

$(foreach test,$(TOP_PROBE_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test),+continue_after_assertion)))
$(foreach test,$(TOP_PROBE_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test),+continue_after_assertion)))
# The burst again over 100 rounds with the bound judged where the reference
# model finds a release empty
$(eval $(call top_test,top_empty_release_store_burst_model,top_smoke,top_empty_release_store_burst,+model_only=1 +rounds=100))
$(eval $(call top_test,top_empty_release_store_burst_model_large,top_smoke_large,top_empty_release_store_burst,+model_only=1 +rounds=100))
