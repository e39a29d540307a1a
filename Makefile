# Turin-TM build, lint, elaboration and test targets.
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD := build
RESULTS := build/results
TOP_F := rtl/tu_tm.f
JOBS ?= $(shell nproc)

# COVERAGE=1 builds every bench with coverage counters under build/coverage, and each
# run writes its own data file there. make ci takes its coverage from those test runs,
# and make mutants builds its mutants the same way.
# Verilator then leaves its C++ files ungrouped, one object each, so that a mutant
# build compiles only the files its fault changed and takes the rest from the
# compiler cache.
COVERAGE ?= 0
COVERAGE_BUILD := build/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
ifeq ($(COVERAGE),1)
BUILD := $(COVERAGE_BUILD)
COVERAGE_FLAGS := --coverage-line --coverage-user --output-groups 0
endif
coverage_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(CURDIR)/$(COVERAGE_DATA)/$(1).dat)

# Benches whose runs are shorter than their C++ compile build without optimization,
# and those whose runs are far longer build their fast code with -O2, which ran the
# shaper bench a fifth faster than the default -Os and the top-level tests about 4%
# faster for a tenth more compile time.
QUICK_BUILD := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
LONG_RUN_BUILD := -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2

# Every Verilator build goes through one compiler cache when ccache is installed, so
# the mutant builds of make mutants compile only the files their fault changed.
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

# CASE=<name> runs one case of a unit bench (make test-class CASE=drr_share).
CASE ?=
case_flag = $(if $(CASE),+CASE=$(CASE))

UNIT_TESTS := test-ram test-qm test-class test-node test-cfg test-port test-admit test-stats test-shaper test-wheel
TESTS := $(UNIT_TESTS) test-top
TEST_PARALLEL ?= 4  # targets of make test at once
SIGNOFF := formal-qm formal-node formal-fifo formal-batch coverage-report mutants

.PHONY: all ci lint lint-verilator lint-slang elab test build-benches signoff stages summary times clean

all: lint elab test

# CI
# Every bench is built first, with coverage counters, beside lint and elab. The C++ of
# the top-level bench compiles on every core, and the unit benches build side by side.
# The tests, the proofs and the mutants then run side by side on those builds, and the
# coverage report reads the data the tests wrote. Half the cores go to the top-level
# tests, a quarter to the mutants, two to the shaper cases and one each to the other
# targets, so that every run keeps a core to itself and meets its time limit on two
# cores too. The shaper's second core is free once its short cases are done, while the
# three-wheel-wrap case still runs, so where the shaper gets two cores the wheel bench
# takes a stage slot of its own from the start.
CI_BUILDS := build-top build-benches lint elab
CI_STAGES := test-top $(UNIT_TESTS) $(filter-out coverage-report,$(SIGNOFF))
CI_TOP_PARALLEL = $(shell echo $$(( $(JOBS) / 2 > 1 ? $(JOBS) / 2 : 1 )))
CI_MUTANT_JOBS = $(shell echo $$(( $(JOBS) / 4 > 1 ? $(JOBS) / 4 : 1 )))
CI_SHAPER_PARALLEL = $(shell echo $$(( $(JOBS) / 4 > 1 ? 2 : 1 )))
CI_PARALLEL = $(shell echo $$(( $(JOBS) - $(CI_TOP_PARALLEL) - $(CI_MUTANT_JOBS) - 1 + 3 > 2 \
  ? $(JOBS) - $(CI_TOP_PARALLEL) - $(CI_MUTANT_JOBS) - 1 + 3 : 2 )))

