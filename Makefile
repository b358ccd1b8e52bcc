# looper-CR build and test entry points

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD := build
RTL_F := rtl/lcr.f
TOP := lcr_top
LANE_BUILDS := 32 8
LFE_RTL_F := rtl/lfe.f
LFE_TOP := lfe_top
LFE_LANE_BUILDS := 32 8 4

CC := gcc
CFLAGS := -O2 -std=c11 -Wall -Wextra
export TMPDIR ?= /tmp

include tools/tools.mk
-include dv/model/double.mk
-include dv/model/model.mk
-include dv/model/lfe_double.mk
-include dv/model/lfe_model.mk
-include dv/tb/lfe_tb.mk
-include dv/tb/lfe_targets.mk
-include dv/tb/chain/chain.mk
-include dv/tb/tb.mk
-include dv/tb/unit/unit.mk
-include dv/formal/formal.mk
-include dv/coverage/cov.mk
-include syn/layout/layout.mk

.PHONY: help lint test elab synth lfe-synth gls mutants clean lint-tables lint-regs lint-verilator lint-slang

help:
	@echo "make lint test elab coverage formal mutants   CI checks"
	@echo "make sim TEST=name [SEED=n DF_MHZ=x ESN0_DB=x BLT=x NSYM=n LANES=8]"
	@echo "make acquire-sweep     20-seed acquisition over +-300 MHz"
	@echo "make synth             full-size synthesis and timing at 96 MHz"
	@echo "make lfe-synth         looper-FE full-size synthesis and timing at 96 MHz"
	@echo "make gls               smoke test on the 8-lane netlist, from random and unknown starts"
	@echo "make -j4 pnr           8-lane layout unit by unit, and equivalence of each"
	@echo "make model-check       double-precision loop model self-check"
	@echo "make lfe-sim TEST=name [SEED=n LANES=32|8|4 ...]   one looper-FE test, see doc/verification.rst"
	@echo "make lfe-test-top      the looper-FE CI runs"
	@echo "make lfe-targets       looper-FE Targets 2 to 5 at 32 lanes (lfe-acquire-sweep, lfe-jitter, lfe-sop-turn, lfe-mer)"
	@echo "make chain-test        looper-FE into looper-CR, the short CI chain at 8 lanes"
	@echo "make chain-target6     looper-FE into looper-CR, the full runs of Target 6 at 32 lanes"

$(BUILD):
	mkdir -p $@

# lint
lint: lint-tables lint-regs lint-verilator lint-slang

lint-tables:
	python3 scripts/gen_tables.py --check

lint-regs:
	python3 scripts/check_lfe_regs.py

lint-verilator: | $(BUILD)
	@set -e; for lanes in $(LANE_BUILDS); do \
	  echo "verilator lint, LANES=$$lanes"; \
	  verilator --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module $(TOP) -GLANES=$$lanes; \
	done
	@set -e; for lanes in $(LFE_LANE_BUILDS); do \
	  echo "verilator lint, $(LFE_TOP), LANES=$$lanes"; \
	  verilator --lint-only -Wall -Irtl/include -f $(LFE_RTL_F) --top-module $(LFE_TOP) -GLANES=$$lanes; \
	done

lint-slang: | $(BUILD)
	@set -e; for lanes in $(LANE_BUILDS); do \
	  echo "slang, LANES=$$lanes"; \
	  slang -q -I rtl/include -f $(RTL_F) --top $(TOP) -G LANES=$$lanes; \
	done
	@set -e; for lanes in $(LFE_LANE_BUILDS); do \
	  echo "slang, $(LFE_TOP), LANES=$$lanes"; \
	  slang -q -I rtl/include -f $(LFE_RTL_F) --top $(LFE_TOP) -G LANES=$$lanes; \
	done

# elaboration by synthesis: latches, loops, undriven and multiply driven nets
elab: | $(BUILD)
	@mkdir -p $(BUILD)/elab
	$(call elab_check,$(RTL_F),$(TOP),$(BUILD)/elab/elab.log) || { cat $(BUILD)/elab/elab.log; exit 1; }
	@tail -n 5 $(BUILD)/elab/elab.log
	$(call elab_check,$(LFE_RTL_F),$(LFE_TOP),$(BUILD)/elab/lfe_elab.log) || { cat $(BUILD)/elab/lfe_elab.log; exit 1; }
	@tail -n 5 $(BUILD)/elab/lfe_elab.log

