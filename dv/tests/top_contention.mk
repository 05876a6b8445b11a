# Hot lines and replaced frames beside a release, on both builds
TOP_CONTENTION_TESTS := top_hot_counter top_hot_counter_baseline top_replaced_frame_flush

$(foreach test,$(TOP_CONTENTION_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_CONTENTION_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))
