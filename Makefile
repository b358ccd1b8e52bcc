# looper-CR build and test entry points

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

BUILD := build
RTL_F := rtl/lcr.f
TOP := lcr_top
LANE_BUILDS := 32 8

CC := gcc
CFLAGS := -O2 -std=c11 -Wall -Wextra
export TMPDIR ?= /tmp

include tools/tools.mk
-include dv/model/double.mk
-include dv/model/model.mk
-include dv/tb/tb.mk
-include dv/tb/unit/unit.mk
-include dv/formal/formal.mk
-include dv/coverage/cov.mk
-include syn/layout/layout.mk

.PHONY: help lint test elab synth mutants clean lint-tables lint-verilator lint-slang

help:
	@echo "make lint test elab coverage formal mutants   CI checks"
	@echo "make sim TEST=name [SEED=n DF_MHZ=x ESN0_DB=x BLT=x NSYM=n]"
	@echo "make acquire-sweep     20-seed acquisition over +-300 MHz"
	@echo "make synth             full-size synthesis and timing at 96 MHz"
	@echo "make -j4 pnr           8-lane layout unit by unit, and equivalence of each"
	@echo "make model-check       double-precision loop model self-check"

$(BUILD):
	mkdir -p $@

# lint
lint: lint-tables lint-verilator lint-slang

lint-tables:
	python3 scripts/gen_tables.py --check

lint-verilator: | $(BUILD)
	@set -e; for lanes in $(LANE_BUILDS); do \
	  echo "verilator lint, LANES=$$lanes"; \
	  verilator --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module $(TOP) -GLANES=$$lanes; \
	done

lint-slang: | $(BUILD)
	@set -e; for lanes in $(LANE_BUILDS); do \
	  echo "slang, LANES=$$lanes"; \
	  slang -q -I rtl/include -f $(RTL_F) --top $(TOP) -G LANES=$$lanes; \
	done

# elaboration by synthesis: latches, loops, undriven and multiply driven nets
elab: | $(BUILD)
	@mkdir -p $(BUILD)/elab
	$(call elab_check,$(RTL_F),$(TOP),$(BUILD)/elab/elab.log) || { cat $(BUILD)/elab/elab.log; exit 1; }
	@tail -n 5 $(BUILD)/elab/elab.log

# tests
test: model-check model-fx-check test-pll-unit test-fll-unit test-top

# full-size synthesis and timing, slow corner
synth: | $(BUILD)
	@mkdir -p $(BUILD)/synth
	$(call synth_run,$(RTL_F),$(TOP),syn/lcr.sdc,$(BUILD)/synth/lcr_top.v,$(BUILD)/synth,) || { tail -n 40 $(BUILD)/synth/synth.log; exit 1; }
	$(call synth_summary,$(BUILD)/synth)

# deliberate one-line faults from dv/mutants/mutants.tsv, each run on a copy of rtl/
mutants: | $(BUILD)
	python3 scripts/mutants.py run --jobs $(shell nproc)

# the settings of one CI run of the testbench, for the mutant runner
print-run-%:
	@echo $(TB_RUN_$*)

clean:
	rm -rf $(BUILD)
