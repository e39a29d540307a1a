# Queue-manager checks with 4 queues: a random run of the harness, a bounded check of 10
# cycles at 16 descriptors, the unbounded proof at 4, a cover run at 16 that fills every
# descriptor and reuses a returned pointer, and the unbounded proof of the free list alone at
# 16. The unbounded proof at 16 takes about half an hour, so it has a target of its own
# outside CI.
QM_FORMAL_BUILD := $(BUILD)/formal-qm
QM_LONG_BUILD := $(BUILD)/formal-qm-long
QM_HARNESS_SEED ?= 2718
QM_FORMAL_TASKS := bounded16 descriptors4 reach16 free16
QM_HARNESS_SOURCES := rtl/tu_pkg.sv rtl/tu_macro_pkg.sv rtl/tu_init_sweep.sv rtl/tu_ram_1rw.sv \
  rtl/tu_ram_1r1w.sv $(shell cat rtl/qm.f) dv/formal/qm/qm_formal_tb.sv dv/formal/qm/qm_formal_sim.sv

.PHONY: formal-qm formal-qm-long

# The harness runs first under Verilator with the shared RAM cells, so every property of the
# proof is also checked as concurrent SVA. The proofs then run with the RAM models. The
# bounded check stops at 10 cycles because its steps take close to two minutes each by
# cycle 19, while every descriptor is first held at cycle 37, so full lists are left to the
# proofs and the cover run. A task listed in dv/tests/known_failing.txt as formal-qm-<task>
# is reported as known failing.
formal-qm:
	rm -rf $(QM_FORMAL_BUILD)
	mkdir -p $(QM_FORMAL_BUILD)
	sed -e 's|^rtl/|$(CURDIR)/rtl/|' -e 's|^dv/|$(CURDIR)/dv/|' dv/formal/qm/qm.sby > $(QM_FORMAL_BUILD)/qm.sby
	@passed=0; failed=0; \
	if verilator --binary --timing --assert -O2 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	     -Wno-SYMRSVDWORD --top-module qm_formal_sim -Mdir $(QM_FORMAL_BUILD)/sim \
	     $(QM_HARNESS_SOURCES) > $(QM_FORMAL_BUILD)/sim_build.log 2>&1 && \
	   $(QM_FORMAL_BUILD)/sim/Vqm_formal_sim +seed=$(QM_HARNESS_SEED) > $(QM_FORMAL_BUILD)/sim.log 2>&1 && \
	   grep -q '^PASS' $(QM_FORMAL_BUILD)/sim.log; then \
	  passed=$$((passed + 1)); \
	else \
	  failed=$$((failed + 1)); \
	fi; \
	grep -E '^(PASS|FAIL|qm harness)|Assertion|Error' $(QM_FORMAL_BUILD)/sim.log | head -20 || \
	  echo "harness simulation did not run, see $(QM_FORMAL_BUILD)/sim_build.log"; \
	for task in $(QM_FORMAL_TASKS); do \
	  if (cd $(QM_FORMAL_BUILD) && TMPDIR=/tmp sby -f qm.sby $$task > $$task.log 2>&1); then \
	    passed=$$((passed + 1)); \
	  elif awk -v name=formal-qm-$$task '$$1 == name { found = 1 } END { exit !found }' \
	      dv/tests/known_failing.txt; then \
	    echo "formal-qm: $$task known failing"; \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	  grep -E 'summary: (successful|failed|engine|Elapsed clock| *(un)?reached cover)|DONE' $(QM_FORMAL_BUILD)/$$task.log || \
	    echo "$$task: sby did not run"; \
	done; \
	echo "formal-qm: $$passed passed, $$failed failed"; test $$failed -eq 0

formal-qm-long:
	rm -rf $(QM_LONG_BUILD)
	mkdir -p $(QM_LONG_BUILD)
	sed -e 's|^rtl/|$(CURDIR)/rtl/|' -e 's|^dv/|$(CURDIR)/dv/|' dv/formal/qm/qm.sby > $(QM_LONG_BUILD)/qm.sby
	@passed=0; failed=0; \
	if (cd $(QM_LONG_BUILD) && TMPDIR=/tmp sby -f qm.sby descriptors16 > descriptors16.log 2>&1); then \
	  passed=1; \
	elif awk '$$1 == "formal-qm-descriptors16" { found = 1 } END { exit !found }' \
	    dv/tests/known_failing.txt; then \
	  echo "formal-qm-long: descriptors16 known failing"; \
	else \
	  failed=1; \
	fi; \
	grep -E 'summary: (successful|failed|engine|Elapsed)|DONE' $(QM_LONG_BUILD)/descriptors16.log || \
	  echo "descriptors16: sby did not run"; \
	echo "formal-qm-long: $$passed passed, $$failed failed"; test $$failed -eq 0
