# Top-level tests at the limits of the interface, on both builds
TOP_LIMIT_TESTS := top_long_bursts top_set_pin_limit top_atomics_one_bank top_host_read_ids_all_used

$(foreach test,$(TOP_LIMIT_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_LIMIT_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))
