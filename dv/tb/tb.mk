# TOP-LEVEL TESTBENCH
BUILD ?= build
JOBS ?= 4
TOP_BUILD := $(BUILD)/top
TOP_TESTS := smoke random throughput drops one_queue_line_rate credit pause_burst reset_mid_traffic first_cycle \
  drr_class drr_node strict_wait jumbo_small_quantum empty_at_visit config_regs config_midtraffic tree_map \
  stats_counters stats_wrap stats_back_to_back stats_full batch_weights batch_errors batch_reset \
  batch_quantum_down batch_rates batch_atomic batch_atomic_shaper batch_length batch_group_returns group_move_waiting \
  admit_boundary admit_random meter_idle_wrap meter_accuracy wred_fraction wred_trickle admit_dynamic_limit admit_reset admit_throughput admit_release_race meter_tick meter_fraction \
  shape_table shape_rates shape_rate_change shape_idle_wrap shape_committed shape_committed_refill shape_empty_rounds \
  shape_sibling_change shape_sibling_control shape_strict_wait \
  throughput_shaped shape_sibling_group shape_strict_bulk shape_open_writeback shape_spent_writes reset_on_wheel \
  pause_parked shape_excess_committed shape_return_activations batch_shaper_crowded \
  shape_drr_sibling_waiting batch_pause_release shape_crowded_rewrite_delay pause_strict_write \
  batch_pause_release_strict pause_strict_write_active strict_write_backlogged \
  strict_group strict_group_pause class_write_pair_flood
# Shaping measurements too long for CI, run by test-shaping on the same build
SHAPING_TESTS := shape_range_fast shape_range_fast_short_tick shape_range_slow shape_mixed_port shape_committed_refill_full \
  shape_sibling_change_full shape_idle_wrap_full
SHAPING_RUN_SECONDS := 7200
TOP_STATE_SEED := 4099  # random initial state of the design, fixed so that every run repeats
TOP_RUN_SECONDS := 1800
TOP_PARALLEL ?= 6  # runs at once; each needs one core and under 1 GB
TOP_VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) \
  --x-initial unique --x-assign unique $(LONG_RUN_BUILD) $(COVERAGE_FLAGS)
TOP_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(TOP_STATE_SEED) +verilator+error+limit+1000000

.PHONY: build-top test-top test-shaping

TOP_SOURCES := $(wildcard rtl/*.sv rtl/*.f dv/tb/* dv/tests/*.svh dv/model/*) sw/tu_regs.h

# Warnings are not fatal to Verilator here because RTL warnings belong to the
# lint target. A warning in the testbench still fails the build.
build-top: $(TOP_BUILD)/obj/Vtb_top

$(TOP_BUILD)/obj/Vtb_top: $(TOP_SOURCES)
	mkdir -p $(TOP_BUILD)
	verilator $(TOP_VERILATOR_FLAGS) -CFLAGS -I$(CURDIR)/sw --top-module tb_top -f dv/tb/tb.f \
	  --Mdir $(TOP_BUILD)/obj -o Vtb_top > $(TOP_BUILD)/build.log 2>&1 || { tail -40 $(TOP_BUILD)/build.log; exit 1; }
	@if grep -A3 -E '^%Warning-[A-Z0-9_]+: dv/' $(TOP_BUILD)/build.log; then rm -f $@; exit 1; fi

test-top: build-top
	@: > $(TOP_BUILD)/results.txt; passed=0; failed=0; known=0; \
	printf '%s\n' $(TOP_TESTS) | xargs -P $(TOP_PARALLEL) -I{} sh -c \
	  'timeout $(TOP_RUN_SECONDS) $(TOP_BUILD)/obj/Vtb_top +TEST={} $(TOP_RUN_FLAGS) $(call coverage_file,top-{}) \
	    > $(TOP_BUILD)/{}.log 2>&1; echo $$? > $(TOP_BUILD)/{}.rc'; \
	for test in $(TOP_TESTS); do \
	  log=$(TOP_BUILD)/$$test.log; \
	  if [ "$$(cat $(TOP_BUILD)/$$test.rc)" = 0 ] && grep -qx "TEST $$test PASSED" $$log; then \
	    passed=$$((passed + 1)); echo "$$test: passed"; \
	  elif awk -v name=$$test '$$1 == name { found = 1 } END { exit !found }' dv/tests/known_failing.txt; then \
	    known=$$((known + 1)); echo "$$test: known failing"; \
	  else \
	    failed=$$((failed + 1)); echo "$$test: FAILED, see $$log"; \
	  fi; \
	  grep '^RESULT ' $$log >> $(TOP_BUILD)/results.txt || true; \
	done; \
	if [ $$known -gt 0 ]; then echo "top: $$known known failing"; fi; \
	echo "top: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

test-shaping:
	$(MAKE) --no-print-directory test-top TOP_TESTS="$(SHAPING_TESTS)" TOP_RUN_SECONDS=$(SHAPING_RUN_SECONDS)
