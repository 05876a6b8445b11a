# Seed sweep of the random tests, outside CI
#
# make sweep runs every random top-level test on both builds over
# SWEEP_TOP_SEEDS seeds and the slice's random tests over SWEEP_SLICE_SEEDS,
# on the simulator builds of the registered tests, and lists every seed whose
# run did not pass with the first error line of its log. Seed N also seeds
# the simulator's random initial state. Runs are ordered seed by seed, so that
# a sweep cut short has given every test about the same number of seeds.
#
# A case is NAME:BUILD:ARGS, with commas for the spaces of ARGS.

SWEEP_TOP_SEEDS ?= 100
SWEEP_SLICE_SEEDS ?= 200
SWEEP_FIRST_SEED ?= 1
SWEEP_OUT := $(BUILD_DIR)/sweep

SWEEP_TOP_TESTS := $(TOP_RANDOM_TESTS) top_ctrl_random_commands top_host_random
SWEEP_TOP_CASES := $(foreach test,$(SWEEP_TOP_TESTS),$(test):top_smoke:+test=$(test) \
  $(test)_large:top_smoke_large:+test=$(test))
SWEEP_SLICE_CASES := \
  slice_random:slice_init:+test=random,+cycles=200000,+resets=3 \
  slice_random_hot:slice_init:+test=random,+cycles=150000,+resets=2,+sets=3,+tags=12 \
  slice1_random:slice1_init:+test=random,+cycles=150000,+resets=2 \
  slice_small_random:slice_small_init:+test=random,+cycles=150000,+resets=2

sweep_field = $(word $(2),$(subst :, ,$(1)))
sweep_name = $(call sweep_field,$(1),1)

# One run of a case, with the seed as the stem. Runs do not depend on their
# build, which sweep makes first, so that make starts them in list order and
# sweep-runs alone resumes a sweep that was stopped.
define sweep_run_rule
$(SWEEP_OUT)/$(call sweep_name,$(1))/%/result:
	@mkdir -p $$(@D)
	@rm -f $$@
	@timeout $(TEST_TIMEOUT) $(TEST_OUT)/$(call sweep_field,$(1),2)/sim +verilator+rand+reset+2 +verilator+seed+$$* \
	  $(subst $(comma), ,$(call sweep_field,$(1),3)) +seed=$$* > $$(@D)/run.log 2>&1; \
	status=$$$$?; \
	if [ $$$$status -eq 0 ]; then echo pass; elif [ $$$$status -eq 124 ]; then echo timeout; \
	else echo "exit $$$$status"; fi > $$@
endef
comma := ,

$(foreach case,$(SWEEP_TOP_CASES) $(SWEEP_SLICE_CASES),$(eval $(call sweep_run_rule,$(case))))

# Seed s of the top-level cases runs beside seeds 2s-1 and 2s of the slice's
SWEEP_RUNS := $(shell awk -v first=$(SWEEP_FIRST_SEED) -v top=$(SWEEP_TOP_SEEDS) -v slice=$(SWEEP_SLICE_SEEDS) \
  -v top_cases="$(foreach case,$(SWEEP_TOP_CASES),$(call sweep_name,$(case)))" \
  -v slice_cases="$(foreach case,$(SWEEP_SLICE_CASES),$(call sweep_name,$(case)))" \
  'BEGIN { n = split(top_cases, t, " "); m = split(slice_cases, c, " "); \
    for (s = 0; s < top || 2 * s < slice; ++s) { \
      if (s < top) for (i = 1; i <= n; ++i) print t[i] "/" first + s; \
      for (k = 2 * s; k < 2 * s + 2 && k < slice; ++k) for (i = 1; i <= m; ++i) print c[i] "/" first + k } }')
SWEEP_CASES ?= $(sort $(foreach case,$(SWEEP_TOP_CASES) $(SWEEP_SLICE_CASES),$(call sweep_name,$(case))))
SWEEP_SELECTED := $(filter $(addsuffix /%,$(SWEEP_CASES)),$(SWEEP_RUNS))

.PHONY: sweep sweep-builds sweep-runs sweep-report

SWEEP_BUILDS := $(sort $(foreach case,$(SWEEP_TOP_CASES) $(SWEEP_SLICE_CASES), \
  $(if $(filter $(addsuffix /%,$(call sweep_name,$(case))),$(SWEEP_SELECTED)),$(call sweep_field,$(case),2))))

