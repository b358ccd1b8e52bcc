# lcr_pll unit testbench, included by the Makefile after tools/tools.mk

PLL_UNIT_DIR := dv/tb/unit
PLL_UNIT_BUILD := build/pll_unit
PLL_UNIT_FILELIST := $(PLL_UNIT_DIR)/lcr_pll_tb.f
PLL_UNIT_TOP := lcr_pll_tb
PLL_UNIT_MODEL_SRCS := $(addprefix dv/model/,lcr_rng.c lcr_fx_ingress.c lcr_fx_agc.c \
  lcr_fx_nco_rot.c lcr_fx_pll.c lcr_fx_decide.c lcr_fx_csr.c lcr_fx_top.c)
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
