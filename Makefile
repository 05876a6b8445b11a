# bathurst-ccb: lint, tests and synthesis of the large and small builds

BUILDS := large small
TOP := bth_top
BUILD_DIR := build
JOBS ?= $(shell nproc)

.DEFAULT_GOAL := ci
.PHONY: ci ci-stages ci-mutant-rows ci-mutants lint test coverage elab formal formal-long synth pnr model mutants \
  mutants-ci sweep clean

# The stages of ci share one set of job slots, so that the mutant builds fill
# the cores that the coverage run leaves idle. A failed stage lets the others
# finish and fails the run. Each simulator build deletes its object files
# once linked (see dv/runner.mk), and the mutant runner deletes each copy
# once its outcome and log are kept, so that the run fits on a small disk.
ci:
	@$(MAKE) --no-print-directory -k $(TEST_JOBS) --output-sync=target SIM_DROP_OBJECTS=yes ci-stages

ci-stages: ci-mutant-rows coverage formal lint elab ci-mutants

# File lists
# A build list holds the design as it is synthesized. Lint and simulation add
# the behavioural models of the RAM macros and the bound checkers.
MODEL_LIST := rtl/common/macro_models.f
CHECKER_LIST := rtl/checkers/checkers.f
design_list = rtl/bth_$(1).f
optional_list = $(if $(wildcard $(1)),-f $(1))
sim_sources = -f $(call design_list,$(1)) $(call optional_list,$(MODEL_LIST)) $(call optional_list,$(CHECKER_LIST))
SIM_SOURCES.large := $(call sim_sources,large)
SIM_SOURCES.small := $(call sim_sources,small)

# Nested lists read down to their source files and module names
list_words = $(foreach word,$(shell sed -E -e 's,//.*,,' -e 's,^[[:space:]]*-f[[:space:]]+,@,' $(1)),$(if $(filter @%,$(word)),$(call list_words,$(word:@%=%)),$(word)))
list_files = $(filter %.sv %.v,$(call list_words,$(1)))
list_modules = $(if $(1),$(shell sed -n -E 's/^[[:space:]]*module[[:space:]]+([A-Za-z_][A-Za-z0-9_]*).*/\1/p' $(call list_files,$(1))))

# Tops of a build
# Until bth_top is in a build list, every module of that list is checked as a
# top of its own, so that each unit is linted from its first landing.
design_modules = $(call list_modules,$(call design_list,$(1)))
design_tops = $(or $(filter $(TOP),$(call design_modules,$(1))),$(call design_modules,$(1)))

include tools/tools.mk

# Lint
# Waivers stand in the source beside the line they waive, each with its
# reason: a lint_off comment for Verilator and a pragma diagnostic for slang.
VERILATOR_LINT := verilator --lint-only --quiet -Wall
SLANG_LINT := slang --quiet -Werror --error-limit 0

lint: $(BUILDS:%=lint-%)

lint-%:
	@tops="$(call design_tops,$*)"; \
	[ -n "$$tops" ] || { echo "lint $*: no modules in $(call design_list,$*)"; exit 1; }; \
	for top in $$tops; do \
	  echo "lint $* $$top"; \
	  $(VERILATOR_LINT) --Mdir $(BUILD_DIR)/lint/$* --top-module $$top $(SIM_SOURCES.$*) || exit 1; \
	  $(SLANG_LINT) --top $$top $(SIM_SOURCES.$*) || exit 1; \
	done

# Elaboration and synthesis, by the rules of tools/tools.mk
elab: $(BUILDS:%=elab-%)
synth: $(BUILDS:%=synth-%)

# Port budgets of the unit layouts, outside CI
# Each unit's netlist (make pnr-synth, here or in BUDGET_NETLIST_DIR) is read
# by the timer with the constraints, and at every boundary between two units
# the sender's output delay and the receiver's input delay must add up to at
# least one period. BUDGET_SDC names other constraints to check.
BUDGET_NETLIST_DIR ?= $(BUILD_DIR)/pnr
BUDGET_SDC ?= syn/constraints.sdc
BUDGET_DIR ?= $(BUILD_DIR)/port_budgets

