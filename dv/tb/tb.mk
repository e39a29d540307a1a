# TOP-LEVEL TESTBENCH
BUILD ?= build
JOBS ?= 4
TOP_BUILD := $(BUILD)/top
TOP_TESTS := smoke random throughput drops one_queue_line_rate credit pause_burst reset_mid_traffic first_cycle \
  drr_class drr_node strict_wait jumbo_small_quantum empty_at_visit config_regs config_midtraffic tree_map
TOP_STATE_SEED := 4099  # random initial state of the design, fixed so that every run repeats
TOP_RUN_SECONDS := 1800
TOP_PARALLEL ?= 6  # runs at once; each needs one core and under 1 GB
TOP_VERILATOR_FLAGS := --binary --timing --assert -Wall -Wno-fatal -j $(JOBS) \
  --x-initial unique --x-assign unique $(COVERAGE_FLAGS)
TOP_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(TOP_STATE_SEED) +verilator+error+limit+1000000

.PHONY: build-top test-top

# Warnings are not fatal to Verilator here because RTL warnings belong to the
# lint target. A warning in the testbench still fails the build.
build-top:
	mkdir -p $(TOP_BUILD)
	verilator $(TOP_VERILATOR_FLAGS) -CFLAGS -I$(CURDIR)/sw --top-module tb_top -f dv/tb/tb.f \
	  --Mdir $(TOP_BUILD)/obj -o Vtb_top > $(TOP_BUILD)/build.log 2>&1 || { tail -40 $(TOP_BUILD)/build.log; exit 1; }
	@! grep -A3 -E '^%Warning-[A-Z0-9_]+: dv/' $(TOP_BUILD)/build.log

test-top: build-top
	@: > $(TOP_BUILD)/results.txt; passed=0; failed=0; known=0; \
	printf '%s\n' $(TOP_TESTS) | xargs -P $(TOP_PARALLEL) -I{} sh -c \
	  'timeout $(TOP_RUN_SECONDS) $(TOP_BUILD)/obj/Vtb_top +TEST={} $(TOP_RUN_FLAGS) \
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
