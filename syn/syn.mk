# SYNTHESIS AND LAYOUT
# Both run the stock OpenROAD flow from one config and SDC, outside CI. UNIT names the
# top of a synthesis run, so a unit can be synthesized alone at product size.
UNIT ?= tu_tm
SYN_BUILD := $(CURDIR)/$(BUILD)/syn
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD)
SYN_VARIANT = $(if $(filter tu_tm_layout,$(UNIT)),layout,product)
SYN_REPORTS = $(SYN_BUILD)/reports/asap7/$(UNIT)/$(SYN_VARIANT)

.PHONY: synth pnr

# Cells, area, macros and the worst setup slack after synthesis. The layout top shares
# its synthesis with pnr.
synth:
	test -n "$(FLOW_HOME)"
	$(SYN_FLOW) DESIGN_NAME=$(UNIT) FLOW_VARIANT=$(SYN_VARIANT) synth-report
	grep -E 'cells$$|fake|Chip area' $(SYN_REPORTS)/synth_stat.txt
	cat $(SYN_REPORTS)/1_synth_endpoints.rpt

# Reduced layout size, through to a routed and reported design.
pnr:
	test -n "$(FLOW_HOME)"
	$(SYN_FLOW) DESIGN_NAME=tu_tm_layout FLOW_VARIANT=layout finish
