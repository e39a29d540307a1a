# Proof of the shadow batch commit at three entries, one run for each property and
# one cover run that reaches every result.
BATCH_FORMAL_BUILD := $(BUILD)/formal-batch
BATCH_FORMAL_TASKS := $(shell sed -n '/^\[tasks\]/,/^$$/p' dv/formal/batch/batch.sby | sed '1d;/^$$/d')

.PHONY: formal-batch

formal-batch:
	mkdir -p $(BATCH_FORMAL_BUILD)
	sed -e 's|^rtl/|$(CURDIR)/rtl/|' -e 's|^dv/|$(CURDIR)/dv/|' dv/formal/batch/batch.sby > $(BATCH_FORMAL_BUILD)/batch.sby
	@cd $(BATCH_FORMAL_BUILD) && passed=0; failed=0; \
	for task in $(BATCH_FORMAL_TASKS); do \
	  if TMPDIR=/tmp sby -f batch.sby $$task > $$task.log 2>&1; then \
	    passed=$$((passed + 1)); echo "$$task: passed"; \
	  else \
	    failed=$$((failed + 1)); echo "$$task: FAILED, see $(BATCH_FORMAL_BUILD)/$$task.log"; \
	  fi; \
	done; \
	echo "formal-batch: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
