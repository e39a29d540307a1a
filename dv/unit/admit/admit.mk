BUILD ?= build
JOBS ?= 4

ADMIT_DIR := $(BUILD)/admit
ADMIT_SOURCES := rtl/tu_pkg.sv $(shell cat rtl/cells.f rtl/meter.f rtl/admit.f) dv/unit/admit/tb_admit.sv

.PHONY: test-admit

# The package has struct fields named queue, which Verilator flags as a C++ word.
$(ADMIT_DIR)/Vtb_admit: $(ADMIT_SOURCES) rtl/meter.f rtl/admit.f dv/unit/admit/admit.mk
	mkdir -p $(ADMIT_DIR)
	verilator --binary --timing --assert -j $(JOBS) -Wno-SYMRSVDWORD $(COVERAGE_FLAGS) \
	  --timescale 1ns/1ps --top-module tb_admit \
	  -Mdir $(ADMIT_DIR) -o Vtb_admit $(ADMIT_SOURCES) > $(ADMIT_DIR)/build.log 2>&1 \
	  || { tail -40 $(ADMIT_DIR)/build.log; exit 1; }

# The summary is the last line printed. A run that ends without it (an assertion
# or a crash) is reported as one failure.
test-admit: $(ADMIT_DIR)/Vtb_admit
	@status=0; $(ADMIT_DIR)/Vtb_admit +verilator+quiet $(case_flag) $(call coverage_file,admit) > $(ADMIT_DIR)/sim.log 2>&1 || status=$$?; \
	grep -v 'Verilog \$$finish' $(ADMIT_DIR)/sim.log > $(ADMIT_DIR)/result.log || true; \
	cat $(ADMIT_DIR)/result.log; \
	if [ $$status -ne 0 ] || ! tail -n 1 $(ADMIT_DIR)/result.log | grep -q '^admit: [0-9]* passed, [0-9]* failed$$'; then \
	  echo "admit: 0 passed, 1 failed"; exit 1; \
	fi; \
	tail -n 1 $(ADMIT_DIR)/result.log | grep -q ', 0 failed$$'
