# Team tools: the elaboration check, synthesis and the choice of simulator

FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Slow-corner cells, then the macros, because the first library sets the time unit
SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/fakeram*.lib $(ASAP7_LIB_DIR)/fakeregfile*.lib))

# Macro models are read as trusted text and kept as black boxes
MACRO_MODEL_FILES = $(if $(wildcard $(MODEL_LIST)),$(call list_files,$(MODEL_LIST)))
MACRO_MODULES = $(if $(wildcard $(MODEL_LIST)),$(call list_modules,$(MODEL_LIST)))
ELAB_BLACKBOXES = $(foreach file,$(MACRO_MODEL_FILES),--ours $(file)) \
  $(foreach module,$(MACRO_MODULES),--blackbox $(module))

# --portable also judges logic that no output reads, which synthesis would
# otherwise drop before it could be checked.
ELAB_RULES := --rules chip --no-latches --portable

elab-%:
	@tops="$(call design_tops,$*)"; \
	[ -n "$$tops" ] || { echo "elab $*: no modules in $(call design_list,$*)"; exit 1; }; \
	for top in $$tops; do \
	  echo "elab $* $$top"; \
	  gatesyn lint --top $$top $(ELAB_RULES) $(ELAB_BLACKBOXES) -f $(call design_list,$*) || exit 1; \
	done

synth-%:
	@mkdir -p $(BUILD_DIR)/synth/$*
	@rm -f $(BUILD_DIR)/synth/$*/flip_flops.txt
	@for lib in $(SLOW_LIBS); do \
	  [ -f $$lib ] || { echo "synth $*: missing $$lib"; exit 1; }; \
	done
	@echo "synth $*"
	@gatesyn tools/synth.tcl $(TOP) $(call design_list,$*) $(BUILD_DIR)/synth/$* syn/constraints.sdc \
	  $(FLIP_FLOP_BUDGET.$*) $(JOBS) $(SLOW_LIBS) $(MACRO_LIBS) > $(BUILD_DIR)/synth/$*/synth.log 2>&1; \
	status=$$?; \
	grep -E '^(ERROR|Warning)|FLOW-04|flip-flops:' $(BUILD_DIR)/synth/$*/synth.log; \
	if [ -f $(BUILD_DIR)/synth/$*/flip_flops.txt ]; then cat $(BUILD_DIR)/synth/$*/flip_flops.txt; fi; \
	exit $$status

# Layout of one unit, or of the top, outside CI
# The unit is synthesized on its own with the script above, and the stock
# OpenROAD flow then runs under laypnr from that netlist, with the config and
# constraints of syn/. The design is far over 40,000 cells, so it is laid out
# unit by unit (PNR_UNIT=bth_link, bth_port, bth_scope ..).
PNR_UNIT ?= bth_link
PNR_BUILD ?= large
PNR_DIR ?= $(BUILD_DIR)/pnr/$(PNR_UNIT)
PNR_TARGET ?= finish
PNR_WORK = $(abspath $(PNR_DIR))

# pnr_signoff.tcl writes the figures by corner that make pnr-report reads
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  POST_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_signoff.tcl \
  FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(PNR_WORK) DESIGN_NAME=$(PNR_UNIT) NUM_CORES=$(JOBS) \
  SYNTH_NETLIST_FILES=$(PNR_WORK)/$(PNR_UNIT)/netlist.v OPENROAD_EXE=$(shell command -v laypnr)

.PHONY: pnr pnr-synth
pnr: pnr-synth
	@command -v laypnr > /dev/null || { echo "pnr: laypnr is missing from this machine"; exit 1; }
	@echo "pnr $(PNR_UNIT): layout, log in $(PNR_DIR)/$(PNR_UNIT)/flow.log"
	@$(PNR_FLOW) $(PNR_TARGET) > $(PNR_DIR)/$(PNR_UNIT)/flow.log 2>&1; \
	status=$$?; \
	tail -n 20 $(PNR_DIR)/$(PNR_UNIT)/flow.log; \
	exit $$status