.PHONY: port-budgets
port-budgets:
	@mkdir -p $(BUDGET_DIR)
	@for unit in $(PNR_UNITS); do \
	  netlist=$(BUDGET_NETLIST_DIR)/$$unit/$$unit/netlist.v; \
	  [ -f $$netlist ] || $(MAKE) --no-print-directory pnr-synth PNR_UNIT=$$unit PNR_DIR=$(BUDGET_NETLIST_DIR)/$$unit || exit 1; \
	  LIBERTY_FILES="$(SLOW_LIBS) $(MACRO_LIBS)" NETLIST=$$netlist UNIT=$$unit SDC_FILE=$(BUDGET_SDC) \
	    OUT_FILE=$(BUDGET_DIR)/$$unit.sdc sta -no_init -exit syn/port_delays.tcl > $(BUDGET_DIR)/$$unit.log 2>&1 || \
	    { tail -n 5 $(BUDGET_DIR)/$$unit.log; exit 1; }; \
	done
	@python3 syn/check_port_budgets.py $(foreach unit,$(PNR_UNITS),$(unit)=$(BUDGET_DIR)/$(unit).sdc) > $(BUDGET_DIR)/report.txt; \
	status=$$?; \
	grep -v '^ok' $(BUDGET_DIR)/report.txt; \
	exit $$status

# Reset paths to the top's outputs, outside CI
# In the netlists of the units that drive the top's outputs (as for
# port-budgets), every valid, ready, credit and interrupt output towards the
# system must be timed from rst_n, with the clears timed as the layout times
# them (RESET_ARCS, empty for none). The slack printed is that of the netlist
# before layout, whose reset net has no buffers yet; the layouts time these
# paths for sign-off.
RESET_PATH_UNITS := bth_port bth_link bth_scope bth_ctrl
RESET_PATH_DIR ?= $(BUILD_DIR)/reset_paths
RESET_ARCS ?= syn/reset_arcs.tcl

.PHONY: reset-paths
reset-paths:
	@mkdir -p $(RESET_PATH_DIR)
	@status=0; \
	for unit in $(RESET_PATH_UNITS); do \
	  netlist=$(BUDGET_NETLIST_DIR)/$$unit/$$unit/netlist.v; \
	  [ -f $$netlist ] || $(MAKE) --no-print-directory pnr-synth PNR_UNIT=$$unit PNR_DIR=$(BUDGET_NETLIST_DIR)/$$unit || exit 1; \
	  LIBERTY_FILES="$(SLOW_LIBS) $(MACRO_LIBS)" NETLIST=$$netlist UNIT=$$unit SDC_FILE=$(BUDGET_SDC) RESET_ARCS=$(RESET_ARCS) \
	    OUT_FILE=$(RESET_PATH_DIR)/$$unit.txt sta -no_init -exit syn/reset_paths.tcl > $(RESET_PATH_DIR)/$$unit.log 2>&1 || \
	    { tail -n 5 $(RESET_PATH_DIR)/$$unit.log; exit 1; }; \
	  echo "$$unit:"; sed 's/^/  /' $(RESET_PATH_DIR)/$$unit.txt; \
	  grep -q '^outputs not timed from rst_n: 0$$' $(RESET_PATH_DIR)/$$unit.txt || status=1; \
	done; \
	exit $$status

# Flip-flop budgets
FLIP_FLOP_BUDGET.large := 90000
FLIP_FLOP_BUDGET.small := 45000

# Tests
include dv/runner.mk

# Seed sweep of the random tests, outside CI
include dv/sweep.mk

# Formal proofs
# Each job is a .sby file of dv/formal, with its task after a colon. A job
# passes only when SymbiYosys ends in PASS; a failed, undecided or broken
# proof fails the target.
FORMAL_DIR := dv/formal
FORMAL_JOBS := fifo:flop fifo:ram ram_queue:flop ram_queue:macro rr_arb:four rr_arb:five \
  port_order:bmc port_order:cover port_walk link_track xbar_rsp scope_counter:context \
  scope_counter:shared link_aside:departures link_aside:order \
  mshr:small mshr:frame tag_lookup tag_array tag_arb:retry retry_bound:bound
