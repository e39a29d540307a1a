BUILD ?= build
JOBS ?= 4

PORT_DIR := $(BUILD)/cfgport/port
PORT_SOURCES := rtl/tu_pkg.sv $(shell cat rtl/port.f) dv/unit/port/tb_port.sv

.PHONY: test-port port-levels

# The package has struct fields named queue, which Verilator flags as a C++ word.
$(PORT_DIR)/Vtb_port: $(PORT_SOURCES) rtl/port.f dv/unit/port/port.mk
	mkdir -p $(PORT_DIR)
	verilator --binary --timing --assert -j $(JOBS) -Wno-SYMRSVDWORD $(QUICK_BUILD) $(COVERAGE_FLAGS) \
	  --timescale 1ns/1ps --top-module tb_port \
	  -Mdir $(PORT_DIR) -o Vtb_port $(PORT_SOURCES) > $(PORT_DIR)/build.log

# The summary is the last line printed. A run that ends without it (an assertion
# or a crash) is reported as one failure.
test-port: $(PORT_DIR)/Vtb_port
	@status=0; $(PORT_DIR)/Vtb_port +verilator+quiet $(case_flag) $(call coverage_file,port) > $(PORT_DIR)/sim.log 2>&1 || status=$$?; \
	grep -v 'Verilog \$$finish' $(PORT_DIR)/sim.log > $(PORT_DIR)/result.log || true; \
	cat $(PORT_DIR)/result.log; \
	if [ $$status -ne 0 ] || ! tail -n 1 $(PORT_DIR)/result.log | grep -q '^port: [0-9]* passed, [0-9]* failed$$'; then \
	  echo "port: 0 passed, 1 failed"; exit 1; \
	fi; \
	tail -n 1 $(PORT_DIR)/result.log | grep -q ', 0 failed$$'

# Logic levels of the S5 credit check in tu_port alone, in generic gates without
# technology mapping: the input cone of credit_ok_q with every flop cut, first as
# written and then after Yosys's own ABC pass, which maps for area.
PORT_LEVELS_SCRIPT = read_slang -D SYNTHESIS --top tu_port rtl/tu_pkg.sv $(shell cat rtl/port.f); \
  hierarchy -top tu_port; proc; flatten; opt; expose -evert-dff; \
  select -set cone o:credit_ok_q %ci*; delete * @cone %d; synth -top tu_port $(1); ltp -noff

port-levels:
	mkdir -p $(PORT_DIR)
	TMPDIR=/tmp yosys -q -l $(PORT_DIR)/levels.log -p "$(call PORT_LEVELS_SCRIPT,-noabc)"
	TMPDIR=/tmp yosys -q -l $(PORT_DIR)/levels_abc.log -p "$(call PORT_LEVELS_SCRIPT,)"
	@echo "as written: $$(grep -o 'length=[0-9]*' $(PORT_DIR)/levels.log)"
	@echo "after ABC: $$(grep -o 'length=[0-9]*' $(PORT_DIR)/levels_abc.log)"