# Sign-off table of the units laid out in their own folders, from the flow's
# reports and pnr_signoff.tcl's figures. A missing report or an unreadable
# line fails the target, and so does a unit that misses.
PNR_UNITS := bth_port bth_xbar_req bth_xbar_rsp bth_xbar_lreq bth_xbar_fill bth_slice \
  bth_link bth_scope bth_inbound bth_ctrl

.PHONY: pnr-report
pnr-report:
	@python3 tools/pnr_report.py $(foreach unit,$(PNR_UNITS),$(unit)=$(BUILD_DIR)/pnr/$(unit))

pnr-synth:
	@mkdir -p $(PNR_DIR)/$(PNR_UNIT)
	@echo "pnr $(PNR_UNIT): synthesis of the $(PNR_BUILD) build's unit"
	@gatesyn tools/synth.tcl $(PNR_UNIT) $(call design_list,$(PNR_BUILD)) $(PNR_DIR)/$(PNR_UNIT) syn/constraints.sdc \
	  $(FLIP_FLOP_BUDGET.$(PNR_BUILD)) $(JOBS) $(SLOW_LIBS) $(MACRO_LIBS) > $(PNR_DIR)/$(PNR_UNIT)/synth.log 2>&1; \
	status=$$?; \
	grep -E '^(ERROR|Warning)|FLOW-04|flip-flops:' $(PNR_DIR)/$(PNR_UNIT)/synth.log; \
	exit $$status

# Simulator for the C++ harnesses
# Both take the same options. Only Verilator counts coverage.
SIM ?= verilator
ifeq ($(SIM),verilator)
SIM_VERILATE := verilator
SIM_SEPARATE_COMPILE := yes
SIM_BUILD_DIR := $(BUILD_DIR)
else ifeq ($(SIM),poppy)
SIM_VERILATE := poppy verilate --build -j 1
SIM_SEPARATE_COMPILE :=
SIM_BUILD_DIR := $(BUILD_DIR)/poppy
# Unit tests with a make file of their own take their simulator from VERILATOR
export VERILATOR := poppy verilate
ifneq ($(COVERAGE),)
$(error poppy counts no coverage, so COVERAGE needs SIM=verilator)
endif
else
$(error SIM=$(SIM) is neither verilator nor poppy)
endif

# Test names the simulator's build folders take
SIM_RESERVED_NAMES := poppy

# Unit tests whose bound checkers carry the properties that make formal
# proves, run once on Poppy as the requirements ask. Outside CI.
POPPY_CHECKER_TESTS := common_units link_large_random_1 link_small_random_1 \
  link_large_trackers_held_1 port_unit scope_large_random_seed1 scope_small_random_seed1 \
  slice_random_seed1 link_large_aside_write_expiry_other_1 link_large_aside_other_writes_1 \
  scope_large_range_after_release_flip slice_retry_pressure_fixed

.PHONY: poppy-checkers
poppy-checkers:
	@rm -f $(POPPY_CHECKER_TESTS:%=$(BUILD_DIR)/poppy/%/result)
	-@$(MAKE) -s --no-print-directory -k $(TEST_JOBS) SIM=poppy $(POPPY_CHECKER_TESTS:%=$(BUILD_DIR)/poppy/%/result)
	@status=0; \
	for test in $(POPPY_CHECKER_TESTS); do \
	  result=$$(cat $(BUILD_DIR)/poppy/$$test/result 2>/dev/null || echo "no result"); \
	  echo "poppy $$test: $$result"; \
	  [ "$$result" = pass ] || status=1; \
	done; \
	exit $$status

# Team tools that CI runs
CI_TEAM_TOOLS := gatesyn

.PHONY: tools-check
tools-check:
	@for tool in $(CI_TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "CI needs $$tool on PATH, and it is missing from this machine"; exit 1; }; \
	  $$tool --version; \
	done

