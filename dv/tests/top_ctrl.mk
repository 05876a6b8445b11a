# Top-level tests of the control unit, on the shared builds of top.mk

TOP_CTRL_TESTS := \
  top_ctrl_register_map top_ctrl_unaligned_address top_ctrl_release_ctx3 top_ctrl_acquire_ctx5 \
  top_ctrl_release_acquire_all top_ctrl_inv_range top_ctrl_fence top_ctrl_status_codes top_ctrl_queues_full \
  top_ctrl_errors top_ctrl_interrupt top_ctrl_reset top_ctrl_config_traffic top_ctrl_host_window top_ctrl_random_commands top_ctrl_timeout_change top_ctrl_inv_range_failed_write \
  top_ctrl_clear_race top_ctrl_inv_range_fields top_ctrl_release_order_sources top_ctrl_address_map

TOP_CTRL_LARGE_TESTS := $(TOP_CTRL_TESTS) top_ctrl_error_same_cycle

$(foreach test,$(TOP_CTRL_TESTS),$(eval $(call top_test,$(test),top_smoke,$(test))))
$(foreach test,$(TOP_CTRL_LARGE_TESTS),$(eval $(call top_test,$(test)_large,top_smoke_large,$(test))))

# The random commands on another seed, with another random initial state
$(eval $(call top_test,top_ctrl_random_commands_seed2,top_smoke,top_ctrl_random_commands,+seed=2 +verilator+seed+2))
