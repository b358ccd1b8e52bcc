# Chain testbench, looper-FE into looper-CR, included by the Makefile after tools/tools.mk

CHAIN_DIR := dv/tb/chain
CHAIN_BUILD := build/chain
CHAIN_TOP := lfe_chain_tb
CHAIN_C_SOURCES := -I sw -I dv/model $(CHAIN_DIR)/lfe_chain_dpi.c dv/model/lfe_channel.c \
  dv/model/lcr_rng.c dv/model/lcr_coeffs.c

# Both RTL lists carry the shared reset, commit and table modules, so they are merged
# into one list with every line once, ahead of the testbench's own list.
CHAIN_RTL_LIST := $(CHAIN_BUILD)/chain_rtl.f
CHAIN_FILELIST = $(CHAIN_RTL_LIST) -f $(CHAIN_DIR)/lfe_chain_tb.f
chain_rtl_list = mkdir -p $(dir $(CHAIN_RTL_LIST)) && awk '!seen[$$0]++' rtl/lcr.f rtl/lfe.f > $(CHAIN_RTL_LIST)

# looper-FE's bound checkers, from their file list once there is one
CHAIN_FE_CHECKERS = $(if $(wildcard dv/checkers/lfe_checkers.f),-f dv/checkers/lfe_checkers.f,\
  $(sort $(wildcard dv/checkers/lfe_*_checker.sv)) $(sort $(wildcard dv/checkers/lfe_*_bind.sv)))

# A run is a list of NAME=value words: TEST, SEED and LANES, and the plusargs below.
CHAIN_PLUSARG_NAMES := DF_MHZ ESN0_DB NSYM PPM BLT SYNTH_LAT TLOCK_SH
chain_get = $(patsubst $(1)=%,%,$(filter $(1)=%,$(2)))
chain_lanes = $(or $(call chain_get,LANES,$(1)),32)
chain_words = $(call sim_define,LFE_CHAIN_LANES,$(call chain_lanes,$(1))) \
  $(if $(filter dual,$(call chain_get,TEST,$(1))),$(call sim_define,LFE_CHAIN_DUAL,1)) \
  $(CHAIN_FE_CHECKERS) +TEST=$(call chain_get,TEST,$(1)) +SEED=$(call chain_get,SEED,$(1)) \
  $(foreach name,$(CHAIN_PLUSARG_NAMES),$(if $(call chain_get,$(name),$(1)),+$(name)=$(call chain_get,$(name),$(1))))

# $(call chain_command,run,log)
chain_command = $(call sim_run,$(CHAIN_FILELIST),$(CHAIN_C_SOURCES),$(CHAIN_TOP),$(call chain_get,SEED,$(1)),$(call chain_words,$(1))) > $(2) 2>&1

# $(call chain_passed,log), true for a zero exit (in $$status) and a PASS line
chain_passed = [ $$status -eq 0 ] && grep -q '^PASS' $(1)

CHAIN_RUN = TEST=$(TEST) SEED=$(SEED) LANES=$(LANES) \
  $(foreach name,$(CHAIN_PLUSARG_NAMES),$(if $($(name)),$(name)=$($(name))))
CHAIN_NAME ?= $(TEST)$(if $(DF_MHZ),_$(DF_MHZ)MHz)$(if $(ESN0_DB),_$(ESN0_DB)dB)$(if $(filter-out 32,$(LANES)),_lanes$(LANES))_$(SEED)
CHAIN_LOG = $(CHAIN_BUILD)/$(CHAIN_NAME).log

# CI runs at 8 lanes, one after the other, about a minute in all. Offsets are the share of
# fs/4 that +-300 MHz is at 32 lanes, and 2^20 symbols at 8 lanes hold lock over as many
# clocks as 2^22 do at 32. The timing lock detector of the front end averages blocks, so
# at 8 lanes it sees a quarter of the symbols per block. chain_lowsnr_reset runs the reset
# averaging, 2^13 blocks, and chain_lowsnr_1 sets TLOCK_CFG.SH to 15, which spans as many
# symbols as the reset does at 32 lanes.
CHAIN_CI_RUNS := chain_acquire_1 chain_acquire_2 chain_dual_3 chain_lowsnr_1 chain_lowsnr_reset
CHAIN_CI_chain_acquire_1 := TEST=acquire SEED=1 LANES=8 DF_MHZ=75
CHAIN_CI_chain_acquire_2 := TEST=acquire SEED=2 LANES=8 DF_MHZ=-75
CHAIN_CI_chain_dual_3 := TEST=dual SEED=3 LANES=8 DF_MHZ=75
CHAIN_CI_chain_lowsnr_1 := TEST=lowsnr SEED=1 LANES=8 NSYM=1048576 TLOCK_SH=15
CHAIN_CI_chain_lowsnr_reset := TEST=lowsnr SEED=1 LANES=8 NSYM=1048576

# Runs that fail today and stay in the suite, each with its first FAIL line. chain-test
# counts a listed run as a known failure only when it ends on exactly that line, by the
# rule of known_failure in tb.mk, and fails it otherwise, a pass included.
CHAIN_KNOWN_FAIL := chain_lowsnr_1

