# looper-FE top-level testbench, included by the Makefile after tools/tools.mk and the
# looper-FE model's make include

LFE_TB_DIR := dv/tb
LFE_TB_BUILD := build/lfe_tb
LFE_TB_FILELIST := $(LFE_TB_DIR)/lfe_tb.f
LFE_TB_TOP := lfe_tb
LFE_TB_DUT := lfe_top
LFE_TB_MODEL_SRCS = $(or $(LFE_FX_DPI_SRCS),$(filter-out %_selftest.c,$(wildcard dv/model/lfe_fx_*.c)))
LFE_TB_C_SOURCES = -I dv/model $(LFE_TB_DIR)/lfe_tb_dpi.c dv/model/lcr_rng.c \
  dv/model/lfe_channel.c $(LFE_TB_MODEL_SRCS)
LFE_TB_C_SOURCES += $(LFE_TB_DIR)/lfe_tb_targets_dpi.c

TEST ?= smoke
SEED ?= 1
LANES ?= 32

# each run has its own log, named by the CI run or by its settings
LFE_TB_NAME ?= $(TEST)$(if $(MODE),_$(MODE))$(if $(filter-out 32,$(LANES)),_lanes$(LANES))_$(SEED)
LFE_TB_LOG = $(LFE_TB_BUILD)/$(LFE_TB_NAME).log
LFE_TB_DEFINES = $(call sim_define,LFE_TB_LANES,$(LANES))
LFE_TB_PLUSARGS = +TEST=$(TEST) +SEED=$(SEED) $(if $(ESN0_DB),+ESN0_DB=$(ESN0_DB)) \
  $(if $(PPM),+PPM=$(PPM)) $(if $(DF_MHZ),+DF_MHZ=$(DF_MHZ)) $(if $(MAX_STEP),+MAX_STEP=$(MAX_STEP)) \
  $(if $(SYNTH_LAT),+SYNTH_LAT=$(SYNTH_LAT)) $(if $(MODE),+MODE=$(MODE)) \
  $(if $(NBLK),+NBLK=$(NBLK)) $(if $(NOMODEL),+NOMODEL) $(if $(CMA_CFG),+CMA_CFG=$(CMA_CFG)) \
  $(if $(CONV_CFG),+CONV_CFG=$(CONV_CFG))

# XINIT=1 starts every register of the DUT from random values
LFE_TB_COMMAND = $(if $(XINIT),\
  $(call sim_run_xinit,$(LFE_TB_FILELIST),$(LFE_TB_C_SOURCES),$(LFE_TB_TOP),$(SEED),$(LFE_TB_DUT),$(LFE_TB_DEFINES) $(LFE_TB_PLUSARGS)),\
  $(call sim_run,$(LFE_TB_FILELIST),$(LFE_TB_C_SOURCES),$(LFE_TB_TOP),$(SEED),$(LFE_TB_DEFINES) $(LFE_TB_PLUSARGS)))

# CI runs, each a test and its settings. The bounds behind them:
#   smoke, low, long, sop, frozen, modes, enable, reset: the gate opens within 2^14 blocks
#     of the level settling, and decoded bits err no more than differential BPSK 3 dB
#     below the operating point plus five standard deviations (a wrong tributary, lane
#     order or latency errs on half the bits); in DUAL, X and Y carry different
#     tributaries;
#   acquire: smoke from the ends of the offset ranges, +-100 ppm and +-300 MHz (scaled by
#     N / 32 in the reduced builds), with the bounds above;
#   latency: every valid output beat comes from a delivered beat exactly 6 clocks earlier
#     and decodes against it, and each missing beat makes exactly one gap;
#   skew: converters 3, 0, 7 and 5 samples late decode once DESKEW delays each to 7, the
#     DC estimates come within a code of the offsets, and a missing beat costs two;
#   the rms sampling error against the channel's symbol centres stays under 1/8 symbol
#     at 32 lanes, sqrt(32 / N) times that at N lanes and never over 1/4 symbol;
#   maxstep: no code move beyond MAX_STEP and wraps within a factor of two of the offset's;
#   clip: the clip counters equal the clipped codes of the delivered beats, and with taps
#     of exactly 3 the saturation counters equal the output components at the rails;
#   missing, fade, lockloss, collide, holdgap, regs, commits: directed, exact to the clock
#     where the interface fixes it;
#   settings: monitor, convergence flag, modes and steps changed under traffic, each change
#     seen to take effect, with the model compare on every clock (the test fails without it);
#   sep_dual_3 and rho_dual_2 are smoke runs with MU_SEP 4 and SEP_SH 5, and with RHO_ON at
#     180/256, where the flag waits for the rho averages rather than the hold-off.
LFE_TB_TESTS := smoke_single_1 smoke_dual_2 xinit_3 acquire_single_4 acquire_dual_5 \
  acquire_dual_6 acquire_single_17 latency_1 missing_1 skew_1 clip_1 fade_1 lockloss_1 \
  enable_1 collide_1 holdgap_1 sop_dual_1 sop_single_2 maxstep1_1 maxstep2_2 maxstep3_3 \
  frozen_1 modes_1 commits_1 reset_1 regs_1 low_single_11 low_dual_10 long_single_7 \
  long_dual_8 settings_1 sep_dual_3 rho_dual_2
