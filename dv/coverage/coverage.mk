# COVERAGE
# The data files come from make test built with COVERAGE=1 (see the Makefile), one
# for each bench run and each top-level test.
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_REPORT := $(COVERAGE_BUILD)/report

COVERAGE_UNIT_RUNS = cfg class $(NODE_BUILDS) port admit wheel $(addprefix shaper-,$(SHAPER_CASES)) $(addprefix qm-,$(QM_CONFIGS)) \
  $(addprefix stats-,$(STATS_SIZES))
# A known-failing test stops early and leaves no data, so coverage takes the
# top-level tests that pass. The known-issues list names the others.
COVERAGE_TOP_TESTS = $(filter-out $(shell awk '{ print $$1 }' dv/tests/known_failing.txt),$(TOP_TESTS))
COVERAGE_RUNS = ram-macros ram-behavioral $(COVERAGE_UNIT_RUNS) $(addprefix top-,$(COVERAGE_TOP_TESTS))
COVERAGE_FILES = $(foreach run,$(COVERAGE_RUNS),$(COVERAGE_DATA)/$(run).dat)

.PHONY: coverage coverage-report

# A failing test stops neither the others nor the report. Its data file is missing
# when it stopped early, and the report counts that as a failure.
coverage:
	-$(MAKE) --no-print-directory COVERAGE=1 test
	$(MAKE) --no-print-directory coverage-report

coverage-report:
	rm -rf $(COVERAGE_REPORT)
	mkdir -p $(COVERAGE_REPORT)
	verilator_coverage --write $(COVERAGE_REPORT)/merged.dat $(wildcard $(COVERAGE_FILES))
	verilator_coverage --annotate $(COVERAGE_REPORT)/annotated $(COVERAGE_REPORT)/merged.dat \
	  > $(COVERAGE_REPORT)/annotate.log
	python3 dv/coverage/summary.py --exclusions $(COVERAGE_EXCLUSIONS) --plan doc/test_plan.rst --units $(TOP_F) \
	  --merged $(COVERAGE_REPORT)/merged.dat $(COVERAGE_FILES) | tee $(COVERAGE_REPORT)/summary.txt