ci:
	rm -rf $(RESULTS) $(COVERAGE_DATA)
	mkdir -p $(RESULTS) $(COVERAGE_DATA)
	status=0; \
	$(MAKE) --no-print-directory COVERAGE=1 stages STAGES="$(CI_BUILDS)" STAGE_LOGS=$(RESULTS)/builds \
	  STAGE_PARALLEL=4 || status=1; \
	$(MAKE) --no-print-directory COVERAGE=1 stages STAGES="$(CI_STAGES)" STAGE_PARALLEL=$(CI_PARALLEL) \
	  TOP_PARALLEL=$(CI_TOP_PARALLEL) MUTANT_JOBS=$(CI_MUTANT_JOBS) SHAPER_PARALLEL=$(CI_SHAPER_PARALLEL) || status=1; \
	$(MAKE) --no-print-directory stages STAGES=coverage-report || status=1; \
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
# Every target runs, STAGE_PARALLEL at a time, with its log in $(STAGE_LOGS)/<target>.txt
# and its wall and CPU seconds added to the times table. The logs are shown in list
# order once all have ended, and any failure fails the whole list.
STAGE_PARALLEL ?= 1
STAGE_LOGS ?= $(RESULTS)
STAGE_TIMES = $(RESULTS)/times.log
LONG_TESTS := build-top build-benches test-top test-shaper mutants test-wheel formal-node formal-qm  # started first, longest first
timed = /usr/bin/time -a -o $(STAGE_TIMES) -f "$(1) %e %U %S"

test:
	$(if $(filter 1,$(COVERAGE)),rm -rf $(COVERAGE_DATA) && mkdir -p $(COVERAGE_DATA))
	$(MAKE) --no-print-directory stages STAGES="$(TESTS)" STAGE_PARALLEL=$(TEST_PARALLEL)

signoff:
	$(MAKE) --no-print-directory stages STAGES="$(SIGNOFF)"

stages:
	mkdir -p $(RESULTS) $(STAGE_LOGS)
	printf '%s\n' $(foreach stage,$(LONG_TESTS),$(filter $(stage),$(STAGES))) $(filter-out $(LONG_TESTS),$(STAGES)) \
	  | xargs -P $(STAGE_PARALLEL) -I{} sh -c '$(call timed,{}) $(MAKE) --no-print-directory {} \
	    > $(STAGE_LOGS)/{}.txt 2>&1; echo $$? > $(STAGE_LOGS)/{}.status'
	status=0; for target in $(STAGES); do \
	  cat $(STAGE_LOGS)/$$target.txt; [ "$$(cat $(STAGE_LOGS)/$$target.status)" = 0 ] || status=1; \
	done; exit $$status

# Wall and CPU minutes of every stage run since the results were cleared. time notes
# a failed stage on a line of its own ahead of its figures.
times:
	@awk '!/^Command / { printf "%-16s %7.1f min wall %7.1f min CPU\n", $$1, $$2 / 60, ($$3 + $$4) / 60 }' $(STAGE_TIMES)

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
include dv/unit/wheel/wheel.mk
include dv/unit/admit/admit.mk
include dv/unit/stats/stats.mk
include dv/tb/tb.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk

# Every unit bench binary, as make test builds it. The bench variables come from the
# files included above. The benches build side by side with two compile jobs each,
# because the Verilator run of each one is serial and the C++ of most is small. Two
# build at once even on two cores, so that one compiles while the other verilates.
BENCH_BINARIES = $(CFG_DIR)/Vtb_cfg $(SHAPER_DIR)/Vtb_shaper $(NODE_BINARIES) $(CLASS_DIR)/Vtb_class \
  $(WHEEL_DIR)/Vtb_wheel $(PORT_DIR)/Vtb_port $(ADMIT_DIR)/Vtb_admit \
  $(foreach config,$(QM_CONFIGS),$(QM_BUILD)/$(config)/Vqm_tb) \
  $(foreach size,$(STATS_SIZES),$(STATS_DIR)/$(size)/Vtb_stats) \
  $(foreach mode,$(RAM_MODES),$(RAM_BUILD)/$(mode)/Vram_tb)
BENCH_PARALLEL = $(shell echo $$(( $(JOBS) / 2 > 2 ? $(JOBS) / 2 : 2 )))

build-benches:
	$(MAKE) --no-print-directory -j $(BENCH_PARALLEL) JOBS=2 $(BENCH_BINARIES)

# The longest top-level tests start first, so that they do not set the end of the run.
TOP_LONG_TESTS := shape_idle_wrap meter_idle_wrap shape_committed shape_rates shape_committed_refill \
  shape_strict_bulk admit_throughput batch_atomic_shaper throughput_shaped shape_sibling_group \
  shape_sibling_change shape_rate_change
TOP_TESTS := $(foreach test,$(TOP_LONG_TESTS),$(filter $(test),$(TOP_TESTS))) \
  $(filter-out $(TOP_LONG_TESTS),$(TOP_TESTS))
