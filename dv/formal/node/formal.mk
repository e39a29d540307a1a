# List engine of the node scheduler at subscriber level, proved at 2 parents and 4 children.
NODE_FORMAL_BUILD := $(BUILD)/formal-node
NODE_HARNESS_SEED ?= 1618
NODE_FORMAL_TASKS := prove
NODE_FILL_BUILD := $(BUILD)/formal-node-fill
NODE_LIST_SOURCES := rtl/tu_pkg.sv rtl/tu_macro_pkg.sv rtl/tu_ram_1r1w.sv rtl/tu_node_pkg.sv \
  rtl/tu_node_ram.sv rtl/tu_node_flags.sv rtl/tu_node_apply.sv rtl/tu_node_child_ram.sv \
  rtl/tu_node_link.sv rtl/tu_node_view.sv rtl/tu_node_list.sv dv/formal/node/node_formal_tb.sv
NODE_HARNESS_RUNS := random stress cir_return fill

.PHONY: formal-node formal-node-fill

# The harness runs first under Verilator with the shared RAM cell, so every property of the
# proof is also checked as concurrent SVA, together with the engine's own assertions. The
# cir_return run lifts the proof's hold on CIR returns, and the fill run is a fixed
# sequence at 4 parents and 16 children that takes the flag queue to its limit. The two
# builds run side by side. The proof then runs with the RAM models. A run or task listed
# in dv/tests/known_failing.txt as formal-node-<name> is reported as known failing.
formal-node:
	rm -rf $(NODE_FORMAL_BUILD)
	mkdir -p $(NODE_FORMAL_BUILD)
	sed -e 's|^rtl/|$(CURDIR)/rtl/|' -e 's|^dv/|$(CURDIR)/dv/|' dv/formal/node/node.sby > $(NODE_FORMAL_BUILD)/node.sby
	@passed=0; failed=0; \
	verilator --binary --timing --assert -O2 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module node_formal_sim -Mdir $(NODE_FORMAL_BUILD)/sim $(NODE_LIST_SOURCES) \
	  dv/formal/node/node_formal_sim.sv > $(NODE_FORMAL_BUILD)/sim_build.log 2>&1 || \
	  echo "harness did not build, see $(NODE_FORMAL_BUILD)/sim_build.log" & \
	verilator --binary --timing --assert $(QUICK_BUILD) -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module node_fill_sim -Mdir $(NODE_FORMAL_BUILD)/fill $(NODE_LIST_SOURCES) \
	  dv/formal/node/node_fill_tb.sv dv/formal/node/node_fill_sim.sv \
	  > $(NODE_FORMAL_BUILD)/fill_build.log 2>&1 || \
	  echo "fill run did not build, see $(NODE_FORMAL_BUILD)/fill_build.log" & \
	wait; \
	for run in $(NODE_HARNESS_RUNS); do \
	  args="+seed=$(NODE_HARNESS_SEED)"; \
	  binary=$(NODE_FORMAL_BUILD)/sim/Vnode_formal_sim; \
	  [ $$run = stress ] && args="$$args +stress"; \
	  [ $$run = cir_return ] && args="$$args +stress +free_cir_returns"; \
	  [ $$run = fill ] && binary=$(NODE_FORMAL_BUILD)/fill/Vnode_fill_sim; \
	  if [ -x $$binary ] && $$binary $$args > $(NODE_FORMAL_BUILD)/$$run.log 2>&1 && \
	     grep -q '^PASS' $(NODE_FORMAL_BUILD)/$$run.log; then \
	    passed=$$((passed + 1)); \
	  elif awk -v name=formal-node-$$run '$$1 == name { found = 1 } END { exit !found }' \
	      dv/tests/known_failing.txt; then \
	    echo "formal-node: $$run known failing"; \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	  echo "$$run:"; grep -E '^(PASS|FAIL|node (harness|fill))|Assertion' $(NODE_FORMAL_BUILD)/$$run.log | head -5 || true; \
	done; \
	for task in $(NODE_FORMAL_TASKS); do \
	  if (cd $(NODE_FORMAL_BUILD) && TMPDIR=/tmp sby -f node.sby $$task > $$task.log 2>&1); then \
	    passed=$$((passed + 1)); \
	  elif awk -v name=formal-node-$$task '$$1 == name { found = 1 } END { exit !found }' \
	      dv/tests/known_failing.txt; then \
	    echo "formal-node: $$task known failing"; \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	  grep -E 'summary: (successful|failed|engine|Elapsed clock)|DONE' $(NODE_FORMAL_BUILD)/$$task.log || \
	    echo "$$task: sby did not run"; \
	done; \
	echo "formal-node: $$passed passed, $$failed failed"; test $$failed -eq 0

# Bounded run of the fill sequence with the proof's RAM models. Building the model takes
# most of its two minutes, so it runs outside CI. The trace is replayed by the Yosys
# simulator, because the SMT replay of 85 steps needs several gigabytes.
formal-node-fill:
	rm -rf $(NODE_FILL_BUILD)
	mkdir -p $(NODE_FILL_BUILD)
	sed -e 's|^rtl/|$(CURDIR)/rtl/|' -e 's|^dv/|$(CURDIR)/dv/|' dv/formal/node/node.sby > $(NODE_FILL_BUILD)/node.sby
	@passed=0; failed=0; \
	if (cd $(NODE_FILL_BUILD) && TMPDIR=/tmp sby -f node.sby fill > fill.log 2>&1); then \
	  passed=1; \
	elif awk '$$1 == "formal-node-fill" { found = 1 } END { exit !found }' \
	    dv/tests/known_failing.txt; then \
	  echo "formal-node-fill: fill known failing"; \
	else \
	  failed=1; \
	fi; \
	grep -E 'was asserted in frame|summary: +(successful|failed|engine|Elapsed)|DONE' \
	  $(NODE_FILL_BUILD)/fill.log || echo "fill: sby did not run"; \
	echo "formal-node-fill: $$passed passed, $$failed failed"; test $$failed -eq 0