sweep:
	@rm -f $(SWEEP_SELECTED:%=$(SWEEP_OUT)/%/result)
	@$(MAKE) -s --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(TEST_JOBS) sweep-builds
	-@$(MAKE) -s --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(TEST_JOBS) sweep-runs
	@$(MAKE) -s --no-print-directory -f $(firstword $(MAKEFILE_LIST)) sweep-report

sweep-builds: $(SWEEP_BUILDS:%=$(TEST_OUT)/%/sim)

sweep-runs: $(SWEEP_SELECTED:%=$(SWEEP_OUT)/%/result)

# A run without a result, or with anything but pass, is a failing seed
sweep-report:
	@sh dv/sweep_report.sh $(SWEEP_OUT) $(SWEEP_SELECTED)

# Performance sweeps, outside CI
#
# make perf-sweep runs the release write-channel measurement over
# PERF_SWEEP_PLACEMENTS random placements and the random read-miss rate over
# PERF_SWEEP_SETS address sets, from seed PERF_SWEEP_FIRST_SEED, on both
# builds. Each run judges its own worst placement or set against the target,
# and the report lists every figure of the four runs.

PERF_SWEEP_PLACEMENTS ?= 16
PERF_SWEEP_SETS ?= 40
PERF_SWEEP_FIRST_SEED ?= 1
PERF_SWEEP_TIMEOUT ?= 3600
PERF_SWEEP_OUT := $(BUILD_DIR)/perf_sweep

PERF_SWEEP_CASES := \
  release_busy_random:top_smoke:+test=top_perf_release_busy_random,+placements=$(PERF_SWEEP_PLACEMENTS) \
  release_busy_random_large:top_smoke_large:+test=top_perf_release_busy_random,+placements=$(PERF_SWEEP_PLACEMENTS) \
  read_miss:top_smoke:+test=top_perf_read_miss,+sets=$(PERF_SWEEP_SETS) \
  read_miss_large:top_smoke_large:+test=top_perf_read_miss,+sets=$(PERF_SWEEP_SETS)
PERF_SWEEP_NAMES := $(foreach case,$(PERF_SWEEP_CASES),$(call sweep_name,$(case)))

define perf_sweep_rule
$(PERF_SWEEP_OUT)/$(call sweep_name,$(1))/result: $(TEST_OUT)/$(call sweep_field,$(1),2)/sim
	@mkdir -p $$(@D)
	@rm -f $$@
	@start=$$$$(date +%s); timeout $(PERF_SWEEP_TIMEOUT) $$< +verilator+rand+reset+2 +verilator+seed+1 \
	  $(subst $(comma), ,$(call sweep_field,$(1),3)) +seed=$(PERF_SWEEP_FIRST_SEED) > $$(@D)/run.log 2>&1; \
	status=$$$$?; \
	echo "wall time: $$$$(( $$$$(date +%s) - start )) s" >> $$(@D)/run.log; \
	if [ $$$$status -eq 0 ]; then echo pass; elif [ $$$$status -eq 124 ]; then echo timeout; \
	else echo "exit $$$$status"; fi > $$@
endef

$(foreach case,$(PERF_SWEEP_CASES),$(eval $(call perf_sweep_rule,$(case))))

.PHONY: perf-sweep perf-sweep-runs perf-sweep-report

perf-sweep:
	@rm -f $(PERF_SWEEP_NAMES:%=$(PERF_SWEEP_OUT)/%/result)
	-@$(MAKE) -s --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(TEST_JOBS) perf-sweep-runs
	@$(MAKE) -s --no-print-directory -f $(firstword $(MAKEFILE_LIST)) perf-sweep-report

perf-sweep-runs: $(PERF_SWEEP_NAMES:%=$(PERF_SWEEP_OUT)/%/result)

# Every placement and set, then the figure and outcome of each run
perf-sweep-report:
	@status=0; for name in $(PERF_SWEEP_NAMES); do \
	  dir=$(PERF_SWEEP_OUT)/$$name; outcome=$$(cat $$dir/result 2>/dev/null || echo "no result"); \
	  echo "$$name: $$outcome"; \
	  grep -E 'placement [0-9]+:|address set [0-9]+:|^figure:|^cycles:|^wall time:' $$dir/run.log 2>/dev/null | sed 's/^/  /'; \
	  [ "$$outcome" = pass ] || status=1; \
	done; exit $$status
