# Unit-by-unit layout at 8 lanes and the equivalence check of each routed netlist.
# make -j4 pnr runs four layouts at a time, each with LAYOUT_CORES threads.

LAYOUT_UNITS := lcr_ingress lcr_agc lcr_doppler lcr_nco_rot lcr_fll lcr_pll lcr_decide lcr_csr
# Every unit and layout part takes LANES, lcr_csr too, whose register resets depend on it.
LAYOUT_LANES := 8
LAYOUT_CORES ?= 2
LAYOUT_BUILD := $(BUILD)/pnr
LAYOUT_CONFIG := syn/layout/config.mk
LAYOUT_FLOW_RESULTS = $(LAYOUT_BUILD)/$(1)/flow/results/ihp-sg13g2/$(1)/base

# The unit SDC sources lcr.sdc from LAYOUT_SDC_DIR. Synthesis lets an SDC read only below
# its own folder, and the flow reads a copy of it, so both files are copied to one folder.
LAYOUT_SDC := $(LAYOUT_BUILD)/sdc/unit.sdc
export LAYOUT_SDC_DIR := $(abspath $(dir $(LAYOUT_SDC)))

# A unit listed here is laid out as these modules, each a run of its own with its own
# synthesis, layout, proofs and summary row. The unit's top must hold nothing but them.
LAYOUT_PARTS_lcr_pll := lcr_pll_error lcr_pll_filter
layout_runs = $(foreach unit,$(1),$(or $(LAYOUT_PARTS_$(unit)),$(unit)))
layout_rows = $(foreach unit,$(1),$(or $(addprefix $(unit):,$(LAYOUT_PARTS_$(unit))),$(unit)))

# proof budgets in seconds, RTL to synthesized netlist per unit, then to the routed one
EQUIV_BUDGET_lcr_ingress := 600
EQUIV_BUDGET_lcr_agc := 900
EQUIV_BUDGET_lcr_doppler := 900
EQUIV_BUDGET_lcr_nco_rot := 1200
EQUIV_BUDGET_lcr_fll := 120
EQUIV_BUDGET_lcr_pll_error := 300
EQUIV_BUDGET_lcr_pll_filter := 300
EQUIV_BUDGET_lcr_decide := 600
EQUIV_BUDGET_lcr_csr := 600
EQUIV_ROUTE_BUDGET := 600

# The whole-unit proofs of lcr_fll, lcr_pll and lcr_decide gave no answer, so their
# sub-modules are synthesized on their own, as module:budget[:parameters]. Each is proved
# alone, and the top with them as boxes. lcr_pll is listed by its two layout parts.
# A part takes exactly the parameters that its instances set, with the values they take
# at LAYOUT_LANES. lcr_fll's group size is eight lanes from 8 lanes up, and SUM_W is the
# lane error sum, 14 bits plus log2 of the lanes. lcr_pll_rows and lcr_carry_save stay
# inside the parts that use them, because their instances differ in parameters and a box
# would hide the rows' constant bits from the reduction.
EQUIV_PARTS_lcr_fll := lcr_fll_pair:120 lcr_fll_group:120:GROUP_LANES=8 \
  lcr_fll_window:120:LANES=$(LAYOUT_LANES) lcr_fll_gate:120 lcr_fll_cordic:120
EQUIV_PARTS_lcr_pll_error := lcr_pll_det:300
EQUIV_PARTS_lcr_pll_filter := lcr_pll_comp:300:LANES=$(LAYOUT_LANES),SUM_W=17 \
  lcr_pll_branch:300:SUM_W=17 lcr_pll_loop:300:LANES=$(LAYOUT_LANES) lcr_pll_seq:300
EQUIV_PARTS_lcr_decide := lcr_lock_compare:300 lcr_lockdet:900:LANES=$(LAYOUT_LANES) \
  lcr_obuf:300:LANES=$(LAYOUT_LANES)

# Parts whose proof against the RTL gave no answer in the equivalence checker can be
# proved by the open flow instead, by module name in any unit.
EQUIV_OPEN_PARTS :=
EQUIV_OPEN_FLOW := syn/layout/equiv_open.py

part_field = $(word $(2),$(subst :, ,$(1)))
layout_kept = $(foreach part,$(EQUIV_PARTS_$(1)),$(call part_field,$(part),1))
layout_part_parameters = $(or $(strip $(foreach part,$(EQUIV_PARTS_$(1)),$(if $(filter $(2),$(call part_field,$(part),1)),$(call part_field,$(part),3)))),-)

