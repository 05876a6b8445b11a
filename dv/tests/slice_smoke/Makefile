# Slice bring-up test, runnable on its own:
#   make -C dv/tests/slice_smoke test
# Variants: large (two-slice build, 16 contexts) and small (one slice, 8).

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/slice/smoke
SEEDS ?= 1 2 3
REQUESTS ?= 3000
VARIANTS ?= small large
VERILATOR ?= verilator

TEST_DIR := dv/tests/slice_smoke
RTL_FILES := rtl/common/bth_pkg.sv -f rtl/common/common.f -f rtl/common/macro_models.f \
             -f rtl/slice/slice.f
# The checkers that bind into the slice
CHECKER_FILES := rtl/checkers/bth_handshake_chk.sv rtl/checkers/bth_fifo_chk.sv \
                 rtl/checkers/bth_rr_arb_chk.sv rtl/checkers/bth_common_bind.sv \
                 rtl/checkers/bth_slice_scan_chk.sv \
                 $(patsubst $(ROOT)/%,%,$(wildcard $(ROOT)/rtl/checkers/bth_slice_[!s]*_chk.sv))
SOURCES := $(shell cd $(ROOT) && cat rtl/common/common.f rtl/common/macro_models.f rtl/slice/slice.f) \
           rtl/common/bth_pkg.sv $(CHECKER_FILES) $(TEST_DIR)/tb_slice_smoke.sv \
           $(TEST_DIR)/test_slice_smoke.cpp

OPTIONS.large :=
OPTIONS.small := +define+BTH_SMALL

SIM_FLAGS := --cc --exe --build -j 0 --assert -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -CFLAGS -O1

binary = $(BUILD)/$(1)/Vtb_slice_smoke

.PHONY: test build clean

test: $(foreach variant,$(VARIANTS),$(call binary,$(variant)))
	@cd $(ROOT) && status=0; \
	for variant in $(VARIANTS); do \
	  for seed in $(SEEDS); do \
	    echo "== $$variant seed $$seed"; \
	    $(BUILD)/$$variant/Vtb_slice_smoke +seed=$$seed +requests=$(REQUESTS) \
	      +verilator+rand+reset+2 +verilator+seed+$$seed || status=1; \
	  done; \
	done; \
	exit $$status

build: $(foreach variant,$(VARIANTS),$(call binary,$(variant)))

define variant_rule
$(call binary,$(1)): $(addprefix $(ROOT)/,$(SOURCES)) $(ROOT)/$(TEST_DIR)/Makefile
	cd $(ROOT) && $(VERILATOR) $(SIM_FLAGS) $(OPTIONS.$(1)) \
	  $(RTL_FILES) $(CHECKER_FILES) $(TEST_DIR)/tb_slice_smoke.sv $(TEST_DIR)/test_slice_smoke.cpp \
	  --top-module tb_slice_smoke -Mdir $(BUILD)/$(1) -o Vtb_slice_smoke
endef
$(foreach variant,$(VARIANTS),$(eval $(call variant_rule,$(variant))))

clean:
	rm -rf $(BUILD)
