# Top-level tests of host access, on the shared builds of top.mk

TOP_HOST_TESTS := \
  top_host_random top_host_read_after_write top_host_read_other_line top_host_outstanding \
  top_host_write_order top_host_errors top_host_reset top_host_stray_answers top_host_stray_reports \
  top_host_lrst_replay top_host_hcmp_stall top_host_with_gpu top_perf_host_throughput

$(foreach test,$(TOP_HOST_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_HOST_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))
$(eval $(call top_test,top_host_random_seed2,top_smoke,top_host_random,+seed=2 +verilator+seed+2))