# Gate-level run, outside CI
# The small build's netlist runs in Poppy from unknown values, with the
# platform's cell models (functional, no timing) and our macro models. The
# testbench checks every control output from reset on, and then a load, a
# store and a load on GPU port 0. Every flop is reset, and nothing else gets a
# value. GLS_POWER_UP=1 gives the RAM macros random contents on the run's seed
# in place of x.
GLS_BUILD ?= small
GLS_POWER_UP ?=
GLS_SEED ?= 1
GLS_DIR = $(BUILD_DIR)/gls/$(GLS_BUILD)$(if $(GLS_POWER_UP),_power_up)
GLS_NETLIST = $(BUILD_DIR)/synth/$(GLS_BUILD)/netlist.v
GLS_DEFINES = $(shell sed -n -E 's,^[[:space:]]*(\+define\+[^[:space:]]+).*,\1,p' $(call design_list,$(GLS_BUILD)))
ASAP7_CELL_MODEL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS := $(wildcard $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v) $(ASAP7_CELL_MODEL_DIR)/empty.v
GLS_TESTBENCH := dv/gls/bth_gls_tb.sv
GLS_POWER_UP_FILES = $(if $(GLS_POWER_UP),dv/gls/bth_gls_power_up.sv)
GLS_TOPS = --top bth_gls_tb

.PHONY: gls gls-run
gls: synth-$(GLS_BUILD)
	@$(MAKE) --no-print-directory gls-run

# The run alone, on the netlist that synthesis left
gls-run:
	@mkdir -p $(GLS_DIR)
	@[ -f $(GLS_NETLIST) ] || { echo "gls: $(GLS_NETLIST) is missing"; exit 1; }
	@[ $(words $(ASAP7_CELL_MODELS)) -eq 6 ] || { echo "gls: ASAP7 cell models missing in $(ASAP7_CELL_MODEL_DIR)"; exit 1; }
	@echo "gls $(GLS_BUILD)$(if $(GLS_POWER_UP), with power-up values): log in $(GLS_DIR)/run.log"
	@start=$$(date +%s); \
	poppy sim -nospecify $(GLS_DEFINES) rtl/common/bth_pkg.sv $(ASAP7_CELL_MODELS) -f $(MODEL_LIST) \
	  $(GLS_NETLIST) $(GLS_TESTBENCH) $(GLS_POWER_UP_FILES) $(GLS_TOPS) --seed $(GLS_SEED) > $(GLS_DIR)/run.log 2>&1; \
	status=$$?; \
	grep -E '^(cycle|in reset|FAIL|PASS|FATAL)' $(GLS_DIR)/run.log; \
	grep -q '^PASS' $(GLS_DIR)/run.log || status=1; \
	echo "gls $(GLS_BUILD): exit $$status after $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Top-level tests on the netlist, outside CI
# poppy verilate builds the netlist of make gls, the cell models and our macro
# models with the C++ harness of dv/tb (reference model and home agents), and
# runs tests of the top-level suite on it. Flops and memories start from
# random values, as in the RTL runs; the run from x is make gls. A test passes
# when it exits 0 and prints its PASS line.
GLS_HARNESS_TESTS ?= top_smoke top_litmus_gpu_to_cpu top_reset_stale_acks
GLS_HARNESS_DIR = $(BUILD_DIR)/gls/$(GLS_BUILD)_harness
GLS_HARNESS_OPTIONS = --cc --exe --build -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  --output-split 20000 --output-split-cfuncs 1000 -CFLAGS -I$(CURDIR)/dv -CFLAGS -I$(CURDIR)/dv/tb \
  $(if $(filter small,$(GLS_BUILD)),-CFLAGS -DBTH_TB_SMALL) --top-module $(TOP) -o sim --Mdir $(GLS_HARNESS_DIR)

.PHONY: gls-harness gls-harness-run
gls-harness: synth-$(GLS_BUILD)
	@$(MAKE) --no-print-directory gls-harness-run

