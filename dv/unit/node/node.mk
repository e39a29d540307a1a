BUILD ?= build
JOBS ?= 4

NODE_SOURCES := rtl/tu_pkg.sv $(shell cat rtl/cells.f rtl/node_sched.f) dv/unit/node/node_tb.sv
# The second build has fewer groups than ports, so that ports without a group after reset
# exist. Both start from a random state of every variable, fixed by the seed.
NODE_BUILDS := node node-few-groups
NODE_BINARIES := $(foreach build,$(NODE_BUILDS),$(BUILD)/$(build)/Vnode_tb)
NODE_STATE_SEED := 4099
NODE_RUN_FLAGS := +verilator+quiet +verilator+rand+reset+2 +verilator+seed+$(NODE_STATE_SEED)
node_define = $(if $(filter node-few-groups,$(1)),+define+NODE_FEW_GROUPS)

.PHONY: test-node

# The package has struct fields named queue, which Verilator flags as a C++ word.
$(NODE_BINARIES): $(BUILD)/%/Vnode_tb: $(NODE_SOURCES) rtl/node_sched.f dv/unit/node/node.mk
	mkdir -p $(BUILD)/$*
	verilator --binary --timing --assert -O2 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_FLAGS) \
	  -Wno-SYMRSVDWORD --x-initial unique --timescale 1ns/1ps --top-module node_tb $(call node_define,$*) \
	  -Mdir $(BUILD)/$* -o Vnode_tb $(NODE_SOURCES) > $(BUILD)/$*/build.log

# Each build's summary is the last line it prints. A run that ends without it (an
# assertion, the watchdog or a crash) is reported as one failure. A failed case listed
# in dv/tests/known_failing.txt is reported as known failing.
test-node: $(NODE_BINARIES)
	@passed=0; failed=0; unexpected=0; \
	for build in $(NODE_BUILDS); do \
	  dir=$(BUILD)/$$build; status=0; \
	  $$dir/Vnode_tb $(NODE_RUN_FLAGS) $(call coverage_file,$$build) > $$dir/sim.log 2>&1 || status=$$?; \
	  grep -v 'Verilog \$$finish' $$dir/sim.log > $$dir/result.log || true; \
	  cat $$dir/result.log; \
	  line=$$(tail -n 1 $$dir/result.log); \
	  if [ $$status -ne 0 ] || ! echo "$$line" | grep -q '^node: [0-9]* passed, [0-9]* failed$$'; then \
	    echo "node: $$build ended without its summary"; \
	    failed=$$((failed + 1)); unexpected=$$((unexpected + 1)); \
	    continue; \
	  fi; \
	  passed=$$((passed + $$(echo "$$line" | awk '{ print $$2 }'))); \
	  failed=$$((failed + $$(echo "$$line" | awk '{ print $$4 }'))); \
	  for name in $$(sed -n 's/^node: \([a-z0-9_]*\) FAILED with .*/\1/p' $$dir/result.log); do \
	    if awk -v name=$$name '$$1 == name { found = 1 } END { exit !found }' dv/tests/known_failing.txt; then \
	      echo "node: $$name known failing"; \
	    else \
	      unexpected=$$((unexpected + 1)); \
	    fi; \
	  done; \
	done; \
	echo "node: $$passed passed, $$failed failed"; \
	test $$unexpected -eq 0
