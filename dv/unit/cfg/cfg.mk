BUILD ?= build
JOBS ?= 4

CFG_DIR := $(BUILD)/cfgport/cfg
CFG_SOURCES := rtl/tu_pkg.sv $(shell cat rtl/cfg.f) dv/unit/cfg/tb_cfg.sv
CFG_HEADER_CHECK := dv/unit/cfg/tu_regs_dpi.c

.PHONY: test-cfg

# The package has struct fields named queue, which Verilator flags as a C++ word.
# The testbench compares package enums and fields with 32-bit header values.
$(CFG_DIR)/Vtb_cfg: $(CFG_SOURCES) $(CFG_HEADER_CHECK) sw/tu_regs.h rtl/cfg.f dv/unit/cfg/cfg.mk
	mkdir -p $(CFG_DIR)
	verilator --binary --timing --assert -j $(JOBS) -Wno-SYMRSVDWORD -Wno-WIDTHEXPAND $(QUICK_BUILD) $(COVERAGE_FLAGS) \
	  --timescale 1ns/1ps --top-module tb_cfg \
	  -Mdir $(CFG_DIR) -o Vtb_cfg -CFLAGS -I$(abspath sw) \
	  $(CFG_SOURCES) $(abspath $(CFG_HEADER_CHECK)) > $(CFG_DIR)/build.log

# CFG_CASE=<name> runs one case. The summary is the last line printed. A run that ends without it (an assertion
# or a crash) is reported as one failure.
test-cfg: $(CFG_DIR)/Vtb_cfg
	@status=0; $(CFG_DIR)/Vtb_cfg +verilator+quiet $(if $(CFG_CASE),+CASE=$(CFG_CASE)) $(call coverage_file,cfg) > $(CFG_DIR)/sim.log 2>&1 || status=$$?; \
	grep -v 'Verilog \$$finish' $(CFG_DIR)/sim.log > $(CFG_DIR)/result.log || true; \
	cat $(CFG_DIR)/result.log; \
	if [ $$status -ne 0 ] || ! tail -n 1 $(CFG_DIR)/result.log | grep -q '^cfg: [0-9]* passed, [0-9]* failed$$'; then \
	  echo "cfg: 0 passed, 1 failed"; exit 1; \
	fi; \
	tail -n 1 $(CFG_DIR)/result.log | grep -q ', 0 failed$$'
