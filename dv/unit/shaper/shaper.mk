BUILD ?= build
JOBS ?= 4

SHAPER_DIR := $(BUILD)/shaper
SHAPER_SOURCES := rtl/tu_pkg.sv $(shell cat rtl/cells.f rtl/shaper.f) dv/unit/shaper/tb_shaper.sv

.PHONY: test-shaper test-shaper-rates

# The package has struct fields named queue, which Verilator flags as a C++ word.
$(SHAPER_DIR)/Vtb_shaper: $(SHAPER_SOURCES) rtl/shaper.f dv/unit/shaper/shaper.mk
	mkdir -p $(SHAPER_DIR)
	verilator --binary --timing --assert -O2 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_FLAGS) \
	  -Wno-SYMRSVDWORD --timescale 1ns/1ps --top-module tb_shaper \
	  -Mdir $(SHAPER_DIR) -o Vtb_shaper $(SHAPER_SOURCES) > $(SHAPER_DIR)/build.log

# CASE=<name> runs one case of the bench. The summary is the last line printed. A run that ends without it (an assertion,
# the watchdog or a crash) is reported as one failure.
test-shaper: $(SHAPER_DIR)/Vtb_shaper
	@status=0; $(SHAPER_DIR)/Vtb_shaper +verilator+quiet $(if $(CASE),+CASE=$(CASE)) $(call coverage_file,shaper) > $(SHAPER_DIR)/sim.log 2>&1 || status=$$?; \
	grep -v 'Verilog \$$finish' $(SHAPER_DIR)/sim.log > $(SHAPER_DIR)/result.log || true; \
	cat $(SHAPER_DIR)/result.log; \
	if [ $$status -ne 0 ] || ! tail -n 1 $(SHAPER_DIR)/result.log | grep -q '^shaper: [0-9]* passed, [0-9]* failed$$'; then \
	  echo "shaper: 0 passed, 1 failed"; exit 1; \
	fi; \
	tail -n 1 $(SHAPER_DIR)/result.log | grep -q ', 0 failed$$'

# Every subscriber at 1 Mb/s or 64 kb/s for 120 million cycles, outside CI.
test-shaper-rates: $(SHAPER_DIR)/Vtb_shaper
	@status=0; $(SHAPER_DIR)/Vtb_shaper +verilator+quiet +long > $(SHAPER_DIR)/rates.log 2>&1 || status=$$?; \
	grep -v 'Verilog \$$finish' $(SHAPER_DIR)/rates.log > $(SHAPER_DIR)/rates_result.log || true; \
	cat $(SHAPER_DIR)/rates_result.log; \
	if [ $$status -ne 0 ] || ! tail -n 1 $(SHAPER_DIR)/rates_result.log | grep -q '^shaper: [0-9]* passed, 0 failed$$'; then \
	  echo "shaper-rates: 0 passed, 1 failed"; exit 1; \
	fi
