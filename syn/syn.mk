# SYNTHESIS AND LAYOUT
# Both run the stock OpenROAD flow from one config and SDC, outside CI.
SYN_BUILD := $(CURDIR)/$(BUILD)/syn
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD)
SYN_REPORTS := $(SYN_BUILD)/reports/asap7/tu_tm/product

.PHONY: synth pnr

# Full product size, with cells, area and timing at both corners after synthesis.
synth:
	test -n "$(FLOW_HOME)"
	$(SYN_FLOW) DESIGN_NAME=tu_tm FLOW_VARIANT=product synth-report
	grep -E 'cells$$|fake|Chip area' $(SYN_REPORTS)/synth_stat.txt
	grep -E '^(tns|wns|worst slack|clk_i period_min)' $(SYN_REPORTS)/1_Post_synthesis.rpt

# Reduced layout size, through to a routed and reported design.
pnr:
	test -n "$(FLOW_HOME)"
	$(SYN_FLOW) DESIGN_NAME=tu_tm_layout FLOW_VARIANT=layout finish