LFE_TB_RUN_smoke_single_1 := TEST=smoke SEED=1 MODE=single NBLK=16384
LFE_TB_RUN_smoke_dual_2 := TEST=smoke SEED=2 MODE=dual NBLK=16384
LFE_TB_RUN_xinit_3 := TEST=smoke SEED=3 MODE=dual NBLK=2048 XINIT=1
LFE_TB_RUN_acquire_single_4 := TEST=smoke SEED=4 MODE=single PPM=100 DF_MHZ=300
LFE_TB_RUN_acquire_dual_5 := TEST=smoke SEED=5 MODE=dual PPM=-100 DF_MHZ=-300
LFE_TB_RUN_acquire_dual_6 := TEST=smoke SEED=6 MODE=dual PPM=100 DF_MHZ=-300 SYNTH_LAT=2
LFE_TB_RUN_acquire_single_17 := TEST=smoke SEED=17 MODE=single PPM=-100 DF_MHZ=-30
LFE_TB_RUN_latency_1 := TEST=latency SEED=1
LFE_TB_RUN_missing_1 := TEST=missing SEED=1
LFE_TB_RUN_skew_1 := TEST=skew SEED=1 PPM=30
LFE_TB_RUN_clip_1 := TEST=clip SEED=1
LFE_TB_RUN_fade_1 := TEST=fade SEED=1 PPM=100
LFE_TB_RUN_lockloss_1 := TEST=lockloss SEED=1 PPM=-100
LFE_TB_RUN_enable_1 := TEST=enable SEED=1 NBLK=2048
LFE_TB_RUN_collide_1 := TEST=collide SEED=1
LFE_TB_RUN_holdgap_1 := TEST=holdgap SEED=1
LFE_TB_RUN_sop_dual_1 := TEST=sop SEED=1 MODE=dual PPM=100 DF_MHZ=200
LFE_TB_RUN_sop_single_2 := TEST=sop SEED=2 MODE=single PPM=-50
LFE_TB_RUN_maxstep1_1 := TEST=maxstep SEED=1 MAX_STEP=1 PPM=100
LFE_TB_RUN_maxstep2_2 := TEST=maxstep SEED=2 MAX_STEP=2 PPM=-100
LFE_TB_RUN_maxstep3_3 := TEST=maxstep SEED=3 MAX_STEP=3 PPM=100 SYNTH_LAT=2
LFE_TB_RUN_frozen_1 := TEST=frozen SEED=1 NBLK=2048
LFE_TB_RUN_modes_1 := TEST=modes SEED=1 NBLK=2048
LFE_TB_RUN_commits_1 := TEST=commits SEED=1
LFE_TB_RUN_reset_1 := TEST=reset SEED=1
LFE_TB_RUN_regs_1 := TEST=regs SEED=1
LFE_TB_RUN_low_single_11 := TEST=smoke SEED=11 MODE=single ESN0_DB=-5 NBLK=8192
LFE_TB_RUN_low_dual_10 := TEST=smoke SEED=10 MODE=dual ESN0_DB=0 NBLK=8192
LFE_TB_RUN_long_single_7 := TEST=smoke SEED=7 MODE=single PPM=60 DF_MHZ=120 NBLK=65536
LFE_TB_RUN_long_dual_8 := TEST=smoke SEED=8 MODE=dual PPM=-80 DF_MHZ=-200 NBLK=65536
LFE_TB_RUN_settings_1 := TEST=settings SEED=1
LFE_TB_RUN_sep_dual_3 := TEST=smoke SEED=3 MODE=dual NBLK=8192 CMA_CFG=000854A7
LFE_TB_RUN_rho_dual_2 := TEST=smoke SEED=2 MODE=dual NBLK=2048 CONV_CFG=10B4C090

