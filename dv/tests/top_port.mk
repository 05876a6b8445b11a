# Read-miss throughput under other GPU ID patterns, on the shared top builds
PORT_READ_MISS_TESTS := top_perf_read_miss_random_ids top_perf_read_miss_four_ids top_perf_read_miss_one_id

$(foreach test,$(PORT_READ_MISS_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(PORT_READ_MISS_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))

# With PORT_PROBES set, both top builds carry the occupancy and lifetime
# probes of dv/tests/top/read_miss_probes.sv and the atomic timing probe of
# dv/tests/port/atomic_probe.sv, and the large build also the link probes of
# dv/tests/top/read_miss_link_probes.sv, which print to run.log
ifneq ($(PORT_PROBES),)
top_smoke.sources += dv/tests/top/read_miss_probes.sv dv/tests/port/atomic_probe.sv
top_smoke_large.sources += dv/tests/top/read_miss_probes.sv dv/tests/port/atomic_probe.sv \
  dv/tests/top/read_miss_link_probes.sv
endif

# With FEED_PROBES set, both top builds carry the feed and response-slot
# probes of dv/tests/top/read_miss_feed_probes.sv, which print at the end of
# the run
ifneq ($(FEED_PROBES),)
top_smoke.sources += dv/tests/top/read_miss_feed_probes.sv
top_smoke_large.sources += dv/tests/top/read_miss_feed_probes.sv
endif
