# Latency of system-scope loads and atomics, on both builds
TOP_ATOMIC_LATENCY_TESTS := top_atomic_latency_chains top_atomic_latency_other_lines \
  top_atomic_latency_writes_ahead top_atomic_latency_full_aside top_atomic_latency_same_hash \
  top_atomic_latency_four_hashes top_atomic_latency_busy_link top_atomic_latency_long_home

$(foreach test,$(TOP_ATOMIC_LATENCY_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_ATOMIC_LATENCY_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))