LAYOUT_RTL := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(RTL_F)) $(wildcard rtl/include/*.vh)

.PHONY: pnr pnr-synth pnr-layout

# Layouts start ahead of the proofs, the longest first, and a unit's first proof waits
# for its layout, so that waiting proofs do not hold make's jobs while layouts could run.
LAYOUT_ORDER := lcr_pll lcr_nco_rot lcr_fll lcr_decide lcr_agc lcr_csr lcr_doppler lcr_ingress

pnr: $(foreach run,$(call layout_runs,$(LAYOUT_ORDER)),$(LAYOUT_BUILD)/$(run)/flow/done) \
  $(foreach run,$(call layout_runs,$(LAYOUT_UNITS)),$(LAYOUT_BUILD)/$(run)/equiv/rtl/parts $(LAYOUT_BUILD)/$(run)/equiv/route/equiv.rc)
	python3 tools/pnr_summary.py $(LAYOUT_BUILD) $(call layout_rows,$(LAYOUT_UNITS))

pnr-synth: $(foreach run,$(call layout_runs,$(LAYOUT_UNITS)),$(LAYOUT_BUILD)/$(run)/syn/netlist.v)
pnr-layout: $(foreach run,$(call layout_runs,$(LAYOUT_UNITS)),$(LAYOUT_BUILD)/$(run)/flow/done)

$(LAYOUT_SDC): syn/layout/unit.sdc syn/lcr.sdc
	@mkdir -p $(@D)
	cp $^ $(@D)

# Synthesis without register copies, kept modules first, then the top with them as boxes.
# This file holds the parameters of every run, so a change here synthesizes again.
$(LAYOUT_BUILD)/%/syn/netlist.v: $(LAYOUT_RTL) $(LAYOUT_SDC) tools/synth_layout.tcl syn/layout/layout.mk
	@mkdir -p $(@D)
	$(foreach part,$(call layout_kept,$*),mkdir -p $(@D)/$(part); \
	  $(call layout_synth,$(part),$(call layout_part_parameters,$*,$(part)),$(LAYOUT_SDC),$(@D)/$(part)/netlist.v,$(@D)/$(part)/stages,$(@D)/$(part),$(LAYOUT_CORES),$(call layout_kept,$*)) \
	  || { tail -n 20 $(@D)/$(part)/synth.log; exit 1; };)
	$(call layout_synth,$*,$(LAYOUT_LANES),$(LAYOUT_SDC),$(@D)/top.v,$(@D)/stages,$(@D),$(LAYOUT_CORES),$(call layout_kept,$*)) \
	  || { tail -n 20 $(@D)/synth.log; exit 1; }
	$(call layout_join,$@,$(@D)/top.v $(foreach part,$(call layout_kept,$*),$(@D)/$(part)/netlist.v))

# floorplan to routed netlist and final report
$(LAYOUT_BUILD)/%/flow/done: $(LAYOUT_BUILD)/%/syn/netlist.v $(LAYOUT_CONFIG) $(wildcard syn/layout/*.tcl)
	@rm -rf $(@D); mkdir -p $(@D); date +%s > $(@D)/start
	$(call layout_run,$*,$<,$(LAYOUT_SDC),$(LAYOUT_CONFIG),$(@D),$(LAYOUT_CORES)) \
	  || { tail -n 20 $(@D)/flow.log; exit 1; }
	@echo $$(( $$(date +%s) - $$(cat $(@D)/start) )) > $(@D)/seconds
	@touch $@

# The routed netlist is proved against the RTL in two steps: the RTL against the
# synthesized netlist, part by part where modules are kept, and that netlist against the
# routed one. The parts file lists the proofs of the first step.
$(LAYOUT_BUILD)/%/equiv/rtl/parts: $(LAYOUT_BUILD)/%/syn/netlist.v $(EQUIV_OPEN_FLOW) | $(LAYOUT_BUILD)/%/flow/done
	@rm -rf $(@D); mkdir -p $(@D)
	$(call equiv_parts,$*,$(LAYOUT_LANES),$<,$(LAYOUT_BUILD)/$*/syn/stages,$(@D),$(EQUIV_BUDGET_$*),$(EQUIV_PARTS_$*),$(EQUIV_OPEN_PARTS),$(EQUIV_OPEN_FLOW))

$(LAYOUT_BUILD)/%/equiv/route/equiv.rc: $(LAYOUT_BUILD)/%/flow/done
	@rm -rf $(@D); mkdir -p $(@D)/in
	cp $(LAYOUT_BUILD)/$*/syn/netlist.v $(@D)/in/syn.v
	cp $(call LAYOUT_FLOW_RESULTS,$*)/6_final.v $(@D)/in/net.v
	$(call equiv_netlists,$*,$(@D),$(EQUIV_ROUTE_BUDGET))
