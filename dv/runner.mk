# Test runner, included by the top Makefile
#
# Each area registers its tests in a file of its own, dv/tests/<area>.mk, by
# adding names to TESTS and setting keys on them:
#
#   TESTS += port_burst_split
#   port_burst_split.top     := bth_port           top module of the build
#   port_burst_split.sources := $(SIM_SOURCES.large) dv/port/port_shell.sv
#   port_burst_split.harness := dv/port/burst_split.cpp dv/common/axi_driver.cpp
#   port_burst_split.flags   := -GPortIndex=1      more simulator options
#   port_burst_split.args    := +seed=7            arguments of the run
#   port_burst_split.timeout := 300                seconds, 600 if not set
#
#   TESTS += port_burst_split_seed9
#   port_burst_split_seed9.build := port_burst_split   reuse that build
#   port_burst_split_seed9.args  := +seed=9
#
#   TESTS += ctrl_header_check
#   ctrl_header_check.command := dv/ctrl/check_header   a command instead of a build
#
# A test passes when it exits 0. It runs from the repository root with
# TEST_NAME and TEST_DIR (its own output folder) in the environment. The build
# of a test lands in build/<name>/. A test that is expected to fail for now is
# listed in dv/tests/known_failing.list as its name and the reason.

TEST_REGISTRATIONS ?= $(sort $(wildcard dv/tests/*.mk))
KNOWN_FAILING ?= dv/tests/known_failing.list
TEST_TIMEOUT ?= 600
RESERVED_TEST_NAMES := lint elab synth coverage $(SIM_RESERVED_NAMES)

TESTS :=
EARLY_BUILDS :=
include $(TEST_REGISTRATIONS)

TEST_OUT := $(SIM_BUILD_DIR)$(if $(COVERAGE),/coverage)
ifneq ($(COVERAGE),)
include dv/coverage/coverage.mk
endif
TEST_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
SIM_FLAGS := --cc --exe --assert --output-split 20000 --output-split-cfuncs 1000 --x-assign unique --x-initial unique -Wno-lint -Wno-style \
  -CFLAGS -I$(CURDIR)/dv $(if $(COVERAGE),--coverage-line --coverage-user) $(if $(TRACE),--trace-fst)
# Every run starts from random register and memory contents, on a fixed seed
# that a test can override in its args.
RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+1 \
  $(if $(COVERAGE),+verilator+coverage+file+$(TEST_OUT)/$(1)/coverage.dat)

test_build = $(or $($(1).build),$(1))
SIM_TESTS := $(foreach test,$(TESTS),$(if $($(test).command),,$(test)))
SIM_BUILDS := $(sort $(foreach test,$(SIM_TESTS),$(call test_build,$(test))))

$(if $(filter $(RESERVED_TEST_NAMES),$(TESTS)),$(error these test names are taken by the flow: $(filter $(RESERVED_TEST_NAMES),$(TESTS))))
$(if $(filter-out $(words $(TESTS)),$(words $(sort $(TESTS)))),$(error a test is registered twice))

# One simulator build
# The simulator skips its own step when no source changed, and the compile
# goes through this make, so that every build shares its job slots. With
# SIM_REUSE_FROM set to an unchanged copy of the tree that holds the same
# build, the mutant runner takes over that build's object files wherever the
# source, every header it read and the compile options are the same.
#
# With SIM_DROP_OBJECTS set, the object files, the archive and the
# precompiled headers are deleted once the binary is linked, which make ci
# does to keep its disk use down. Make would then compile every file again,
# so the compile is skipped while the binary is newer than every file that
# the dependency files of its objects name. A change to any of them, the
# harness included, compiles the whole build again.
define sim_build_rule
$(TEST_OUT)/$(1)/sim: FORCE
	@mkdir -p $$(@D)
	@test -n "$($(1).top)" -a -n "$($(1).harness)" || { echo "build $(1): top or harness not set"; exit 1; }
	@echo "build $(1)"
	@$(SIM_VERILATE) $(SIM_FLAGS) $($(1).flags) --top-module $($(1).top) -o sim --Mdir $$(@D) \
	  $($(1).sources) $($(1).harness) > $$(@D)/build.log 2>&1 || { cat $$(@D)/build.log; exit 1; }
ifneq ($(SIM_REUSE_FROM),)
	@python3 dv/mutants/run --reuse-objects $(SIM_REUSE_FROM) $$(@D) >> $$(@D)/build.log 2>&1 || { cat $$(@D)/build.log; exit 1; }
endif
ifneq ($(SIM_SEPARATE_COMPILE),)
	@python3 dv/mutants/run --binary-current $$(@D) >> $$(@D)/build.log 2>&1 || \
	  $(MAKE) --no-print-directory -C $$(@D) -f V$($(1).top).mk OPT_FAST=-O1 OPT_SLOW=-O0 >> $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
ifneq ($(SIM_DROP_OBJECTS),)
	@python3 dv/mutants/run --drop-objects $$(@D) >> $$(@D)/build.log 2>&1 || { cat $$(@D)/build.log; exit 1; }
endif
endif
endef

# One run
# A failed run still writes its result, so that the tally tells it from a
# build that failed and left none. A test run by a command builds in its own
# folder, whose object files SIM_DROP_OBJECTS deletes after the run, as the
# make files of those tests check only the binary against the sources.
define test_run_rule
$(TEST_OUT)/$(1)/result: $(if $($(1).command),FORCE,$(TEST_OUT)/$(call test_build,$(1))/sim)
	@mkdir -p $$(@D)
	@rm -f $$@ $(if $(COVERAGE),$$(@D)/coverage.dat)
	@TEST_NAME=$(1) TEST_DIR=$$(@D) timeout $(or $($(1).timeout),$(TEST_TIMEOUT)) \
	  $(or $($(1).command),$(TEST_OUT)/$(call test_build,$(1))/sim $(call RUN_FLAGS,$(1)) $($(1).args)) \
	  > $$(@D)/run.log 2>&1; \
	status=$$$$?; \
	if [ $$$$status -eq 0 ]; then echo pass; elif [ $$$$status -eq 124 ]; then echo "timeout"; \
	else echo "exit $$$$status"; fi > $$@
ifneq ($(SIM_DROP_OBJECTS),)
	$(if $($(1).command),@find $$(@D) -type f \( -name '*.o' -o -name '*.a' -o -name '*.gch' \) -delete)
endif
endef

$(foreach build,$(SIM_BUILDS),$(eval $(call sim_build_rule,$(build))))
$(foreach test,$(TESTS),$(eval $(call test_run_rule,$(test))))

.PHONY: test test-runs test-builds coverage FORCE
FORCE:

test:
	@rm -f $(TESTS:%=$(TEST_OUT)/%/result)
	-@$(MAKE) -s --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(TEST_JOBS) test-runs
	@sh dv/tally.sh $(KNOWN_FAILING) $(foreach test,$(TESTS),$(test)=$(TEST_OUT)/$(test))

# Builds named in EARLY_BUILDS are started first, because the tests that share
# them wait on the longest compiles of the run
test-runs: $(patsubst %,$(TEST_OUT)/%/sim,$(filter $(SIM_BUILDS),$(EARLY_BUILDS))) $(TESTS:%=$(TEST_OUT)/%/result)

# The build of each test in TEST_NAMES, or - for a test run by a command
test-builds:
	@$(foreach test,$(TEST_NAMES),echo "$(test) $(if $($(test).command),-,$(call test_build,$(test)))";)

# Coverage
# Every test is built with coverage counting in build/coverage/ and run once,
# and the checks of dv/coverage/coverage.mk join the same tally.
coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) COVERAGE=1 test
