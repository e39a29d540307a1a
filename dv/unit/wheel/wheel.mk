BUILD ?= build
JOBS ?= 4

WHEEL_DIR := $(BUILD)/wheel
WHEEL_SOURCES := rtl/tu_pkg.sv $(shell cat rtl/cells.f) $(filter rtl/tu_shaper_wheel% rtl/tu_shaper_short% rtl/tu_shaper_arm% rtl/tu_shaper_returns%,$(shell cat rtl/shaper.f)) \
  dv/unit/wheel/tb_wheel.sv

.PHONY: test-wheel

# The package has struct fields named queue, which Verilator flags as a C++ word.
$(WHEEL_DIR)/Vtb_wheel: $(WHEEL_SOURCES) rtl/shaper.f dv/unit/wheel/wheel.mk
	mkdir -p $(WHEEL_DIR)
	verilator --binary --timing --assert -O2 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_FLAGS) \
	  -Wno-SYMRSVDWORD --timescale 1ns/1ps --top-module tb_wheel \
	  -Mdir $(WHEEL_DIR) -o Vtb_wheel $(WHEEL_SOURCES) > $(WHEEL_DIR)/build.log

# CASE=<name> runs one case of the bench. The summary is the last line printed. A run that ends without it (an assertion,
# the watchdog or a crash) is reported as one failure.
test-wheel: $(WHEEL_DIR)/Vtb_wheel
	@status=0; $(WHEEL_DIR)/Vtb_wheel +verilator+quiet $(case_flag) $(call coverage_file,wheel) > $(WHEEL_DIR)/sim.log 2>&1 || status=$$?; \
	grep -v 'Verilog \$$finish' $(WHEEL_DIR)/sim.log > $(WHEEL_DIR)/result.log || true; \
	cat $(WHEEL_DIR)/result.log; \
	if [ $$status -ne 0 ] || ! tail -n 1 $(WHEEL_DIR)/result.log | grep -q '^wheel: [0-9]* passed, [0-9]* failed$$'; then \
	  echo "wheel: 0 passed, 1 failed"; exit 1; \
	fi; \
	tail -n 1 $(WHEEL_DIR)/result.log | grep -q ', 0 failed$$'