# the reduced builds, with the same bounds
LFE_TB_TESTS_SMALL := lanes8_smoke_dual_1 lanes8_xinit_2 lanes8_acquire_single_33 \
  lanes8_latency_1 lanes8_fade_1 \
  lanes8_maxstep1_1 lanes8_reset_1 lanes8_regs_1 lanes4_smoke_single_1 lanes4_smoke_dual_2 \
  lanes4_xinit_3 lanes4_missing_1 lanes4_skew_2 lanes4_maxstep3_1 lanes4_regs_1 \
  lanes8_settings_2 lanes4_settings_3 lanes8_holdgap_1 lanes4_holdgap_1
LFE_TB_RUN_lanes8_smoke_dual_1 := TEST=smoke SEED=1 MODE=dual LANES=8
LFE_TB_RUN_lanes8_xinit_2 := TEST=smoke SEED=2 MODE=single NBLK=2048 XINIT=1 LANES=8
LFE_TB_RUN_lanes8_acquire_single_33 := TEST=smoke SEED=33 MODE=single PPM=75 DF_MHZ=-266.7 NBLK=2048 LANES=8
LFE_TB_RUN_lanes8_latency_1 := TEST=latency SEED=1 LANES=8
LFE_TB_RUN_lanes8_fade_1 := TEST=fade SEED=1 PPM=-100 LANES=8
LFE_TB_RUN_lanes8_maxstep1_1 := TEST=maxstep SEED=1 MAX_STEP=1 PPM=-100 LANES=8
LFE_TB_RUN_lanes8_reset_1 := TEST=reset SEED=1 LANES=8
LFE_TB_RUN_lanes8_regs_1 := TEST=regs SEED=1 LANES=8
LFE_TB_RUN_lanes4_smoke_single_1 := TEST=smoke SEED=1 MODE=single LANES=4
LFE_TB_RUN_lanes4_smoke_dual_2 := TEST=smoke SEED=2 MODE=dual LANES=4
LFE_TB_RUN_lanes4_xinit_3 := TEST=smoke SEED=3 MODE=dual NBLK=2048 XINIT=1 LANES=4
LFE_TB_RUN_lanes4_missing_1 := TEST=missing SEED=1 LANES=4
LFE_TB_RUN_lanes4_skew_2 := TEST=skew SEED=2 PPM=-70 LANES=4
LFE_TB_RUN_lanes4_maxstep3_1 := TEST=maxstep SEED=1 MAX_STEP=3 PPM=100 LANES=4
LFE_TB_RUN_lanes4_regs_1 := TEST=regs SEED=1 LANES=4
LFE_TB_RUN_lanes8_settings_2 := TEST=settings SEED=2 LANES=8
LFE_TB_RUN_lanes4_settings_3 := TEST=settings SEED=3 LANES=4
LFE_TB_RUN_lanes8_holdgap_1 := TEST=holdgap SEED=1 LANES=8
LFE_TB_RUN_lanes4_holdgap_1 := TEST=holdgap SEED=1 LANES=4

# Runs that fail today and stay in the suite, each with its reason and its first FAIL line
# in LFE_TB_KNOWN_LINE_<run>. lfe-test-top counts a listed run as a known failure only
# when it ends on exactly that line, by the rule of known_failure in tb.mk, and fails it
# otherwise, a pass included, so the list is kept current. None fails at present.
LFE_TB_KNOWN_FAIL :=

