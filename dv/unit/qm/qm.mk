# Queue manager testbench at the unit size, the proof size and the product size.
QM_BUILD := $(BUILD)/qm
QM_SOURCES := rtl/tu_pkg.sv rtl/tu_macro_pkg.sv rtl/tu_init_sweep.sv rtl/tu_ram_1rw.sv rtl/tu_ram_1r1w.sv $(shell cat rtl/qm.f) dv/unit/qm/qm_tb.sv
QM_CONFIGS := unit proof product
QM_DEFINE_unit :=
QM_DEFINE_proof := +define+QM_PROOF_SIZE
QM_DEFINE_product := +define+QM_PRODUCT
QM_SEED ?= 5336669
QM_RUN_FLAGS = +seed=$(QM_SEED)

.PHONY: test-qm

$(QM_BUILD)/%/Vqm_tb: $(QM_SOURCES) dv/unit/qm/qm.mk
	mkdir -p $(QM_BUILD)
	verilator --binary --timing --assert -O2 -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-SYMRSVDWORD $(COVERAGE_FLAGS) \
	  --top-module qm_tb $(QM_DEFINE_$*) -Mdir $(QM_BUILD)/$* $(QM_SOURCES) > $(QM_BUILD)/$*.build.log

test-qm: $(foreach config,$(QM_CONFIGS),$(QM_BUILD)/$(config)/Vqm_tb)
	@passed=0; failed=0; \
	for config in $(QM_CONFIGS); do \
	  $(QM_BUILD)/$$config/Vqm_tb $(QM_RUN_FLAGS) $(case_flag) $(call coverage_file,qm-$$config) > $(QM_BUILD)/$$config.log 2>&1; \
	  grep -E '^(PASS|FAIL)|error|Assertion' $(QM_BUILD)/$$config.log | head -40; \
	  tally=$$(awk '/^qm-tally/ { print $$2, $$3 }' $(QM_BUILD)/$$config.log); \
	  if [ -z "$$tally" ]; then tally="0 1"; echo "$$config: the simulation ended early"; fi; \
	  set -- $$tally; passed=$$((passed + $$1)); failed=$$((failed + $$2)); \
	done; \
	echo "qm: $$passed passed, $$failed failed"; test $$failed -eq 0