FORMAL_JOBS += scope_walk:prove scope_walk:bound scope_walk:prove_small scope_walk:bound_small scope_walk:cover
FORMAL_JOBS += link_aside:progress link_aside:reset link_aside:reset_cover link_aside:reset_rows link_aside_two:cover
# Cover runs of the scope engine's long proofs, so that CI sees their harnesses
# still reach a completion of each tracked release, and the release status
# proof's ok case, which closes in under a minute
FORMAL_JOBS += scope_release:cover scope_slots:cover scope_release:status_cover scope_release:status_ok
# Proofs that take minutes, outside CI
FORMAL_LONG_JOBS := mshr:bound scope link_aside:fences
# The scope engine's release groups take abc pdr several minutes per task, and
# its command slots' induction about two minutes on the loaded machine
FORMAL_LONG_JOBS += scope_release:drain scope_release:bound scope_slots:prove
FORMAL_LONG_JOBS += join:prove
FORMAL_LONG_JOBS += scope_release:bound_writes
FORMAL_LONG_JOBS += scope_release:status
FORMAL_LONG_JOBS += link_aside:progress_tight link_aside:behind
FORMAL_LONG_JOBS += link_aside_two:order link_aside_two:fences link_aside_two:rounds link_aside_two:progress
FORMAL_LONG_JOBS += link_aside_two:progress_tight
FORMAL_TIMEOUT := 600
FORMAL_LONG_TIMEOUT := 2400
formal_name = $(subst :,_,$(1))
FORMAL_OUT := $(BUILD_DIR)/formal

formal formal-long: formal_selected = $(if $(filter formal-long,$@),$(FORMAL_LONG_JOBS),$(FORMAL_JOBS))
formal formal-long:
	@rm -f $(foreach job,$(formal_selected),$(FORMAL_OUT)/$(call formal_name,$(job)).result)
	-@$(MAKE) -s --no-print-directory -k $(TEST_JOBS) $(foreach job,$(formal_selected),$(FORMAL_OUT)/$(call formal_name,$(job)).result)
	@status=0; \
	for job in $(formal_selected); do \
	  name=$$(echo $$job | tr : _); \
	  result=$$(cat $(FORMAL_OUT)/$$name.result 2>/dev/null || echo "no result"); \
	  echo "formal $$name: $$result"; \
	  [ "$$result" = PASS ] || status=1; \
	done; \
	exit $$status

define formal_rule
$(FORMAL_OUT)/$(call formal_name,$(1)).result: FORCE
	@mkdir -p $$(@D)
	@(cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(2) sby -f -d $$(abspath $(FORMAL_OUT)/$(call formal_name,$(1))) \
	  $(word 1,$(subst :, ,$(1))).sby $(word 2,$(subst :, ,$(1)))) > $(FORMAL_OUT)/$(call formal_name,$(1)).log 2>&1; \
	status=$$$$?; \
	if [ $$$$status -eq 0 ]; then echo PASS; elif [ $$$$status -eq 124 ]; then echo timeout; \
	else echo "exit $$$$status, $$$$(grep -o 'DONE (.*' $(FORMAL_OUT)/$(call formal_name,$(1)).log | tail -n 1)"; fi > $$@
endef

$(foreach job,$(FORMAL_JOBS),$(eval $(call formal_rule,$(job),$(FORMAL_TIMEOUT))))
$(foreach job,$(FORMAL_LONG_JOBS),$(eval $(call formal_rule,$(job),$(FORMAL_LONG_TIMEOUT))))

# Protocol models, outside CI
model:
	$(MAKE) -C dv/model

# Mutation runs
MUTANT_RUNNER := dv/mutants/run

mutants:
	@if [ -x $(MUTANT_RUNNER) ]; then \
	  ./$(MUTANT_RUNNER); \
	else \
	  echo "mutants: $(MUTANT_RUNNER) is missing or not executable, so no mutant was run"; \
	  exit 1; \
	fi

# Mutation runs of the units whose own tests pass
MUTANT_CI_UNITS := dv/mutants/ci_units

mutants-ci:
	+@./$(MUTANT_RUNNER) --jobs $(JOBS) --units-file $(MUTANT_CI_UNITS)

# Within ci the rows run beside the coverage run and are judged after it. The
# tests named by the rows have then run on this tree with coverage counting,
# so their results serve as the unchanged baseline.
MUTANT_OUTCOMES := $(BUILD_DIR)/mutants/outcomes.tsv

ci-mutant-rows:
	+@./$(MUTANT_RUNNER) --jobs $(JOBS) --units-file $(MUTANT_CI_UNITS) --save $(MUTANT_OUTCOMES)

ci-mutants: ci-mutant-rows coverage
	+@./$(MUTANT_RUNNER) --jobs $(JOBS) --units-file $(MUTANT_CI_UNITS) --load $(MUTANT_OUTCOMES) \
	  --baseline-from $(BUILD_DIR)/coverage

clean:
	rm -rf $(BUILD_DIR)
