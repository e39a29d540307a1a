# Bounded check of the queue manager's lists and free list at the proof size.
QM_FORMAL_BUILD := $(BUILD)/formal-qm

.PHONY: formal-qm

formal-qm:
	mkdir -p $(QM_FORMAL_BUILD)
	sed -e 's|^rtl/|$(CURDIR)/rtl/|' -e 's|^dv/|$(CURDIR)/dv/|' dv/formal/qm/qm.sby > $(QM_FORMAL_BUILD)/qm.sby
	cd $(QM_FORMAL_BUILD) && if TMPDIR=/tmp sby -f qm.sby bmc; then \
	  echo "formal: 1 passed, 0 failed"; \
	else \
	  echo "formal: 0 passed, 1 failed"; exit 1; \
	fi