# tests
test: model-check model-fx-check test-pll-unit test-fll-unit test-top \
  lfe-model-check lfe-model-fx-check lfe-test-top chain-test

# full-size synthesis and timing, slow corner
synth: | $(BUILD)
	@mkdir -p $(BUILD)/synth
	$(call synth_run,$(RTL_F),$(TOP),syn/lcr_margin.sdc,$(BUILD)/synth/lcr_top.v,$(BUILD)/synth,) || { tail -n 40 $(BUILD)/synth/synth.log; exit 1; }
	$(call synth_summary,$(BUILD)/synth)
	@echo "synthesis aimed 1.0 ns inside the period (syn/lcr_margin.sdc), so each path has its slack above plus 1.0 ns"

# looper-FE at full size, the same aim
lfe-synth: | $(BUILD)
	@mkdir -p $(BUILD)/lfe_synth
	$(call synth_run,$(LFE_RTL_F),$(LFE_TOP),syn/lfe_margin.sdc,$(BUILD)/lfe_synth/lfe_top.v,$(BUILD)/lfe_synth,) || { tail -n 40 $(BUILD)/lfe_synth/synth.log; exit 1; }
	$(call synth_summary,$(BUILD)/lfe_synth,lfe_top)
	@echo "synthesis aimed 1.0 ns inside the period (syn/lfe_margin.sdc), so each path has its slack above plus 1.0 ns"

# Netlist simulation: the 8-lane build is synthesized and the smoke test runs on its
# netlist, compared with the model at the ports every clock. The first run starts the
# registers from random values, the second from unknown ones. GLS_START picks one.
GLS_LANES := 8
GLS_DIR := $(BUILD)/gls
GLS_NETLIST := $(GLS_DIR)/lcr_top.v
GLS_SEED ?= 1
GLS_NSYM ?= 16384
GLS_START ?= random unknown
GLS_FILELIST := dv/tb/lcr_tb_netlist.f
GLS_WORDS = $(call sim_define,LCR_TB_LANES,$(GLS_LANES)) $(call sim_define,LCR_TB_NETLIST,1) \
  +TEST=smoke +SEED=$(GLS_SEED) +NSYM=$(GLS_NSYM)
GLS_RTL := $(shell grep -E '^[^/+#].*\.v$$' $(RTL_F)) $(wildcard rtl/include/*.vh)

gls_command_random = $(call sim_run_netlist_random,$(GLS_FILELIST),$(GLS_NETLIST),$(TB_C_SOURCES),$(TB_TOP),$(GLS_SEED),$(GLS_WORDS))
gls_command_unknown = $(call sim_run_netlist,$(GLS_FILELIST),$(GLS_NETLIST),$(TB_C_SOURCES),$(TB_TOP),$(GLS_SEED),$(GLS_WORDS))

$(GLS_NETLIST): $(GLS_RTL) syn/lcr.sdc tools/synth.tcl | $(BUILD)
	@mkdir -p $(GLS_DIR)
	$(call synth_run,$(RTL_F),$(TOP),syn/lcr.sdc,$@.tmp,$(GLS_DIR),$(GLS_LANES)) || { tail -n 40 $(GLS_DIR)/synth.log; exit 1; }
	@mv $@.tmp $@

gls: $(GLS_NETLIST)
	@failed=0; \
	$(foreach start,$(GLS_START),\
	  log=$(GLS_DIR)/smoke_$(start)_$(GLS_SEED).log; began=$$(date +%s); \
	  $(gls_command_$(start)) > $$log 2>&1; status=$$?; \
	  seconds=$$(( $$(date +%s) - began )); \
	  first=$$(grep -m1 '^first output beat after reset' $$log); \
	  if [ $$status -eq 0 ] && grep -q '^PASS' $$log && echo "$$first" | grep -q 'equal to'; then result=passed; \
	  else result=FAILED; failed=$$((failed + 1)); grep -E '^(FAIL|MISMATCH|ERROR)' $$log | head -n 10; fi; \
	  echo "netlist smoke, $(GLS_LANES) lanes, seed $(GLS_SEED), $(start) start: $$result in $$seconds s, $${first:-no output beat}, log in $$log";) \
	[ $$failed -eq 0 ]

# deliberate one-line faults from dv/mutants/mutants.tsv, each run on a copy of rtl/
mutants: | $(BUILD)
	python3 scripts/mutants.py run --jobs $(shell nproc)

clean:
	rm -rf $(BUILD)
