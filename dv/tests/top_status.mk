# Top-level tests of completion status around slow failed writes, on the shared builds of top.mk

TOP_STATUS_TESTS := top_range_status_after_release top_range_status_after_release_shared \
  top_range_status_after_release_poison top_range_status_after_release_timeout top_shared_failure_reported_once \
  top_shared_failure_reported_once_sweep

$(foreach test,$(TOP_STATUS_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_STATUS_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))
