# Unit-by-unit layout at 8 lanes and the equivalence check of each routed netlist.
# make -j4 pnr runs four units at a time, each with LAYOUT_CORES threads.

LAYOUT_UNITS := lcr_ingress lcr_agc lcr_doppler lcr_nco_rot lcr_fll lcr_pll lcr_decide lcr_csr
LAYOUT_LANES := 8
LAYOUT_CORES ?= 2
LAYOUT_BUILD := $(BUILD)/pnr
LAYOUT_SDC := syn/layout/unit.sdc
LAYOUT_CONFIG := syn/layout/config.mk
# lcr_csr has no lane parameter
layout_lanes = $(if $(filter lcr_csr,$(1)),-,$(LAYOUT_LANES))
LAYOUT_FLOW_RESULTS = $(LAYOUT_BUILD)/$(1)/flow/results/ihp-sg13g2/$(1)/base

# proof budgets in seconds, RTL to synthesized netlist per unit, then to the routed one
EQUIV_BUDGET_lcr_ingress := 600
EQUIV_BUDGET_lcr_agc := 900
EQUIV_BUDGET_lcr_doppler := 900
EQUIV_BUDGET_lcr_nco_rot := 1200
EQUIV_BUDGET_lcr_fll := 1800
EQUIV_BUDGET_lcr_pll := 1800
EQUIV_BUDGET_lcr_decide := 1200
EQUIV_BUDGET_lcr_csr := 600
EQUIV_ROUTE_BUDGET := 600

LAYOUT_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(RTL_F)) $(wildcard rtl/include/*.vh)

.PHONY: pnr pnr-synth pnr-layout

pnr: $(foreach unit,$(LAYOUT_UNITS),$(foreach step,rtl route,$(LAYOUT_BUILD)/$(unit)/equiv/$(step)/equiv.rc))
	python3 tools/pnr_summary.py $(LAYOUT_BUILD) $(LAYOUT_UNITS)

pnr-synth: $(foreach unit,$(LAYOUT_UNITS),$(LAYOUT_BUILD)/$(unit)/syn/netlist.v)
pnr-layout: $(foreach unit,$(LAYOUT_UNITS),$(LAYOUT_BUILD)/$(unit)/flow/done)

# synthesis without register copies
$(LAYOUT_BUILD)/%/syn/netlist.v: $(LAYOUT_RTL) $(LAYOUT_SDC) tools/synth_layout.tcl
	@mkdir -p $(@D)
	$(call layout_synth,$*,$(call layout_lanes,$*),$(LAYOUT_SDC),$@,$(@D)/stages,$(@D),$(LAYOUT_CORES)) \
	  || { tail -n 20 $(@D)/synth.log; exit 1; }

# floorplan to routed netlist and final report
$(LAYOUT_BUILD)/%/flow/done: $(LAYOUT_BUILD)/%/syn/netlist.v $(LAYOUT_CONFIG) $(wildcard syn/layout/*.tcl)
	@rm -rf $(@D); mkdir -p $(@D); date +%s > $(@D)/start
	$(call layout_run,$*,$<,$(LAYOUT_SDC),$(LAYOUT_CONFIG),$(@D),$(LAYOUT_CORES)) \
	  || { tail -n 20 $(@D)/flow.log; exit 1; }
	@echo $$(( $$(date +%s) - $$(cat $(@D)/start) )) > $(@D)/seconds
	@touch $@

# The routed netlist is proved against the RTL in two steps: the RTL against the
# synthesized netlist, with the synthesis stages as hints, and that netlist against the
# routed one.
$(LAYOUT_BUILD)/%/equiv/rtl/equiv.rc: $(LAYOUT_BUILD)/%/syn/netlist.v
	@rm -rf $(@D); mkdir -p $(@D)/in
	$(call equiv_ref,$*,$(call layout_lanes,$*),$(@D)/in/ref.v) || { cat $(@D)/in/ref.v.log; exit 1; }
	cp $< $(@D)/in/net.v
	cp -r $(LAYOUT_BUILD)/$*/syn/stages $(@D)/in/stages
	$(call equiv_rtl,$*,$(@D),$(EQUIV_BUDGET_$*))

$(LAYOUT_BUILD)/%/equiv/route/equiv.rc: $(LAYOUT_BUILD)/%/flow/done
	@rm -rf $(@D); mkdir -p $(@D)/in
	cp $(LAYOUT_BUILD)/$*/syn/netlist.v $(@D)/in/syn.v
	cp $(call LAYOUT_FLOW_RESULTS,$*)/6_final.v $(@D)/in/net.v
	$(call equiv_netlists,$*,$(@D),$(EQUIV_ROUTE_BUDGET))
