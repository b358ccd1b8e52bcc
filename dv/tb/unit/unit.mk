# lcr_pll unit testbench, included by the Makefile after tools/tools.mk

PLL_UNIT_DIR := dv/tb/unit
PLL_UNIT_BUILD := build/pll_unit
PLL_UNIT_FILELIST := $(PLL_UNIT_DIR)/lcr_pll_tb.f
PLL_UNIT_TOP := lcr_pll_tb
PLL_UNIT_MODEL_SRCS := $(addprefix dv/model/,lcr_rng.c lcr_fx_ingress.c lcr_fx_agc.c \
  lcr_fx_doppler.c lcr_fx_nco_rot.c lcr_fx_fll.c lcr_fx_pll.c lcr_fx_decide.c lcr_fx_csr.c \
  lcr_fx_top.c)
PLL_UNIT_C_SOURCES := -I dv/model $(PLL_UNIT_DIR)/lcr_pll_tb_dpi.c $(PLL_UNIT_MODEL_SRCS)
PLL_UNIT_SEEDS := 1 2 3
PLL_UNIT_CYCLES ?= 500000

.PHONY: test-pll-unit test-pll-unit-verilator

# A seed passes only with a zero exit and a PASS line in its log.
test-pll-unit:
	@mkdir -p $(PLL_UNIT_BUILD)
	@pass=0; fail=0; \
	for seed in $(PLL_UNIT_SEEDS); do \
	  log=$(PLL_UNIT_BUILD)/seed_$$seed.log; \
	  $(call sim_run,$(PLL_UNIT_FILELIST),$(PLL_UNIT_C_SOURCES),$(PLL_UNIT_TOP),$$seed,+SEED=$$seed +CYCLES=$(PLL_UNIT_CYCLES)) \
	    > $$log 2>&1; status=$$?; \
	  if [ $$status -eq 0 ] && grep -q '^PASS' $$log; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); \
	    if grep -qE '^(MISMATCH|FAIL)' $$log; then grep -E '^(MISMATCH|FAIL|  [a-z])' $$log | head -n 20; \
	    else tail -n 5 $$log; fi; \
	    echo "seed $$seed failed, log in $$log"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# The same bench under Verilator, which also serves coverage later.
PLL_UNIT_VL_DIR := $(PLL_UNIT_BUILD)/verilator
PLL_UNIT_VL_SEED ?= 1

test-pll-unit-verilator:
	@mkdir -p $(PLL_UNIT_VL_DIR)
	verilator --binary --timing --assert -Irtl/include -f $(PLL_UNIT_FILELIST) \
	  --top-module $(PLL_UNIT_TOP) -CFLAGS "-O2 -I$(CURDIR)/dv/model" \
	  $(PLL_UNIT_DIR)/lcr_pll_tb_dpi.c $(PLL_UNIT_MODEL_SRCS) \
	  --Mdir $(PLL_UNIT_VL_DIR) -o $(PLL_UNIT_TOP) > $(PLL_UNIT_VL_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(PLL_UNIT_VL_DIR)/build.log; exit 1; }
	$(PLL_UNIT_VL_DIR)/$(PLL_UNIT_TOP) +SEED=$(PLL_UNIT_VL_SEED) +CYCLES=$(PLL_UNIT_CYCLES) \
	  > $(PLL_UNIT_VL_DIR)/seed_$(PLL_UNIT_VL_SEED).log 2>&1; status=$$?; \
	  grep -E '^(MISMATCH|FAIL|PASS)' $(PLL_UNIT_VL_DIR)/seed_$(PLL_UNIT_VL_SEED).log | head -n 20; \
	  [ $$status -eq 0 ] && grep -q '^PASS' $(PLL_UNIT_VL_DIR)/seed_$(PLL_UNIT_VL_SEED).log

# lcr_fll unit testbench. The first seed runs the statistics and gate checks, and every seed
# runs random sequencer control. Each PASS or FAIL line of a log is one check.
FLL_UNIT_BUILD := build/fll_unit
FLL_UNIT_FILELIST := $(PLL_UNIT_DIR)/lcr_fll_tb.f
FLL_UNIT_TOP := lcr_fll_tb
FLL_UNIT_MODEL_SRCS := $(addprefix dv/model/,lcr_rng.c lcr_channel.c lcr_fx_ingress.c \
  lcr_fx_agc.c lcr_fx_doppler.c lcr_fx_nco_rot.c lcr_fx_fll.c lcr_fx_pll.c lcr_fx_decide.c \
  lcr_fx_csr.c lcr_fx_top.c)
FLL_UNIT_C_SOURCES := -I dv/model $(PLL_UNIT_DIR)/lcr_fll_tb_dpi.c $(FLL_UNIT_MODEL_SRCS)
FLL_UNIT_STATS_SEED := 1
FLL_UNIT_STATS_WINDOWS ?= 64
FLL_UNIT_CONTROL_SEEDS := 2 3
FLL_UNIT_CONTROL_SEGMENTS ?= 12
FLL_UNIT_CONTROL_CLOCKS ?= 20000

.PHONY: test-fll-unit

# A log without its DONE line counts as one more failure.
test-fll-unit:
	@mkdir -p $(FLL_UNIT_BUILD)
	@pass=0; fail=0; \
	for seed in $(FLL_UNIT_STATS_SEED) $(FLL_UNIT_CONTROL_SEEDS); do \
	  log=$(FLL_UNIT_BUILD)/seed_$$seed.log; \
	  if [ $$seed = $(FLL_UNIT_STATS_SEED) ]; then plan=+STATS_WINDOWS=$(FLL_UNIT_STATS_WINDOWS); \
	  else plan=+STATS_WINDOWS=0; fi; \
	  $(call sim_run,$(FLL_UNIT_FILELIST),$(FLL_UNIT_C_SOURCES),$(FLL_UNIT_TOP),$$seed,+SEED=$$seed \
	    $$plan +CONTROL_SEGMENTS=$(FLL_UNIT_CONTROL_SEGMENTS) +CONTROL_CLOCKS=$(FLL_UNIT_CONTROL_CLOCKS)) \
	    > $$log 2>&1; \
	  grep -E '^(W |[0-9]+ +-?[0-9]|noise windows|clocks )' $$log; \
	  grep -E '^(PASS|FAIL) ' $$log; \
	  grep -E '^MISMATCH' $$log | head -n 5; \
	  pass=$$((pass + $$(grep -c '^PASS ' $$log))); \
	  fail=$$((fail + $$(grep -c '^FAIL ' $$log))); \
	  if ! grep -q '^DONE ' $$log; then fail=$$((fail + 1)); tail -n 5 $$log; \
	    echo "seed $$seed did not finish, log in $$log"; fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
