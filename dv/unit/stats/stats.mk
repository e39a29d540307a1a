BUILD ?= build
JOBS ?= 4

STATS_DIR := $(BUILD)/stats
STATS_SOURCES := rtl/tu_pkg.sv $(shell cat rtl/cells.f) $(shell cat rtl/stats.f) dv/unit/stats/tb_stats.sv
# Eight queues make every event collide with the ones in flight; 256 is the layout size.
STATS_SIZES := 8 256

.PHONY: test-stats

# The package has struct fields named queue, which Verilator flags as a C++ word.
# The testbench model adds narrow event fields to 32-bit and 64-bit values.
$(STATS_DIR)/%/Vtb_stats: $(STATS_SOURCES) rtl/stats.f dv/unit/stats/stats.mk
	mkdir -p $(STATS_DIR)/$*
	verilator --binary --timing --assert -j $(JOBS) -Wno-SYMRSVDWORD -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC $(QUICK_BUILD) \
	  $(COVERAGE_FLAGS) \
	  --timescale 1ns/1ps --top-module tb_stats -GQueues=$* \
	  -Mdir $(STATS_DIR)/$* -o Vtb_stats $(STATS_SOURCES) > $(STATS_DIR)/$*/build.log

# Each size prints its own summary as its last line. A run that ends without it
# (an assertion or a crash) is reported as one failure.
test-stats: $(foreach size,$(STATS_SIZES),$(STATS_DIR)/$(size)/Vtb_stats)
	@passed=0; failed=0; for size in $(STATS_SIZES); do \
	  dir=$(STATS_DIR)/$$size; status=0; \
	  $$dir/Vtb_stats +verilator+quiet $(case_flag) $(call coverage_file,stats-$$size) > $$dir/sim.log 2>&1 || status=$$?; \
	  grep -v 'Verilog \$$finish' $$dir/sim.log > $$dir/result.log || true; \
	  cat $$dir/result.log; \
	  line=$$(tail -n 1 $$dir/result.log); \
	  if [ $$status -ne 0 ] || ! echo "$$line" | grep -q '^stats: [0-9]* passed, [0-9]* failed$$'; then \
	    failed=$$((failed + 1)); \
	  else \
	    passed=$$((passed + $$(echo "$$line" | awk '{ print $$2 }'))); \
	    failed=$$((failed + $$(echo "$$line" | awk '{ print $$4 }'))); \
	  fi; \
	done; \
	echo "stats: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
