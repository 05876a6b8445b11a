# Link unit tests, runnable on their own:
#   make -C dv/tests/link test          every test of both builds
#   make -C dv/tests/link run TEST=random SEED=3 BUILD_KIND=large
#   make -C dv/tests/link lint

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/link
VERILATOR ?= verilator
SLANG ?= slang
TEST_DIR := dv/tests/link

# Design, macro models and checkers of the unit
RTL_LIST := $(TEST_DIR)/link_files.f
SOURCES := $(shell cd $(ROOT) && sed -E -e 's,//.*,,' $(RTL_LIST)) $(TEST_DIR)/tb_link.sv $(TEST_DIR)/test_link.cpp
DEPENDS := $(addprefix $(ROOT)/,$(filter-out -f %.f,$(SOURCES)) $(TEST_DIR)/link_files.f rtl/common/common.f \
  rtl/common/macro_models.f rtl/link/link.f rtl/xbar/xbar.f $(TEST_DIR)/Makefile)

# Tests of the large build, on fixed seeds; the small build repeats a subset
LARGE_TESTS := random:1 random:2 random:3 timeout:1 timeout:2 mass_expiry:1 reset:1 reset:2 \
  mass_expiry_short:1 mass_expiry_short:2 trackers_held:1 no_reset_ack:1 stale_reset_ack:1 reset_edges:1 same_line:1 reread:1 late_rewrite:1 write_stream:1 write_stream:2 read_stream:1 \
  one_link_expiry:1 one_link_expiry_mixed:1 answer_at_timeout:1 answer_at_timeout:2 error_order:1 \
  aside_ack_sweep:1 aside_fence_race:1 aside_fence_tick:1 aside_fence_once:1 aside_full:1 aside_reset:1 aside_expiry:1 aside_chains:1 \
  aside_write_expiry:1 aside_write_expiry_writes:1 aside_write_expiry_other:1 aside_write_expiry_other_slow:1 aside_write_expiry_head:1 aside_write_expiry_both:1 \
  aside_bound_writes:1 aside_bound_behind:1 aside_other_writes:1 atomic_write_expiry:1
SMALL_TESTS := random:1 random:2 timeout:1 reset:1 stale_reset_ack:1 reset_edges:1 same_line:1 late_rewrite:1 write_stream:1 error_order:1 \
  aside_ack_sweep:1 aside_fence_race:1 aside_fence_tick:1 aside_fence_once:1 aside_full:1 aside_reset:1 aside_expiry:1 aside_chains:1 \
  aside_write_expiry:1 aside_write_expiry_writes:1 aside_bound_writes:1 aside_bound_behind:1

FLAGS.large :=
FLAGS.small := +define+BTH_SMALL -CFLAGS -DTB_SMALL

.PHONY: test run lint clean

binary = $(BUILD)/obj_$(1)/Vtb_link

$(BUILD)/obj_%/Vtb_link: $(DEPENDS)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 0 --assert -Wall -Wno-fatal \
	  --x-assign unique --x-initial unique -CFLAGS -O1 $(FLAGS.$*) \
	  -f $(RTL_LIST) $(TEST_DIR)/tb_link.sv $(TEST_DIR)/test_link.cpp \
	  --top-module tb_link -Mdir $(BUILD)/obj_$* -o Vtb_link > $(BUILD)/build_$*.log 2>&1 \
	  || { tail -n 40 $(BUILD)/build_$*.log; exit 1; }

# Every run starts from random flop and memory contents
run_one = $(call binary,$(1)) +verilator+rand+reset+2 +verilator+seed+$(3) +test=$(2) +seed=$(3)

test: $(call binary,large) $(call binary,small)
	@cd $(ROOT) && status=0; \
	for entry in $(LARGE_TESTS); do \
	  name=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(BUILD)/large_$${name}_$$seed.log; \
	  if $(call binary,large) +verilator+rand+reset+2 +verilator+seed+$$seed +test=$$name +seed=$$seed > $$log 2>&1; \
	  then echo "PASS large $$name seed $$seed"; else echo "FAIL large $$name seed $$seed ($$log)"; status=1; fi; \
	done; \
	for entry in $(SMALL_TESTS); do \
	  name=$${entry%%:*}; seed=$${entry##*:}; \
	  log=$(BUILD)/small_$${name}_$$seed.log; \
	  if $(call binary,small) +verilator+rand+reset+2 +verilator+seed+$$seed +test=$$name +seed=$$seed > $$log 2>&1; \
	  then echo "PASS small $$name seed $$seed"; else echo "FAIL small $$name seed $$seed ($$log)"; status=1; fi; \
	done; \
	exit $$status

TEST ?= random
SEED ?= 1
BUILD_KIND ?= large
run: $(call binary,$(BUILD_KIND))
	cd $(ROOT) && $(call run_one,$(BUILD_KIND),$(TEST),$(SEED))

# Each unit top at its defaults in both builds, then the test top
lint:
	@cd $(ROOT) && status=0; \
	for define in "" "+define+BTH_SMALL"; do \
	  for top in bth_link bth_xbar_lreq bth_xbar_fill bth_ram_queue; do \
	    $(VERILATOR) --lint-only -Wall $$define -f $(RTL_LIST) --top-module $$top || status=1; \
	    $(SLANG) -q $$define -f $(RTL_LIST) --top $$top || status=1; \
	  done; \
	  $(VERILATOR) --lint-only -Wall $$define -f $(RTL_LIST) $(TEST_DIR)/tb_link.sv --top-module tb_link || status=1; \
	  $(SLANG) -q $$define -f $(RTL_LIST) $(TEST_DIR)/tb_link.sv --top tb_link || status=1; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)/obj_large $(BUILD)/obj_small