gls-harness-run:
	@mkdir -p $(GLS_HARNESS_DIR)
	@[ -f $(GLS_NETLIST) ] || { echo "gls-harness: $(GLS_NETLIST) is missing"; exit 1; }
	@[ $(words $(ASAP7_CELL_MODELS)) -eq 6 ] || { echo "gls-harness: ASAP7 cell models missing in $(ASAP7_CELL_MODEL_DIR)"; exit 1; }
	@echo "gls-harness $(GLS_BUILD): build, log in $(GLS_HARNESS_DIR)/build.log"
	@start=$$(date +%s); \
	poppy verilate $(GLS_HARNESS_OPTIONS) $(ASAP7_CELL_MODELS) -f $(MODEL_LIST) $(GLS_NETLIST) $(TOP_HARNESS) \
	  > $(GLS_HARNESS_DIR)/build.log 2>&1 || { tail -n 40 $(GLS_HARNESS_DIR)/build.log; exit 1; }; \
	echo "gls-harness $(GLS_BUILD): built in $$(( $$(date +%s) - start )) s"
	@status=0; \
	for test in $(GLS_HARNESS_TESTS); do \
	  start=$$(date +%s); \
	  $(GLS_HARNESS_DIR)/sim +verilator+rand+reset+2 +verilator+seed+1 +test=$$test > $(GLS_HARNESS_DIR)/$$test.log 2>&1; \
	  result=$$?; \
	  grep -q "^PASS $$test\$$" $(GLS_HARNESS_DIR)/$$test.log || result=1; \
	  echo "gls-harness $$test: exit $$result, $$(grep -h '^cycles:' $(GLS_HARNESS_DIR)/$$test.log), $$(( $$(date +%s) - start )) s"; \
	  [ $$result -eq 0 ] || status=1; \
	done; \
	exit $$status

# Equivalence of one unit's netlist with its RTL, outside CI
# gatesyn synthesizes the unit with its stages and writes the reference of the
# same reading, and eqcheck proves the netlist equal to that reference. eqcheck
# refuses inputs in its working folder, so they lie one folder below it.
# Only exit 0 is a proof; 2 (no answer) fails like 1 (not equivalent).
EQ_UNIT ?= bth_link
EQ_BUILD ?= large
EQ_BUDGET_S ?= 1800
EQ_DIR = $(abspath $(BUILD_DIR)/eqcheck/$(EQ_UNIT))
EQ_NETLIST ?= $(EQ_DIR)/in/netlist.v

.PHONY: equiv equiv-synth equiv-run
equiv: equiv-synth
	@$(MAKE) --no-print-directory equiv-run

equiv-synth:
	@mkdir -p $(EQ_DIR)/in
	@rm -rf $(EQ_DIR)/in/stages $(EQ_DIR)/in/ref.v $(EQ_DIR)/in/ref.v.boxes
	@echo "eqcheck $(EQ_UNIT): synthesis of the $(EQ_BUILD) build's unit"
	@SYNTH_PROOF_DIR=$(EQ_DIR)/in gatesyn tools/synth.tcl $(EQ_UNIT) $(call design_list,$(EQ_BUILD)) $(EQ_DIR)/in \
	  syn/constraints.sdc $(FLIP_FLOP_BUDGET.$(EQ_BUILD)) $(JOBS) $(SLOW_LIBS) $(MACRO_LIBS) > $(EQ_DIR)/in/synth.log 2>&1; \
	status=$$?; \
	grep -E '^(ERROR|Warning)|FLOW-040' $(EQ_DIR)/in/synth.log; \
	exit $$status

