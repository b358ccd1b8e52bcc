# Top-level testbench, included by the Makefile after tools/tools.mk

TB_DIR := dv/tb
TB_BUILD := build/tb
TB_FILELIST := $(TB_DIR)/lcr_tb.f
TB_TOP := lcr_tb
TB_DUT := lcr_top
TB_FX_SRCS := $(addprefix dv/model/lcr_fx_,ingress.c agc.c nco_rot.c pll.c decide.c csr.c top.c)
TB_MODEL_SRCS := $(addprefix dv/model/,lcr_rng.c lcr_channel.c lcr_coeffs.c) \
  $(or $(FX_SRCS),$(TB_FX_SRCS))
TB_C_SOURCES := -I sw -I dv/model $(TB_DIR)/lcr_tb_dpi.c $(TB_MODEL_SRCS)

TEST ?= smoke
SEED ?= 1
TB_LOG = $(TB_BUILD)/$(TEST)_$(SEED).log
TB_PLUSARGS = +TEST=$(TEST) +SEED=$(SEED) $(if $(DF_MHZ),+DF_MHZ=$(DF_MHZ)) \
  $(if $(ESN0_DB),+ESN0_DB=$(ESN0_DB)) $(if $(BLT),+BLT=$(BLT)) $(if $(NSYM),+NSYM=$(NSYM)) \
  $(if $(NOMODEL),+NOMODEL)

# XINIT=1 starts every register of the DUT from random values
TB_COMMAND = $(if $(XINIT),\
  $(call sim_run_xinit,$(TB_FILELIST),$(TB_C_SOURCES),$(TB_TOP),$(SEED),$(TB_DUT),$(TB_PLUSARGS)),\
  $(call sim_run,$(TB_FILELIST),$(TB_C_SOURCES),$(TB_TOP),$(SEED),$(TB_PLUSARGS)))

# CI runs, each a test, a seed and its arguments, with the seed naming the log. The bounds
# behind them:
#   smoke: decoded bit errors at most the coherent DBPSK count 1 dB below the operating
#     point plus five standard deviations (a wrong decoder makes half the bits wrong);
#   pullin: within a factor of two of (8), and a run is deterministic for its seed;
#   variance: the loop error decorrelates in about 1 / (2 BLT) symbols, so 2^20 symbols
#     hold at least 1000 independent samples and the estimate spreads by about 0.2 dB,
#     a fifth of the 1 dB window;
#   variance at -5 dB: lock must hold over 2^22 symbols, slips are reported.
TB_TESTS := smoke_1 xinit_2 latency_1 errors_1 reset_1 pullin_5 pullin_10 \
  variance_1 variance_2 variance_3 variance_4 variance_5
TB_RUN_smoke_1 := TEST=smoke SEED=1 NSYM=131072
TB_RUN_xinit_2 := TEST=smoke SEED=2 NSYM=65536 XINIT=1
TB_RUN_latency_1 := TEST=latency SEED=1 NSYM=640000
TB_RUN_errors_1 := TEST=errors SEED=1
TB_RUN_reset_1 := TEST=reset SEED=1
TB_RUN_pullin_5 := TEST=pullin SEED=5 DF_MHZ=5 BLT=0.001 ESN0_DB=10
TB_RUN_pullin_10 := TEST=pullin SEED=10 DF_MHZ=10 BLT=0.001 ESN0_DB=10
TB_RUN_variance_1 := TEST=variance SEED=1 BLT=0.001 ESN0_DB=10 NSYM=1048576
TB_RUN_variance_2 := TEST=variance SEED=2 BLT=0.0005 ESN0_DB=10 NSYM=1048576
TB_RUN_variance_3 := TEST=variance SEED=3 BLT=0.001 ESN0_DB=0 NSYM=1048576
TB_RUN_variance_4 := TEST=variance SEED=4 BLT=0.0005 ESN0_DB=0 NSYM=1048576
TB_RUN_variance_5 := TEST=variance SEED=5 BLT=0.0005 ESN0_DB=-5 NSYM=4194304

.PHONY: sim test-top

# A run passes only with a zero exit and a PASS line in its log.
sim:
	@mkdir -p $(TB_BUILD)
	@$(TB_COMMAND) > $(TB_LOG) 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL|MISMATCH)' $(TB_LOG) | head -n 20; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS' $(TB_LOG); then \
	  echo "$(TEST) seed $(SEED) failed, log in $(TB_LOG)"; exit 1; fi

test-top:
	@pass=0; fail=0; \
	$(foreach run,$(TB_TESTS),\
	  if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) sim $(TB_RUN_$(run)); then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); fi;) \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