# chain_lowsnr_1 loses the front end's timing lock twice at -5 dB with the 2^15-block
# average, so the gate closes and looper-CR reacquires on missing beats
CHAIN_KNOWN_LINE_chain_lowsnr_1 := FAIL lowsnr: 6 failed checks; BLT 0.0005, -5.0 dB, 0.00 MHz, \
  100 ppm, SINGLE, 1048576 symbols: looper-FE: gate open 56152 blocks after level settling, \
  state 2, 2 timing lock losses; looper-CR X: lock lost, 0 lock losses, slips counted +0/-0 \
  against +0/-0 of the carrier, 24420 bit errors in 56943 bits (bound 22185), 28534 against \
  the other tributary, phase error rms 0.0160 max 0.0593 cycles

# Target 6 at 32 lanes, outside CI: acquisition from either end of the range at 10 dB, and
# lock at -5 dB over 2^22 symbols. Two runs go at a time.
CHAIN_TARGET6_RUNS := target6_acquire_p300 target6_acquire_m300 target6_lowsnr target6_dual
CHAIN_T6_target6_acquire_p300 := TEST=acquire SEED=3 DF_MHZ=300
CHAIN_T6_target6_acquire_m300 := TEST=acquire SEED=4 DF_MHZ=-300
CHAIN_T6_target6_lowsnr := TEST=lowsnr SEED=9 NSYM=4194304
CHAIN_T6_target6_dual := TEST=dual SEED=5 DF_MHZ=300

.PHONY: chain-sim chain-test chain-target6

chain-sim:
	@mkdir -p $(CHAIN_BUILD)
	@$(chain_rtl_list)
	@$(call chain_command,$(CHAIN_RUN),$(CHAIN_LOG)); status=$$?; \
	grep -E '^(ACQUIRE|PASS|FAIL|ERROR)' $(CHAIN_LOG) | head -n 20; \
	if ! $(call chain_passed,$(CHAIN_LOG)); then \
	  echo "$(TEST) seed $(SEED) failed, log in $(CHAIN_LOG)"; exit 1; fi

chain-test:
	@mkdir -p $(CHAIN_BUILD)/ci
	@$(chain_rtl_list)
	@pass=0; fail=0; known=0; \
	$(foreach run,$(CHAIN_CI_RUNS),\
	  log=$(CHAIN_BUILD)/ci/$(run).log; \
	  $(call chain_command,$(CHAIN_CI_$(run)),$$log); status=$$?; \
	  if $(call chain_passed,$$log); then \
	    if [ -n "$(filter $(run),$(CHAIN_KNOWN_FAIL))" ]; then fail=$$((fail + 1)); \
	      echo "PASSED $(run), listed as a known failure: take it off CHAIN_KNOWN_FAIL"; \
	    else pass=$$((pass + 1)); echo "pass $(run)"; fi; \
	  else \
	    if [ -z "$(filter $(run),$(CHAIN_KNOWN_FAIL))" ]; then fail=$$((fail + 1)); \
	      echo "FAILED $(run): $(CHAIN_CI_$(run)), log in $$log"; \
	    elif verdict=$$($(call known_failure,$$log,$(CHAIN_KNOWN_LINE_$(run)))); then \
	      known=$$((known + 1)); echo "known failure $(run): $(CHAIN_CI_$(run))"; \
	    else fail=$$((fail + 1)); \
	      echo "FAILED $(run), not as listed in CHAIN_KNOWN_FAIL: $(CHAIN_CI_$(run)), log in $$log"; \
	      echo "  $$verdict"; fi; \
	    { grep -m1 '^FAIL' $$log; grep '^ERROR' $$log | head -n 5; } | sed 's/^/  /'; \
	  fi;) \
	echo "$$known known failures"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

chain-target6:
	@mkdir -p $(CHAIN_BUILD)/target6
	@$(chain_rtl_list)
	@$(foreach pair,$(shell seq 1 2 $(words $(CHAIN_TARGET6_RUNS))),\
	  $(foreach run,$(wordlist $(pair),$(shell expr $(pair) + 1),$(CHAIN_TARGET6_RUNS)),\
	    ( log=$(CHAIN_BUILD)/target6/$(run).log; \
	      $(call chain_command,$(CHAIN_T6_$(run)),$$log); status=$$?; \
	      if $(call chain_passed,$$log); then echo pass > $$log.status; \
	      else echo fail > $$log.status; fi ) & ) wait;) true
	@fail=0; \
	$(foreach run,$(CHAIN_TARGET6_RUNS),\
	  log=$(CHAIN_BUILD)/target6/$(run).log; \
	  echo "$(run) ($(CHAIN_T6_$(run))): $$(cat $$log.status 2>/dev/null || echo 'no result')"; \
	  grep -E '^(PASS|FAIL|ERROR)' $$log | head -n 8 | sed 's/^/  /'; \
	  [ "$$(cat $$log.status 2>/dev/null)" = pass ] || fail=$$((fail + 1));) \
	echo "Target 6 runs: $$(( $(words $(CHAIN_TARGET6_RUNS)) - fail )) of $(words $(CHAIN_TARGET6_RUNS)) passed"; \
	[ $$fail -eq 0 ]
