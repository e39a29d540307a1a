BUILD ?= build
JOBS ?= 4

CLASS_DIR := $(BUILD)/class
CLASS_SOURCES := rtl/tu_pkg.sv $(shell cat rtl/cells.f rtl/class_sched.f) dv/unit/class/tb_class.sv

.PHONY: test-class

# The package has struct fields named queue, which Verilator flags as a C++ word.
$(CLASS_DIR)/Vtb_class: $(CLASS_SOURCES) rtl/cells.f rtl/class_sched.f dv/unit/class/class.mk
	mkdir -p $(CLASS_DIR)
	verilator --binary --timing --assert -j $(JOBS) -O2 -Wno-SYMRSVDWORD $(COVERAGE_FLAGS) \
	  --timescale 1ns/1ps --top-module tb_class \
	  -Mdir $(CLASS_DIR) -o Vtb_class $(CLASS_SOURCES) > $(CLASS_DIR)/build.log

# The summary is the last line printed. A run that ends without it (an assertion
# or a crash) is reported as one failure.
test-class: $(CLASS_DIR)/Vtb_class
	@status=0; $(CLASS_DIR)/Vtb_class +verilator+quiet $(case_flag) $(call coverage_file,class) > $(CLASS_DIR)/sim.log 2>&1 || status=$$?; \
	grep -v 'Verilog \$$finish' $(CLASS_DIR)/sim.log > $(CLASS_DIR)/result.log || true; \
	cat $(CLASS_DIR)/result.log; \
	if [ $$status -ne 0 ] || ! tail -n 1 $(CLASS_DIR)/result.log | grep -q '^class: [0-9]* passed, [0-9]* failed$$'; then \
	  echo "class: 0 passed, 1 failed"; exit 1; \
	fi; \
	tail -n 1 $(CLASS_DIR)/result.log | grep -q ', 0 failed$$'
