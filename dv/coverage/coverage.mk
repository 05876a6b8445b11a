# Coverage checks of a run with COVERAGE set, included by dv/runner.mk
#
# They stand in the tally as tests of their own, so that a missed target is
# listed in dv/tests/known_failing.list like a failing test. Each waits for
# every other run, whose counts are merged once.

COVERAGE_CHECKS := coverage_lines coverage_branches coverage_points
COVERAGE_RUNS := $(TESTS)
COVERAGE_MERGED := $(TEST_OUT)/merged/coverage.dat
COVERAGE_INFO := $(TEST_OUT)/merged/coverage.info
COVERAGE_EXCLUSIONS := dv/coverage/exclusions
COVERAGE_FILES := $(filter-out $(call list_files,$(MODEL_LIST)) $(call list_files,$(CHECKER_LIST)), \
  $(sort $(foreach build,$(BUILDS),$(call list_files,$(call design_list,$(build))))))

TESTS += $(COVERAGE_CHECKS)
$(foreach check,$(COVERAGE_CHECKS),$(eval $(check).command = dv/coverage/check $(check:coverage_%=%) \
  $(COVERAGE_MERGED) $(COVERAGE_INFO) $(COVERAGE_EXCLUSIONS) $(COVERAGE_FILES)))
$(COVERAGE_CHECKS:%=$(TEST_OUT)/%/result): $(COVERAGE_INFO)

# A run that wrote no counts, a build that failed among them, is named
$(COVERAGE_INFO): $(COVERAGE_RUNS:%=$(TEST_OUT)/%/result)
	@mkdir -p $(@D)
	@rm -f $@ $(COVERAGE_MERGED)
	@for test in $(COVERAGE_RUNS); do \
	  if [ -f $(TEST_OUT)/$$test/coverage.dat ]; then echo $(TEST_OUT)/$$test/coverage.dat; \
	  else echo "coverage: $$test wrote no counts" >&2; fi; \
	done > $(@D)/runs.txt
	@verilator_coverage --write $(COVERAGE_MERGED) $$(cat $(@D)/runs.txt) > $(@D)/merge.log 2>&1 || { cat $(@D)/merge.log; exit 1; }
	@verilator_coverage --write-info $@ $(COVERAGE_MERGED) >> $(@D)/merge.log 2>&1 || { cat $(@D)/merge.log; exit 1; }