LFE_TB_JOBS ?= $(shell nproc)
LFE_TB_CI_DIR := $(LFE_TB_BUILD)/ci
LFE_TB_CI_RUNS := $(LFE_TB_TESTS) $(LFE_TB_TESTS_SMALL)
LFE_TB_CI_LONG := $(filter long_single_7 long_dual_8 smoke_single_1 smoke_dual_2 collide_1 fade_1 \
  sop_dual_1 frozen_1 modes_1 settings_1,$(LFE_TB_CI_RUNS))
LFE_TB_CI_SHORT := $(filter-out $(LFE_TB_CI_LONG),$(LFE_TB_CI_RUNS))

.PHONY: lfe-sim lfe-test-top

# A run passes only with a zero exit and a PASS line in its log.
lfe-sim:
	@mkdir -p $(LFE_TB_BUILD)
	@$(LFE_TB_COMMAND) > $(LFE_TB_LOG) 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL|MISMATCH|ERROR)' $(LFE_TB_LOG) | head -n 20; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS' $(LFE_TB_LOG); then \
	  echo "$(TEST) seed $(SEED) failed, log in $(LFE_TB_LOG)"; exit 1; fi

lfe-test-top:
	@rm -rf $(LFE_TB_CI_DIR); mkdir -p $(LFE_TB_CI_DIR)
	@$(MAKE) --no-print-directory -k -j $(LFE_TB_JOBS) -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix lfe-ci-run-,$(LFE_TB_CI_LONG) $(LFE_TB_CI_SHORT)) || true
	@pass=0; fail=0; known=0; \
	$(foreach run,$(filter-out $(LFE_TB_KNOWN_FAIL),$(LFE_TB_CI_RUNS)),\
	  if [ "$$(cat $(LFE_TB_CI_DIR)/$(run).status 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "FAILED $(run): $(LFE_TB_RUN_$(run))"; \
	    sed 's/^/  /' $(LFE_TB_CI_DIR)/$(run).out 2>/dev/null || echo "  no result"; fi;) \
	$(foreach run,$(filter $(LFE_TB_KNOWN_FAIL),$(LFE_TB_CI_RUNS)),\
	  result=$$(cat $(LFE_TB_CI_DIR)/$(run).status 2>/dev/null); \
	  if [ "$$result" = pass ]; then fail=$$((fail + 1)); \
	    echo "PASSED $(run), listed as a known failure: take it off LFE_TB_KNOWN_FAIL"; \
	  else \
	    if [ "$$result" = known ]; then known=$$((known + 1)); echo "known failure $(run): $(LFE_TB_RUN_$(run))"; \
	    else fail=$$((fail + 1)); echo "FAILED $(run), not as listed in LFE_TB_KNOWN_FAIL: $(LFE_TB_RUN_$(run))"; fi; \
	    sed 's/^/  /' $(LFE_TB_CI_DIR)/$(run).out 2>/dev/null || echo "  no result"; fi;) \
	echo "$$known known failures"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

define lfe_ci_run_rule
lfe-ci-run-$(1):
	@mkdir -p $$(LFE_TB_CI_DIR)
	@began=$$$$(date +%s); \
	$$(MAKE) --no-print-directory -f $$(firstword $$(MAKEFILE_LIST)) lfe-sim LFE_TB_NAME=$(1) \
	  $$(LFE_TB_RUN_$(1)) > $$(LFE_TB_CI_DIR)/$(1).out 2>&1; status=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - began )); \
	$$(call run_result,$(1),$$(LFE_TB_KNOWN_FAIL),$$(LFE_TB_BUILD)/$(1).log,$$(LFE_TB_KNOWN_LINE_$(1)),$$(LFE_TB_CI_DIR)/$(1).out); \
	echo $$$$result > $$(LFE_TB_CI_DIR)/$(1).status; \
	case $$$$result in pass) echo "pass $(1) in $$$$seconds s" ;; \
	  known) echo "known failure $(1) in $$$$seconds s" ;; *) echo "FAIL $(1) in $$$$seconds s" ;; esac
endef
$(foreach run,$(LFE_TB_CI_RUNS),$(eval $(call lfe_ci_run_rule,$(run))))
