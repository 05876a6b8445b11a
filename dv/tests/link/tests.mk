# Link request layer and slice-to-link crossbar unit tests, on both builds
LINK_SOURCES := -f dv/tests/link/link_files.f dv/tests/link/tb_link.sv
LINK_HARNESS := dv/tests/link/test_link.cpp

# Large build: one build, each test a scenario and a seed
LINK_LARGE := random:1 random:2 random:3 timeout:1 timeout:2 mass_expiry:1 reset:1 reset:2 \
  mass_expiry_short:1 mass_expiry_short:2 trackers_held:1 no_reset_ack:1 stale_reset_ack:1 reset_edges:1 same_line:1 reread:1 late_rewrite:1 write_stream:1 write_stream:2 read_stream:1 \
  one_link_expiry:1 one_link_expiry_mixed:1 answer_at_timeout:1 answer_at_timeout:2 repeat_answers:1 error_order:1 \
  aside_ack_sweep:1 aside_fence_race:1 aside_fence_tick:1 aside_fence_pair:1 aside_fence_once:1 aside_full:1 aside_reset:1 aside_expiry:1 aside_chains:1 \
  aside_write_expiry:1 aside_write_expiry_writes:1 aside_write_expiry_other:1 aside_write_expiry_other_slow:1 aside_write_expiry_head:1 aside_write_expiry_both:1 \
  aside_bound_writes:1 aside_bound_behind:1 aside_other_writes:1 key_twin_writes:1 key_order_reads:1 atomic_write_expiry:1
LINK_SMALL := random:1 random:2 timeout:1 reset:1 stale_reset_ack:1 reset_edges:1 same_line:1 late_rewrite:1 write_stream:1 repeat_answers:1 error_order:1 \
  aside_ack_sweep:1 aside_fence_race:1 aside_fence_tick:1 aside_fence_pair:1 aside_fence_once:1 aside_full:1 aside_reset:1 aside_expiry:1 aside_chains:1 \
  aside_write_expiry:1 aside_write_expiry_writes:1 aside_bound_writes:1 aside_bound_behind:1

link_test_name = link_$(1)_$(word 1,$(subst :, ,$(2)))_$(word 2,$(subst :, ,$(2)))

define link_register
TESTS += $(call link_test_name,$(1),$(2))
$(call link_test_name,$(1),$(2)).build := link_$(1)_build
$(call link_test_name,$(1),$(2)).args := +test=$(word 1,$(subst :, ,$(2))) +seed=$(word 2,$(subst :, ,$(2)))
endef

link_large_build.top := tb_link
link_large_build.sources := $(LINK_SOURCES)
link_large_build.harness := $(LINK_HARNESS)
link_small_build.top := tb_link
link_small_build.sources := $(LINK_SOURCES)
link_small_build.harness := $(LINK_HARNESS)
link_small_build.flags := +define+BTH_SMALL -CFLAGS -DTB_SMALL

$(foreach entry,$(LINK_LARGE),$(eval $(call link_register,large,$(entry))))
$(foreach entry,$(LINK_SMALL),$(eval $(call link_register,small,$(entry))))
