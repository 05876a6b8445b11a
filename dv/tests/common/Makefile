# Common library unit tests and lint, runnable on their own:
#   make -C dv/tests/common test
#   make -C dv/tests/common lint

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/common
SEEDS ?= 1 2 3
CYCLES ?= 200000
VERILATOR ?= verilator
SLANG ?= slang

RTL_FILES := -f rtl/common/common.f -f rtl/common/macro_models.f
# Only this library's checkers, because other units append theirs to checkers.f
CHECKER_FILES := rtl/checkers/bth_handshake_chk.sv rtl/checkers/bth_fifo_chk.sv \
                 rtl/checkers/bth_rr_arb_chk.sv rtl/checkers/bth_common_bind.sv
TEST_DIR := dv/tests/common
SOURCES := $(shell cd $(ROOT) && cat rtl/common/common.f rtl/common/macro_models.f) $(CHECKER_FILES) \
           $(TEST_DIR)/tb_common.sv $(TEST_DIR)/test_common.cpp
MODULES := bth_reset_sync bth_ffs bth_rr_arb bth_ram_sp bth_ram_1r1w bth_fifo

BINARY := $(BUILD)/obj/Vtb_common

.PHONY: test lint clean

test: $(BINARY)
	@cd $(ROOT) && status=0; \
	for seed in $(SEEDS); do \
	  $(BINARY) +seed=$$seed +cycles=$(CYCLES) || status=1; \
	done; \
	exit $$status

$(BINARY): $(addprefix $(ROOT)/,$(SOURCES)) $(ROOT)/$(TEST_DIR)/Makefile
	mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) --cc --exe --build -j 0 --assert -Wall \
	  --x-assign unique --x-initial unique \
	  $(RTL_FILES) $(CHECKER_FILES) $(TEST_DIR)/tb_common.sv $(TEST_DIR)/test_common.cpp \
	  --top-module tb_common -Mdir $(BUILD)/obj -o Vtb_common

# Every module at its default parameters, then the test top with the checkers
lint:
	@cd $(ROOT) && status=0; \
	for top in $(MODULES); do \
	  $(VERILATOR) --lint-only -Wall $(RTL_FILES) $(CHECKER_FILES) --top-module $$top || status=1; \
	  $(SLANG) --quiet -Werror $(RTL_FILES) $(CHECKER_FILES) --top $$top || status=1; \
	done; \
	$(VERILATOR) --lint-only -Wall $(RTL_FILES) $(CHECKER_FILES) $(TEST_DIR)/tb_common.sv \
	  --top-module tb_common || status=1; \
	$(SLANG) --quiet -Werror $(RTL_FILES) $(CHECKER_FILES) $(TEST_DIR)/tb_common.sv --top tb_common || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)/obj
