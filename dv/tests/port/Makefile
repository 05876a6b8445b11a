# Port adapter and port-side crossbar unit tests, runnable on their own:
#   make -C dv/tests/port test          every mode and seed, large build
#   make -C dv/tests/port test-small    the same on the small build
#   make -C dv/tests/port lint

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/port/test
SEEDS ?= 1 2 3 4
TRANSFERS ?= 4000
VERILATOR ?= verilator
SLANG ?= slang

TEST_DIR := dv/tests/port
RTL_LIST := rtl/common/bth_pkg.sv -f rtl/common/common.f -f rtl/common/macro_models.f -f rtl/port/port.f
# The common checkers and the port's own, without those of other units
PORT_CHECKERS := rtl/checkers/bth_port_chk.sv rtl/checkers/bth_port_slots_chk.sv \
  rtl/checkers/bth_port_order_chk.sv rtl/checkers/bth_port_bind.sv
CHECKER_FILES := rtl/checkers/bth_handshake_chk.sv rtl/checkers/bth_fifo_chk.sv \
  rtl/checkers/bth_rr_arb_chk.sv rtl/checkers/bth_common_bind.sv $(PORT_CHECKERS)
CHECKER_LIST = $(CHECKER_FILES)
LIST_FILES := rtl/common/common.f rtl/common/macro_models.f rtl/port/port.f
SOURCES = $(shell cd $(ROOT) && cat $(LIST_FILES)) rtl/common/bth_pkg.sv $(CHECKER_FILES) \
          $(TEST_DIR)/tb_port.sv $(TEST_DIR)/test_port.cpp
VERILATOR_FLAGS := --cc --exe --build -j 3 --assert -Wall \
  --x-assign unique --x-initial unique -CFLAGS -O1

XBAR_LIST := rtl/common/bth_pkg.sv -f rtl/common/common.f rtl/xbar/bth_xbar_req.sv rtl/xbar/bth_xbar_rsp.sv
XBAR_CHECKERS := rtl/checkers/bth_handshake_chk.sv rtl/checkers/bth_rr_arb_chk.sv \
  rtl/checkers/bth_xbar_req_chk.sv rtl/checkers/bth_xbar_rsp_chk.sv rtl/checkers/bth_xbar_port_bind.sv
XBAR_SOURCES = $(shell cd $(ROOT) && cat rtl/common/common.f) rtl/common/bth_pkg.sv \
  rtl/xbar/bth_xbar_req.sv rtl/xbar/bth_xbar_rsp.sv $(XBAR_CHECKERS) $(TEST_DIR)/tb_xbar.sv \
  $(TEST_DIR)/test_xbar.cpp

.PHONY: test test-small lint clean

define run_modes
	@cd $(ROOT) && status=0; \
	for seed in $(SEEDS); do \
	  $(1) +seed=$$seed +mode=random +transfers=$(TRANSFERS) +verilator+rand+reset+2 \
	    +verilator+seed+$$seed || status=1; \
	  $(1) +seed=$$seed +mode=reset +verilator+rand+reset+2 +verilator+seed+$$seed || status=1; \
	  $(1) +seed=$$seed +mode=order +verilator+rand+reset+2 +verilator+seed+$$seed || status=1; \
	done; \
	$(1) +seed=1 +mode=latency || status=1; \
	$(1) +seed=1 +mode=throughput || status=1; \
	for seed in $(SEEDS); do \
	  $(2) +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || status=1; \
	done; \
	exit $$status
endef

test: $(BUILD)/large/Vtb_port $(BUILD)/large/Vtb_xbar
	$(call run_modes,$(BUILD)/large/Vtb_port,$(BUILD)/large/Vtb_xbar)

test-small: $(BUILD)/small/Vtb_port $(BUILD)/small/Vtb_xbar
	$(call run_modes,$(BUILD)/small/Vtb_port,$(BUILD)/small/Vtb_xbar)

$(BUILD)/large/Vtb_xbar: $(addprefix $(ROOT)/,$(XBAR_SOURCES)) $(ROOT)/$(TEST_DIR)/Makefile
	mkdir -p $(@D)/xbar
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) $(XBAR_LIST) $(XBAR_CHECKERS) \
	  $(TEST_DIR)/tb_xbar.sv $(TEST_DIR)/test_xbar.cpp --top-module tb_xbar -Mdir $(@D)/xbar -o ../Vtb_xbar \
	  > $(@D)/xbar/build.log 2>&1 || { tail -n 40 $(@D)/xbar/build.log; exit 1; }

$(BUILD)/small/Vtb_xbar: $(addprefix $(ROOT)/,$(XBAR_SOURCES)) $(ROOT)/$(TEST_DIR)/Makefile
	mkdir -p $(@D)/xbar
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) +define+BTH_SMALL -CFLAGS -DTB_SMALL $(XBAR_LIST) \
	  $(XBAR_CHECKERS) $(TEST_DIR)/tb_xbar.sv $(TEST_DIR)/test_xbar.cpp --top-module tb_xbar \
	  -Mdir $(@D)/xbar -o ../Vtb_xbar > $(@D)/xbar/build.log 2>&1 || { tail -n 40 $(@D)/xbar/build.log; exit 1; }

$(BUILD)/large/Vtb_port: $(addprefix $(ROOT)/,$(SOURCES)) $(ROOT)/$(TEST_DIR)/Makefile
	mkdir -p $(@D)
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) $(RTL_LIST) $(CHECKER_LIST) \
	  $(TEST_DIR)/tb_port.sv $(TEST_DIR)/test_port.cpp --top-module tb_port -Mdir $(@D) -o Vtb_port \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(BUILD)/small/Vtb_port: $(addprefix $(ROOT)/,$(SOURCES)) $(ROOT)/$(TEST_DIR)/Makefile
	mkdir -p $(@D)
	cd $(ROOT) && $(VERILATOR) $(VERILATOR_FLAGS) +define+BTH_SMALL -CFLAGS -DTB_SMALL $(RTL_LIST) \
	  $(CHECKER_LIST) $(TEST_DIR)/tb_port.sv $(TEST_DIR)/test_port.cpp --top-module tb_port \
	  -Mdir $(@D) -o Vtb_port > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

lint:
	@cd $(ROOT) && status=0; \
	for define in "" "+define+BTH_SMALL"; do \
	  $(VERILATOR) --lint-only -Wall $$define $(RTL_LIST) $(CHECKER_LIST) $(TEST_DIR)/tb_port.sv \
	    --top-module tb_port || status=1; \
	  $(SLANG) -q $$define $(RTL_LIST) $(CHECKER_LIST) $(TEST_DIR)/tb_port.sv --top tb_port || status=1; \
	  $(VERILATOR) --lint-only -Wall $$define $(XBAR_LIST) $(XBAR_CHECKERS) $(TEST_DIR)/tb_xbar.sv \
	    --top-module tb_xbar || status=1; \
	  $(SLANG) -q $$define $(XBAR_LIST) $(XBAR_CHECKERS) $(TEST_DIR)/tb_xbar.sv --top tb_xbar || status=1; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
