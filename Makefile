# Turin-TM build, lint, elaboration and test targets.
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD := build
TOP_F := rtl/tu_tm.f
JOBS ?= $(shell nproc)

UNIT_TESTS := test-ram test-qm test-class test-node test-cfg test-port
TESTS := $(UNIT_TESTS) test-top

.PHONY: all ci lint lint-verilator lint-slang elab test summary clean

all: lint elab test

ci: lint elab test summary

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
test:
	mkdir -p $(BUILD)/results
	status=0; for target in $(TESTS); do \
	  $(MAKE) --no-print-directory $$target 2>&1 | tee $(BUILD)/results/$$target.txt || status=1; \
	done; exit $$status

summary:
	@cat $(BUILD)/results/*.txt > $(BUILD)/results/all.log
	@awk '/: [0-9]+ passed, [0-9]+ failed/ { \
	  for (i = 1; i <= NF; i++) { \
	    if ($$(i+1) ~ /^passed/) p += $$i; \
	    if ($$(i+1) ~ /^failed/) f += $$i } } \
	  END { printf "%d passed, %d failed\n", p, f; exit (f > 0) }' $(BUILD)/results/all.log

clean:
	rm -rf $(BUILD)

-include syn/syn.mk
-include dv/unit/ram/ram.mk
-include dv/unit/qm/qm.mk
-include dv/formal/qm/formal.mk
-include dv/unit/class/class.mk
-include dv/unit/node/node.mk
-include dv/unit/cfg/cfg.mk
-include dv/unit/port/port.mk
-include dv/tb/tb.mk
-include dv/coverage/coverage.mk
