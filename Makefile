# Turin-TM build, lint, elaboration and test targets.
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD := build
RESULTS := build/results
TOP_F := rtl/tu_tm.f
JOBS ?= $(shell nproc)

# COVERAGE=1 builds every bench with coverage counters under build/coverage, and each
# run writes its own data file there. make ci takes its coverage from those test runs.
COVERAGE ?= 0
COVERAGE_BUILD := build/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
ifeq ($(COVERAGE),1)
BUILD := $(COVERAGE_BUILD)
COVERAGE_FLAGS := --coverage-line --coverage-user
endif
coverage_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(CURDIR)/$(COVERAGE_DATA)/$(1).dat)

# Benches whose runs are shorter than their C++ compile build without optimization.
QUICK_BUILD := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# CASE=<name> runs one case of a unit bench (make test-class CASE=drr_share).
CASE ?=
case_flag = $(if $(CASE),+CASE=$(CASE))

UNIT_TESTS := test-ram test-qm test-class test-node test-cfg test-port test-admit test-stats test-shaper
TESTS := $(UNIT_TESTS) test-top
TEST_PARALLEL ?= 4  # targets of make test at once
SIGNOFF := formal-qm formal-node formal-fifo formal-batch coverage-report mutants

.PHONY: all ci lint lint-verilator lint-slang elab test signoff stages summary times clean

all: lint elab test

# The tests run first, and the sign-off targets after them, so that the mutant builds
# never share the cores with the test builds. The coverage report follows the tests,
# whose data it reads.
ci:
	rm -rf $(RESULTS)
	mkdir -p $(RESULTS)
	$(call timed,lint) $(MAKE) --no-print-directory lint
	$(call timed,elab) $(MAKE) --no-print-directory elab
	status=0; \
	$(MAKE) --no-print-directory COVERAGE=1 test > $(RESULTS)/test.log 2>&1 || status=1; \
	cat $(RESULTS)/test.log; \
	$(MAKE) --no-print-directory stages STAGES="$(filter-out coverage-report,$(SIGNOFF))" \
	  STAGE_PARALLEL=$(words $(SIGNOFF)) || status=1; \
	$(MAKE) --no-print-directory stages STAGES="$(filter coverage-report,$(SIGNOFF))" || status=1; \
	$(MAKE) --no-print-directory times summary || status=1; \
	exit $$status

# LINT
# Every shipped build: the product top, the layout top, the queue manager at its
# proof size, and the product top with the RAMs tiled onto the ASAP7 macros.
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module tu_tm -f $(TOP_F)
	verilator --lint-only -Wall --top-module tu_tm_layout -f $(TOP_F) syn/tu_tm_layout.sv
	verilator --lint-only -Wall --top-module tu_qm_formal -f rtl/tu_qm_formal.f
	verilator --lint-only -Wall --top-module tu_tm +define+TU_ASAP7_MACROS -f rtl/macros.f -f $(TOP_F)

lint-slang:
	slang --quiet --top tu_tm -f $(TOP_F)
	slang --quiet --top tu_tm_layout -f $(TOP_F) syn/tu_tm_layout.sv
	slang --quiet --top tu_qm_formal -f rtl/tu_qm_formal.f
	slang --quiet --top tu_tm -DTU_ASAP7_MACROS -f rtl/macros.f -f $(TOP_F)

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# STAGES
# Every target runs, STAGE_PARALLEL at a time, with its log in $(RESULTS)/<target>.txt
# and its wall and CPU seconds added to the times table. The logs are shown in list
# order once all have ended, and any failure fails the whole list.
STAGE_PARALLEL ?= 1
STAGE_TIMES = $(RESULTS)/times.log
LONG_TESTS := test-top test-shaper  # started first, as they take longest
timed = /usr/bin/time -a -o $(STAGE_TIMES) -f "$(1) %e %U %S"

test:
	$(if $(filter 1,$(COVERAGE)),rm -rf $(COVERAGE_DATA) && mkdir -p $(COVERAGE_DATA))
	$(MAKE) --no-print-directory stages STAGES="$(TESTS)" STAGE_PARALLEL=$(TEST_PARALLEL)

signoff:
	$(MAKE) --no-print-directory stages STAGES="$(SIGNOFF)"

stages:
	mkdir -p $(RESULTS)
	printf '%s\n' $(foreach stage,$(LONG_TESTS),$(filter $(stage),$(STAGES))) $(filter-out $(LONG_TESTS),$(STAGES)) \
	  | xargs -P $(STAGE_PARALLEL) -I{} sh -c '$(call timed,{}) $(MAKE) --no-print-directory {} \
	    > $(RESULTS)/{}.txt 2>&1; echo $$? > $(RESULTS)/{}.status'
	status=0; for target in $(STAGES); do \
	  cat $(RESULTS)/$$target.txt; [ "$$(cat $(RESULTS)/$$target.status)" = 0 ] || status=1; \
	done; exit $$status

# Wall and CPU minutes of every stage run since the results were cleared
times:
	@awk '{ printf "%-16s %7.1f min wall %7.1f min CPU\n", $$1, $$2 / 60, ($$3 + $$4) / 60 }' $(STAGE_TIMES)

# One closing line from each target's log; a log without one fails the summary.
# A bench that counts its failed cases in the closing line names each known one
# on a line of its own (node: <case> known failing), and only a case listed in
# dv/tests/known_failing.txt is taken off the failures.
summary:
	@for log in $(RESULTS)/*.txt; do \
	  line=$$(grep -E '^[a-z-]+: [0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1 || true); \
	  known=$$(sed -n 's/^[a-z-]*: \([a-z0-9_]*\) known failing$$/\1/p' $$log \
	    | awk 'NR == FNR { listed[$$1] = 1; next } listed[$$1]' dv/tests/known_failing.txt - | wc -l); \
	  if [ -z "$$line" ]; then echo "$$log: no closing line" >&2; echo "missing: 0 passed, 1 failed"; \
	  else echo "$$line" | awk -v known=$$known '{ $$4 = $$4 > known ? $$4 - known : 0; print }'; fi; \
	done | tee $(RESULTS)/all.log
	@awk '{ passed += $$2; failed += $$4 } \
	  END { printf "%d passed, %d failed\n", passed, failed; exit (failed > 0) }' \
	  $(RESULTS)/all.log

clean:
	rm -rf $(BUILD)

include syn/syn.mk
include dv/unit/ram/ram.mk
include dv/unit/qm/qm.mk
include dv/formal/qm/formal.mk
include dv/formal/node/formal.mk
include dv/formal/fifo/formal.mk
include dv/formal/batch/formal.mk
include dv/unit/class/class.mk
include dv/unit/node/node.mk
include dv/unit/cfg/cfg.mk
include dv/unit/port/port.mk
include dv/unit/shaper/shaper.mk
include dv/unit/admit/admit.mk
include dv/unit/stats/stats.mk
include dv/tb/tb.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk

# The longest top-level tests start first, so that they do not set the end of the run.
TOP_LONG_TESTS := shape_idle_wrap meter_idle_wrap shape_rates shape_committed_refill shape_committed \
  admit_throughput
TOP_TESTS := $(foreach test,$(TOP_LONG_TESTS),$(filter $(test),$(TOP_TESTS))) \
  $(filter-out $(TOP_LONG_TESTS),$(TOP_TESTS))
