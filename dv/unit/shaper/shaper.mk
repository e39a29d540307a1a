BUILD ?= build
JOBS ?= 4

SHAPER_DIR := $(BUILD)/shaper
SHAPER_SOURCES := rtl/tu_pkg.sv $(shell cat rtl/cells.f rtl/shaper.f) dv/unit/shaper/tb_shaper.sv

.PHONY: test-shaper test-shaper-rates

# The package has struct fields named queue, which Verilator flags as a C++ word.
$(SHAPER_DIR)/Vtb_shaper: $(SHAPER_SOURCES) rtl/shaper.f dv/unit/shaper/shaper.mk
	mkdir -p $(SHAPER_DIR)
	verilator --binary --timing --assert -O2 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style $(LONG_RUN_BUILD) $(COVERAGE_FLAGS) \
	  -Wno-SYMRSVDWORD --timescale 1ns/1ps --top-module tb_shaper \
	  -Mdir $(SHAPER_DIR) -o Vtb_shaper $(SHAPER_SOURCES) > $(SHAPER_DIR)/build.log

# Every case runs in a process of its own, SHAPER_PARALLEL at a time and the longest
# first, with its own coverage data file, and the closing line sums them. CASE=<name>
# runs one case. A case that ends without its closing line (an assertion, the
# watchdog or a crash) is reported as one failure. The case names are read from the
# bench, and a case call that the pattern misses fails the target.
SHAPER_CASES := $(shell sed -n 's/.*if (selected("\([a-z_0-9]*\)")) case_.*/\1/p' dv/unit/shaper/tb_shaper.sv)
SHAPER_CALLS := $(shell grep -c 'if .selected."' dv/unit/shaper/tb_shaper.sv)
SHAPER_LONG_CASES := timestamp_wrap cir_return_squash fine_refill rate_change rewrite_short_wait rate_decades
SHAPER_RUN_CASES = $(if $(CASE),$(CASE),$(foreach case,$(SHAPER_LONG_CASES),$(filter $(case),$(SHAPER_CASES))) \
  $(filter-out $(SHAPER_LONG_CASES),$(SHAPER_CASES)))
SHAPER_PARALLEL ?= 1

test-shaper: $(SHAPER_DIR)/Vtb_shaper
	@printf '%s\n' $(SHAPER_RUN_CASES) | xargs -P $(SHAPER_PARALLEL) -I{} sh -c \
	  '$(SHAPER_DIR)/Vtb_shaper +verilator+quiet +CASE={} $(call coverage_file,shaper-{}) > $(SHAPER_DIR)/{}.log 2>&1; \
	    echo $$? > $(SHAPER_DIR)/{}.rc'
	@passed=0; failed=0; \
	if [ $(words $(SHAPER_CASES)) -ne $(SHAPER_CALLS) ]; then \
	  echo "shaper: $(words $(SHAPER_CASES)) case names read from $(SHAPER_CALLS) case calls"; failed=1; \
	fi; \
	for name in $(SHAPER_RUN_CASES); do \
	  grep -v 'Verilog \$$finish' $(SHAPER_DIR)/$$name.log > $(SHAPER_DIR)/$$name.result || true; \
	  line=$$(tail -n 1 $(SHAPER_DIR)/$$name.result); \
	  grep -v '^shaper: [0-9]* passed, [0-9]* failed$$' $(SHAPER_DIR)/$$name.result || true; \
	  if [ "$$(cat $(SHAPER_DIR)/$$name.rc)" != 0 ] || ! echo "$$line" | grep -q '^shaper: [0-9]* passed, [0-9]* failed$$'; then \
	    echo "shaper: $$name ended without its closing line, see $(SHAPER_DIR)/$$name.log"; \
	    failed=$$((failed + 1)); \
	  else \
	    passed=$$((passed + $$(echo "$$line" | awk '{ print $$2 }'))); \
	    failed=$$((failed + $$(echo "$$line" | awk '{ print $$4 }'))); \
	  fi; \
	done; \
	echo "shaper: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Every subscriber at 1 Mb/s or 64 kb/s for 120 million cycles, outside CI.
test-shaper-rates: $(SHAPER_DIR)/Vtb_shaper
	@status=0; $(SHAPER_DIR)/Vtb_shaper +verilator+quiet +long > $(SHAPER_DIR)/rates.log 2>&1 || status=$$?; \
	grep -v 'Verilog \$$finish' $(SHAPER_DIR)/rates.log > $(SHAPER_DIR)/rates_result.log || true; \
	cat $(SHAPER_DIR)/rates_result.log; \
	if [ $$status -ne 0 ] || ! tail -n 1 $(SHAPER_DIR)/rates_result.log | grep -q '^shaper: [0-9]* passed, 0 failed$$'; then \
	  echo "shaper-rates: 0 passed, 1 failed"; exit 1; \
	fi
