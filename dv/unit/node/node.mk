BUILD ?= build
JOBS ?= 4

NODE_DIR := $(BUILD)/node
NODE_SOURCES := rtl/tu_pkg.sv $(shell cat rtl/cells.f rtl/node_sched.f) dv/unit/node/node_tb.sv

.PHONY: test-node

# The package has struct fields named queue, which Verilator flags as a C++ word.
$(NODE_DIR)/Vnode_tb: $(NODE_SOURCES) rtl/node_sched.f dv/unit/node/node.mk
	mkdir -p $(NODE_DIR)
	verilator --binary --timing --assert -O2 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_FLAGS) \
	  -Wno-SYMRSVDWORD --timescale 1ns/1ps --top-module node_tb \
	  -Mdir $(NODE_DIR) -o Vnode_tb $(NODE_SOURCES) > $(NODE_DIR)/build.log

# The summary is the last line printed. A run that ends without it (an assertion,
# the watchdog or a crash) is reported as one failure. A failed case listed in
# dv/tests/known_failing.txt is reported as known failing.
test-node: $(NODE_DIR)/Vnode_tb
	@status=0; $(NODE_DIR)/Vnode_tb +verilator+quiet $(call coverage_file,node) > $(NODE_DIR)/sim.log 2>&1 || status=$$?; \
	grep -v 'Verilog \$$finish' $(NODE_DIR)/sim.log > $(NODE_DIR)/result.log || true; \
	cat $(NODE_DIR)/result.log; \
	if [ $$status -ne 0 ] || ! tail -n 1 $(NODE_DIR)/result.log | grep -q '^node: [0-9]* passed, [0-9]* failed$$'; then \
	  echo "node: 0 passed, 1 failed"; exit 1; \
	fi; \
	unexpected=0; \
	for name in $$(sed -n 's/^node: \([a-z0-9_]*\) FAILED with .*/\1/p' $(NODE_DIR)/result.log); do \
	  if awk -v name=$$name '$$1 == name { found = 1 } END { exit !found }' dv/tests/known_failing.txt; then \
	    echo "node: $$name known failing"; \
	  else \
	    unexpected=$$((unexpected + 1)); \
	  fi; \
	done; \
	test $$unexpected -eq 0
