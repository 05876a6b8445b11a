# Dirty bitmap and release scan unit test, runnable on its own:
#   make -C dv/tests/scan test
#   make -C dv/tests/scan lint
# Variants: large and small, the two builds.

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/scan
SEEDS ?= 1 2 3 4
CYCLES ?= 200000
VARIANTS ?= large small
VERILATOR ?= verilator
SLANG ?= slang

TEST_DIR := dv/tests/scan
SCAN_FILES := rtl/slice/bth_slice_scan_count.sv rtl/slice/bth_slice_scan_group.sv \
              rtl/slice/bth_slice_scan_issue.sv rtl/slice/bth_slice_scan.sv
RTL_FILES := rtl/common/bth_pkg.sv -f rtl/common/common.f -f rtl/common/macro_models.f $(SCAN_FILES)
# The checkers this unit binds, so that other units' checkers stay out
CHECKER_FILES := rtl/checkers/bth_handshake_chk.sv rtl/checkers/bth_fifo_chk.sv \
                 rtl/checkers/bth_rr_arb_chk.sv rtl/checkers/bth_common_bind.sv \
                 rtl/checkers/bth_slice_scan_chk.sv
SOURCES := $(shell cd $(ROOT) && cat rtl/common/common.f rtl/common/macro_models.f) \
           rtl/common/bth_pkg.sv $(SCAN_FILES) $(CHECKER_FILES) $(TEST_DIR)/tb_scan.sv \
           $(TEST_DIR)/test_scan.cpp

# Build options of each variant
OPTIONS.large :=
OPTIONS.small := +define+BTH_SMALL
SLANG_OPTIONS.large :=
SLANG_OPTIONS.small := -DBTH_SMALL

# Lint is its own target, so the test build leaves lint and style warnings out
SIM_FLAGS := --cc --exe --build -j 0 --assert -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -CFLAGS -O1

binary = $(BUILD)/$(1)/Vtb_scan

.PHONY: test build lint clean

test: $(foreach variant,$(VARIANTS),$(call binary,$(variant)))
	@cd $(ROOT) && status=0; \
	for variant in $(VARIANTS); do \
	  for seed in $(SEEDS); do \
	    echo "== $$variant seed $$seed"; \
	    $(BUILD)/$$variant/Vtb_scan +seed=$$seed +cycles=$(CYCLES) \
	      +verilator+rand+reset+2 +verilator+seed+$$seed || status=1; \
	  done; \
	done; \
	exit $$status

build: $(foreach variant,$(VARIANTS),$(call binary,$(variant)))

define variant_rule
$(call binary,$(1)): $(addprefix $(ROOT)/,$(SOURCES)) $(ROOT)/$(TEST_DIR)/Makefile
	mkdir -p $(BUILD)
	cd $(ROOT) && $(VERILATOR) $(SIM_FLAGS) $(OPTIONS.$(1)) \
	  $(RTL_FILES) $(CHECKER_FILES) $(TEST_DIR)/tb_scan.sv $(TEST_DIR)/test_scan.cpp \
	  --top-module tb_scan -Mdir $(BUILD)/$(1) -o Vtb_scan
endef
$(foreach variant,$(VARIANTS),$(eval $(call variant_rule,$(variant))))

# The scan at each variant's parameters, then the test top with the checkers
lint:
	@cd $(ROOT) && status=0; \
	for variant in $(VARIANTS); do \
	  case $$variant in \
	    large) verilator_options="$(OPTIONS.large)"; slang_options="$(SLANG_OPTIONS.large)";; \
	    small) verilator_options="$(OPTIONS.small)"; slang_options="$(SLANG_OPTIONS.small)";; \
	  esac; \
	  echo "lint $$variant"; \
	  $(VERILATOR) --lint-only -Wall $$verilator_options $(RTL_FILES) $(CHECKER_FILES) \
	    --top-module bth_slice_scan -Mdir $(BUILD)/lint || status=1; \
	  $(SLANG) --quiet -Wextra -Werror $$slang_options $(RTL_FILES) $(CHECKER_FILES) \
	    --top bth_slice_scan || status=1; \
	done; \
	$(VERILATOR) --lint-only -Wall $(RTL_FILES) $(CHECKER_FILES) $(TEST_DIR)/tb_scan.sv \
	  --top-module tb_scan -Mdir $(BUILD)/lint || status=1; \
	$(SLANG) --quiet -Wextra -Werror $(RTL_FILES) $(CHECKER_FILES) $(TEST_DIR)/tb_scan.sv \
	  --top tb_scan || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
