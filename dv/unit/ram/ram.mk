# SHARED CELL BENCH
# Both RAM paths run, the ASAP7 macro tiling and the behavioral arrays.
RAM_BUILD := $(BUILD)/ram
RAM_BENCH := dv/unit/ram/ram_1rw_check.sv dv/unit/ram/ram_1r1w_check.sv \
  dv/unit/ram/fifo_check.sv dv/unit/ram/rst_sync_check.sv dv/unit/ram/ram_tb.sv
RAM_CHECKS := 30
RAM_SEED := 1
RAM_VERILATOR := verilator --binary --timing --assert -Wall --no-sched-zero-delay \
  --x-initial unique --x-assign unique --timescale 1ns/1ps -j $(JOBS) --top-module ram_tb $(COVERAGE_FLAGS)
RAM_RUN := +verilator+rand+reset+2 +verilator+seed+$(RAM_SEED)

.PHONY: test-ram

test-ram:
	rm -rf $(RAM_BUILD)
	mkdir -p $(RAM_BUILD)
	-$(RAM_VERILATOR) -Mdir $(RAM_BUILD)/macros +define+TU_ASAP7_MACROS -f rtl/macros.f \
	  -f rtl/cells.f $(RAM_BENCH) > $(RAM_BUILD)/macros_build.log 2>&1
	-$(RAM_VERILATOR) -Mdir $(RAM_BUILD)/behavioral -f rtl/cells.f $(RAM_BENCH) \
	  > $(RAM_BUILD)/behavioral_build.log 2>&1
	for mode in macros behavioral; do \
	  $(RAM_BUILD)/$$mode/Vram_tb $(RAM_RUN) $(call coverage_file,ram-$$mode) 2>&1 | sed -E "s/^(PASS|FAIL) /\1 $$mode /" \
	    || echo "FAIL $$mode bench stopped, see $(RAM_BUILD)/$${mode}_build.log and the errors above"; \
	done | grep -v '^- ' | tee $(RAM_BUILD)/results.log
	awk '/^PASS /{p++} /^FAIL /{f++} END {printf "ram: %d passed, %d failed\n", p, f; \
	  exit (f > 0 || p != $(RAM_CHECKS))}' $(RAM_BUILD)/results.log
