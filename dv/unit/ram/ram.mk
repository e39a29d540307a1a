# SHARED CELL BENCH
# Both RAM paths run, the ASAP7 macro tiling and the behavioral arrays.
RAM_BUILD := $(BUILD)/ram
RAM_BENCH := dv/unit/ram/ram_1rw_check.sv dv/unit/ram/ram_1r1w_check.sv \
  dv/unit/ram/fifo_check.sv dv/unit/ram/rst_sync_check.sv dv/unit/ram/ram_tb.sv
RAM_MODES := macros behavioral
RAM_FILES_macros := +define+TU_ASAP7_MACROS -f rtl/macros.f -f rtl/cells.f
RAM_FILES_behavioral := -f rtl/cells.f
RAM_CHECKS := $(if $(CASE),2,30)
RAM_SEED := 1
RAM_VERILATOR := verilator --binary --timing --assert -Wall --no-sched-zero-delay \
  --x-initial unique --x-assign unique --timescale 1ns/1ps -j $(JOBS) --top-module ram_tb $(QUICK_BUILD) \
  $(COVERAGE_FLAGS)
RAM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(RAM_SEED)

.PHONY: test-ram

$(RAM_BUILD)/%/Vram_tb: $(shell cat rtl/cells.f rtl/macros.f) $(RAM_BENCH) rtl/cells.f rtl/macros.f dv/unit/ram/ram.mk
	mkdir -p $(RAM_BUILD)
	$(RAM_VERILATOR) -Mdir $(RAM_BUILD)/$* $(RAM_FILES_$*) $(RAM_BENCH) > $(RAM_BUILD)/$*_build.log 2>&1 \
	  || { tail -40 $(RAM_BUILD)/$*_build.log; exit 1; }

# Each mode prints a closing line of its own, and this target sums them.
test-ram: $(foreach mode,$(RAM_MODES),$(RAM_BUILD)/$(mode)/Vram_tb)
	for mode in $(RAM_MODES); do \
	  $(RAM_BUILD)/$$mode/Vram_tb $(RAM_RUN_FLAGS) $(case_flag) $(call coverage_file,ram-$$mode) 2>&1 \
	    | sed -E "s/^(PASS|FAIL) /\1 $$mode /" \
	    || echo "FAIL $$mode bench stopped, see the errors above"; \
	done | grep -v -E '^(- |ram: )' | tee $(RAM_BUILD)/results.log
	awk '/^PASS /{p++} /^FAIL /{f++} END {printf "ram: %d passed, %d failed\n", p, f; \
	  exit (f > 0 || p != $(RAM_CHECKS))}' $(RAM_BUILD)/results.log