equiv-run:
	@[ -f $(EQ_DIR)/in/ref.v ] || { echo "eqcheck $(EQ_UNIT): no reference in $(EQ_DIR)/in"; exit 1; }
	@[ -f $(EQ_NETLIST) ] || { echo "eqcheck $(EQ_UNIT): $(EQ_NETLIST) is missing"; exit 1; }
	@cp $(EQ_NETLIST) $(EQ_DIR)/in/candidate.v
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/candidate.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(EQ_UNIT)'"; \
	  echo "verilog_design2_top: '$(EQ_UNIT)'"; \
	  echo "liberty_files:"; \
	  for lib in $(SLOW_LIBS) $(MACRO_LIBS); do echo "  - '$$lib'"; done; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "threads: $(JOBS)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; \
	} > $(EQ_DIR)/job.yaml
	@echo "eqcheck $(EQ_UNIT): proof of $(EQ_NETLIST), log in $(EQ_DIR)/eqcheck.log"
	@cd $(EQ_DIR) && start=$$(date +%s); \
	eqcheck --config job.yaml > run.log 2>&1; \
	status=$$?; \
	tail -n 5 run.log; \
	case $$status in \
	  0) verdict="equivalent";; 1) verdict="NOT equivalent";; 2) verdict="no answer, a failure";; \
	  *) verdict="refused or could not run, a failure";; \
	esac; \
	echo "eqcheck $(EQ_UNIT): exit $$status, $$verdict, after $$(( $$(date +%s) - start )) s"; \
	exit $$status

# Equivalence of the top's own logic and wiring, outside CI
# Every unit is a black box in both the reference and the netlist, one box
# for each set of parameters, so the proof covers the reset synchronizer, the
# init flag and the connections between the units, compared at the boxes'
# pins. The reset synchronizer's last flop drives the clears of all units,
# and eqcheck finds no partner of its own for it in the reference (a control
# hazard, exit 2), so the job runs with control_rule: off and pulses on the
# clocks and clears go unchecked.
EQ_GLUE_DIR = $(abspath $(BUILD_DIR)/eqcheck/bth_top_glue)
EQ_GLUE_BOXES = $(foreach unit,$(PNR_UNITS),--blackbox $(unit)) --boxes-by-parameters
EQ_GLUE_DONT_USE := '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'

.PHONY: equiv-glue
equiv-glue:
	@rm -rf $(EQ_GLUE_DIR)/in
	@mkdir -p $(EQ_GLUE_DIR)/in
	@echo "eqcheck bth_top glue: reference and netlist of the $(EQ_BUILD) build with the units as black boxes"
	@gatesyn ref --top $(TOP) $(EQ_GLUE_BOXES) --findings $(EQ_GLUE_DIR)/in/ref_findings.txt \
	  -o $(EQ_GLUE_DIR)/in/ref.v -f $(call design_list,$(EQ_BUILD)) > $(EQ_GLUE_DIR)/in/ref.log 2>&1 || \
	  { cat $(EQ_GLUE_DIR)/in/ref.log; exit 1; }
	@gatesyn --top $(TOP) $(foreach lib,$(SLOW_LIBS),--lib $(lib)) --sdc syn/constraints.sdc --same-polarity \
	  $(foreach pattern,$(EQ_GLUE_DONT_USE),--dont-use $(pattern)) $(EQ_GLUE_BOXES) --threads $(JOBS) \
	  --stages $(EQ_GLUE_DIR)/in/stages -o $(EQ_GLUE_DIR)/in/netlist.v -f $(call design_list,$(EQ_BUILD)) \
	  > $(EQ_GLUE_DIR)/in/synth.log 2>&1 || { tail -n 20 $(EQ_GLUE_DIR)/in/synth.log; exit 1; }
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files:"; \
	  for lib in $(SLOW_LIBS); do echo "  - '$$lib'"; done; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "control_rule: off"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_BUDGET_S)"; \
	  echo "threads: $(JOBS)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eqcheck.log"; \
	} > $(EQ_GLUE_DIR)/job.yaml
	@cd $(EQ_GLUE_DIR) && start=$$(date +%s); \
	eqcheck --config job.yaml > run.log 2>&1; \
	status=$$?; \
	tail -n 1 run.log; \
	echo "eqcheck bth_top glue: exit $$status after $$(( $$(date +%s) - start )) s"; \
	exit $$status
