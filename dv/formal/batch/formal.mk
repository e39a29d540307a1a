# Proof of the shadow batch commit at three entries, one run for each property and
# one cover run that reaches every result.
BATCH_FORMAL_BUILD := $(BUILD)/formal-batch
BATCH_HARNESS_SEED ?= 3141
BATCH_FORMAL_TASKS := $(shell sed -n '/^\[tasks\]/,/^$$/p' dv/formal/batch/batch.sby | sed '1d;/^$$/d')
BATCH_HARNESS_SOURCES := rtl/tu_pkg.sv rtl/tu_cfg_batch.sv dv/formal/batch/batch_formal_tb.sv \
  dv/formal/batch/batch_formal_sim.sv

.PHONY: formal-batch

# The harness runs first under Verilator, so every property of the proof is also checked as
# concurrent SVA, together with the batch's own assertions.
formal-batch:
	mkdir -p $(BATCH_FORMAL_BUILD)
	sed -e 's|^rtl/|$(CURDIR)/rtl/|' -e 's|^dv/|$(CURDIR)/dv/|' dv/formal/batch/batch.sby > $(BATCH_FORMAL_BUILD)/batch.sby
	@passed=0; failed=0; \
	if verilator --binary --timing --assert -O1 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	     --top-module batch_formal_sim -Mdir $(BATCH_FORMAL_BUILD)/sim $(BATCH_HARNESS_SOURCES) \
	     > $(BATCH_FORMAL_BUILD)/sim_build.log 2>&1 && \
	   $(BATCH_FORMAL_BUILD)/sim/Vbatch_formal_sim +seed=$(BATCH_HARNESS_SEED) \
	     > $(BATCH_FORMAL_BUILD)/sim.log 2>&1 && \
	   grep -q '^PASS' $(BATCH_FORMAL_BUILD)/sim.log; then \
	  passed=$$((passed + 1)); echo "harness: passed"; \
	else \
	  failed=$$((failed + 1)); echo "harness: FAILED, see $(BATCH_FORMAL_BUILD)/sim.log"; \
	fi; \
	grep -E '^(FAIL|batch harness)|Assertion' $(BATCH_FORMAL_BUILD)/sim.log | head -5 || \
	  echo "harness simulation did not run, see $(BATCH_FORMAL_BUILD)/sim_build.log"; \
	cd $(BATCH_FORMAL_BUILD) && for task in $(BATCH_FORMAL_TASKS); do \
	  if TMPDIR=/tmp sby -f batch.sby $$task > $$task.log 2>&1; then \
	    passed=$$((passed + 1)); echo "$$task: passed"; \
	  else \
	    failed=$$((failed + 1)); echo "$$task: FAILED, see $(BATCH_FORMAL_BUILD)/$$task.log"; \
	  fi; \
	done; \
	echo "formal-batch: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
