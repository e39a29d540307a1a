# COVERAGE
COVERAGE_BUILD := build/coverage
COVERAGE_DATA := $(COVERAGE_BUILD)/data
COVERAGE_LOGS := $(COVERAGE_BUILD)/logs
COVERAGE_VERILATOR := --coverage-line --coverage-user
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_JOBS ?= 4

# The benches are built by their own targets with BUILD moved here, and every
# run takes the plusargs and seeds of make test plus the name of its data file.
COVERAGE_MAKE = $(MAKE) --no-print-directory BUILD=$(COVERAGE_BUILD) JOBS=$(COVERAGE_JOBS) \
  COVERAGE_BUILD=$(COVERAGE_BUILD) COVERAGE_FLAGS="$(COVERAGE_VERILATOR)"

COVERAGE_UNIT_RUNS = cfg class node port admit shaper $(addprefix qm-,$(QM_CONFIGS)) $(addprefix stats-,$(STATS_SIZES))
# A known-failing test stops early and leaves no data, so coverage takes the
# top-level tests that pass. The known-issues list names the others.
COVERAGE_TOP_TESTS = $(filter-out $(shell awk '{ print $$1 }' dv/tests/known_failing.txt),$(TOP_TESTS))
COVERAGE_RUNS = ram-macros ram-behavioral $(COVERAGE_UNIT_RUNS) $(addprefix top-,$(COVERAGE_TOP_TESTS))
COVERAGE_FILES = $(foreach run,$(COVERAGE_RUNS),$(COVERAGE_DATA)/$(run).dat)

.PHONY: coverage coverage-build coverage-ram coverage-run

# A run that fails stops neither the others nor the summary. Its data file is
# missing when it stopped early, and the summary counts that as a failure.
coverage:
	rm -rf $(COVERAGE_DATA) $(COVERAGE_LOGS)
	mkdir -p $(COVERAGE_DATA) $(COVERAGE_LOGS)
	-$(COVERAGE_MAKE) -k coverage-build
	-$(COVERAGE_MAKE) -k -j $(COVERAGE_JOBS) coverage-run
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_DATA)/*.dat
	rm -rf $(COVERAGE_BUILD)/annotated
	verilator_coverage --annotate $(COVERAGE_BUILD)/annotated $(COVERAGE_BUILD)/merged.dat \
	  > $(COVERAGE_LOGS)/annotate.log
	python3 dv/coverage/summary.py --exclusions $(COVERAGE_EXCLUSIONS) \
	  --merged $(COVERAGE_BUILD)/merged.dat $(COVERAGE_FILES) | tee $(COVERAGE_BUILD)/summary.txt

# BUILDS
# The shared cell bench builds and runs in one recipe, so it runs here.
coverage-build: $(CFG_DIR)/Vtb_cfg $(CLASS_DIR)/Vtb_class $(NODE_DIR)/Vnode_tb $(PORT_DIR)/Vtb_port $(ADMIT_DIR)/Vtb_admit $(SHAPER_DIR)/Vtb_shaper \
  $(foreach config,$(QM_CONFIGS),$(QM_BUILD)/$(config)/Vqm_tb) \
  $(foreach size,$(STATS_SIZES),$(STATS_DIR)/$(size)/Vtb_stats) build-top coverage-ram

coverage-ram: RAM_RUN += +verilator+coverage+file+$(COVERAGE_DATA)/ram-$$mode.dat
coverage-ram: test-ram

# RUNS
coverage-run: $(filter-out $(COVERAGE_DATA)/ram-%,$(COVERAGE_FILES))

$(COVERAGE_DATA)/cfg.dat:
	-$(CFG_DIR)/Vtb_cfg +verilator+quiet +verilator+coverage+file+$@ > $(COVERAGE_LOGS)/cfg.log 2>&1

$(COVERAGE_DATA)/class.dat:
	-$(CLASS_DIR)/Vtb_class +verilator+quiet +verilator+coverage+file+$@ > $(COVERAGE_LOGS)/class.log 2>&1

$(COVERAGE_DATA)/node.dat:
	-$(NODE_DIR)/Vnode_tb +verilator+quiet +verilator+coverage+file+$@ > $(COVERAGE_LOGS)/node.log 2>&1

$(COVERAGE_DATA)/port.dat:
	-$(PORT_DIR)/Vtb_port +verilator+quiet +verilator+coverage+file+$@ > $(COVERAGE_LOGS)/port.log 2>&1

$(COVERAGE_DATA)/admit.dat:
	-$(ADMIT_DIR)/Vtb_admit +verilator+quiet +verilator+coverage+file+$@ > $(COVERAGE_LOGS)/admit.log 2>&1

$(COVERAGE_DATA)/shaper.dat:
	-$(SHAPER_DIR)/Vtb_shaper +verilator+quiet +verilator+coverage+file+$@ > $(COVERAGE_LOGS)/shaper.log 2>&1

$(COVERAGE_DATA)/stats-%.dat:
	-$(STATS_DIR)/$*/Vtb_stats +verilator+quiet +verilator+coverage+file+$@ > $(COVERAGE_LOGS)/stats-$*.log 2>&1

$(COVERAGE_DATA)/qm-%.dat:
	-$(QM_BUILD)/$*/Vqm_tb +seed=$(QM_SEED) +verilator+coverage+file+$@ > $(COVERAGE_LOGS)/qm-$*.log 2>&1

$(COVERAGE_DATA)/top-%.dat:
	-timeout $(TOP_RUN_SECONDS) $(TOP_BUILD)/obj/Vtb_top +TEST=$* $(TOP_RUN_FLAGS) \
	  +verilator+coverage+file+$@ > $(COVERAGE_LOGS)/top-$*.log 2>&1
