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

UNIT_TESTS := test-ram test-qm test-class test-node test-cfg test-port test-admit test-stats test-shaper
TESTS := $(UNIT_TESTS) test-top
SIGNOFF := formal-qm formal-fifo formal-batch coverage-report mutants

.PHONY: all ci lint lint-verilator lint-slang elab test signoff summary clean

all: lint elab test

# The mutant runs build copies of the tree, so signoff runs apart from the coverage build.
ci: lint elab
	$(MAKE) --no-print-directory COVERAGE=1 test
	$(MAKE) --no-print-directory signoff summary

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

# TESTS
# Every target runs, and the first failure fails the whole list at the end.
test signoff:
	mkdir -p $(RESULTS)
	$(if $(filter 1,$(COVERAGE)),rm -rf $(COVERAGE_DATA) && mkdir -p $(COVERAGE_DATA))
	status=0; for target in $(if $(filter test,$@),$(TESTS),$(SIGNOFF)); do \
	  $(MAKE) --no-print-directory $$target 2>&1 | tee $(RESULTS)/$$target.txt || status=1; \
	done; exit $$status

# One closing line from each target's log; a log without one fails the summary.
summary:
	@for log in $(RESULTS)/*.txt; do \
	  line=$$(grep -E '^[a-z-]+: [0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$line" ]; then echo "$$log: no closing line" >&2; echo "missing: 0 passed, 1 failed"; \
	  else echo "$$line"; fi; \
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
