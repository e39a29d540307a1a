# Proof of the FIFO cell at depths 1, 3 and 4.
FIFO_FORMAL_BUILD := $(BUILD)/formal-fifo
FIFO_FORMAL_TASKS := depth1 depth3 depth4

.PHONY: formal-fifo

formal-fifo:
	rm -rf $(FIFO_FORMAL_BUILD)
	mkdir -p $(FIFO_FORMAL_BUILD)
	sed -e 's|^rtl/|$(CURDIR)/rtl/|' -e 's|^dv/|$(CURDIR)/dv/|' dv/formal/fifo/fifo.sby > $(FIFO_FORMAL_BUILD)/fifo.sby
	@passed=0; failed=0; \
	for task in $(FIFO_FORMAL_TASKS); do \
	  if (cd $(FIFO_FORMAL_BUILD) && TMPDIR=/tmp sby -f fifo.sby $$task > $$task.log 2>&1); then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	  fi; \
	  grep -E 'summary: (successful|failed|engine)|DONE' $(FIFO_FORMAL_BUILD)/$$task.log || echo "$$task: sby did not run"; \
	done; \
	echo "formal-fifo: $$passed passed, $$failed failed"; test $$failed -eq 0
