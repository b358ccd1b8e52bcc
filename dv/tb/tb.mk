# Top-level testbench, included by the Makefile after tools/tools.mk

TB_DIR := dv/tb
TB_BUILD := build/tb
TB_FILELIST := $(TB_DIR)/lcr_tb.f
TB_TOP := lcr_tb
TB_DUT := lcr_top
TB_FX_SRCS := $(addprefix dv/model/lcr_fx_,ingress.c agc.c doppler.c nco_rot.c fll.c pll.c decide.c csr.c top.c)
TB_MODEL_SRCS := $(addprefix dv/model/,lcr_rng.c lcr_channel.c lcr_coeffs.c) \
  $(or $(FX_SRCS),$(TB_FX_SRCS))
TB_C_SOURCES := -I sw -I dv/model $(TB_DIR)/lcr_tb_dpi.c $(TB_DIR)/lcr_tb_dpi_units.c \
  $(TB_MODEL_SRCS)

TEST ?= smoke
SEED ?= 1
LANES ?= 32

# runs of a reduced build keep their logs apart from the full-size ones
TB_LANE_TAG = $(if $(filter-out 32,$(LANES)),_lanes$(LANES))
TB_LOG = $(TB_BUILD)/$(TEST)$(TB_LANE_TAG)_$(SEED).log
TB_DEFINES = $(call sim_define,LCR_TB_LANES,$(LANES))
TB_PLUSARGS = +TEST=$(TEST) +SEED=$(SEED) $(if $(DF_MHZ),+DF_MHZ=$(DF_MHZ)) \
  $(if $(ESN0_DB),+ESN0_DB=$(ESN0_DB)) $(if $(BLT),+BLT=$(BLT)) $(if $(NSYM),+NSYM=$(NSYM)) \
  $(if $(LINEWIDTH_HZ),+LINEWIDTH_HZ=$(LINEWIDTH_HZ)) $(if $(SLIP_SH),+SLIP_SH=$(SLIP_SH)) \
  $(if $(NOMODEL),+NOMODEL)

# XINIT=1 starts every register of the DUT from random values
TB_COMMAND = $(if $(XINIT),\
  $(call sim_run_xinit,$(TB_FILELIST),$(TB_C_SOURCES),$(TB_TOP),$(SEED),$(TB_DUT),$(TB_DEFINES) $(TB_PLUSARGS)),\
  $(call sim_run,$(TB_FILELIST),$(TB_C_SOURCES),$(TB_TOP),$(SEED),$(TB_DEFINES) $(TB_PLUSARGS)))

# CI runs, each a test, a seed and its arguments, with the seed naming the log. The bounds
# behind them:
#   smoke: decoded bit errors at most the coherent DBPSK count 1 dB below the operating
#     point plus five standard deviations (a wrong decoder makes half the bits wrong);
#   pullin: within a factor of two of (8), and a run is deterministic for its seed;
#   variance: the loop error decorrelates in about 1 / (2 BLT) symbols, so 2^20 symbols
#     hold at least 1000 independent samples and the estimate spreads by about 0.2 dB,
#     a fifth of the 1 dB window;
#   variance at -5 dB: lock must hold over 2^22 symbols. At every Es/N0 each slip count
#     needs a slip of the carrier within 4 * 2^SLIP_SH blocks, and each isolated slip a
#     count, as in phasenoise;
#   acquire: lock within 2^18 symbols of AGC settling from either end of the range, every
#     cycle equal to the model (the 20-seed sweep runs without the model);
#   doppler, handoff, clamp and misc: directed, exact to the edge, no statistics;
#   fade: decoded bit errors after each recovery within the smoke bound at the faded
#     Es/N0, lock losses counted exactly;
#   pijump: at 20 dB the coherent DBPSK rate is below 1e-40, so over 2^17 bits any error
#     besides the jump's own is a fault;
#   modes: the exits from PLL_ACQ, forced gears, the linear detector, a slip each way and
#     a lock loss, with every loop step recomputed from the rotated samples, and a walk of
#     every register, all exact to the edge;
#   nco: directed, lane phases of valid slots put exactly on 2^21 - 1 and 2^21 modulo
#     2^22, where one phase LSB moves the table index, at least 8 of them;
#   settle: directed, the settled flag of a SETTLE_N commit exact to the edge both ways,
#     then 200 random commits of TOL and SETTLE_N, every cycle equal to the model;
#   slips: natural slips at -10 dB and BLT 0.001 with the reset slip settings, where the
#     seed gives a few with lock held. The block's positive and negative counts must equal
#     the slips of the carrier phase, which the decoded bits must confirm;
#   phasenoise: natural slips from laser phase noise at -5 dB with the reset slip settings,
#     at least ten per run and lock held, with lock thresholds set for the lock statistic
#     that phase noise leaves. Each slip with no other within 4 * 2^SLIP_SH blocks (32 at
#     reset) must flip the decoded bits between its pi/2 crossing and the slip itself, with
#     8 blocks of slack for the flip detector, and be counted once with its direction within
#     that window, in the counters and the tuser marks, and no count may lack a slip. The runs
#     take about 60 s (BLT 0.001, 2^24 symbols) and 90 s (BLT 0.0005, 2^25 symbols).
TB_TESTS := smoke_1 xinit_2 latency_1 errors_1 reset_1 pullin_5 pullin_10 \
  variance_1 variance_2 variance_3 variance_4 variance_5 \
  acquire_3 acquire_4 doppler_1 handoff_1 clamp_1 fade_11 pijump_1 misc_1 modes_1 nco_1 \
  settle_1 slips_10 phasenoise_1 phasenoise_16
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
TB_RUN_acquire_3 := TEST=acquire SEED=3 DF_MHZ=300 ESN0_DB=10
TB_RUN_acquire_4 := TEST=acquire SEED=4 DF_MHZ=-300 ESN0_DB=10
TB_RUN_doppler_1 := TEST=doppler SEED=1
TB_RUN_handoff_1 := TEST=handoff SEED=1
TB_RUN_clamp_1 := TEST=clamp SEED=1
TB_RUN_fade_11 := TEST=fade SEED=11 ESN0_DB=6
TB_RUN_pijump_1 := TEST=pijump SEED=1
TB_RUN_misc_1 := TEST=misc SEED=1
TB_RUN_modes_1 := TEST=modes SEED=1
TB_RUN_nco_1 := TEST=nco SEED=1
TB_RUN_settle_1 := TEST=settle SEED=1
TB_RUN_slips_10 := TEST=slips SEED=10 ESN0_DB=-10 BLT=0.001 NSYM=1048576
TB_RUN_phasenoise_1 := TEST=phasenoise SEED=1 BLT=0.001 LINEWIDTH_HZ=129000 NSYM=16777216
TB_RUN_phasenoise_16 := TEST=phasenoise SEED=16 BLT=0.0005 LINEWIDTH_HZ=78000 NSYM=33554432

# Runs that fail today and stay in the suite, each with a line in the README's known
# issues and its first FAIL line below. A listed run is a known failure only when it ends
# on exactly that line, with no MISMATCH, no error of the simulator or its assertions, no
# unknown value and no watchdog. Any other end fails test-top, a pass included, so the
# list is kept current. The known_failure function below holds the rule, for lfe_tb.mk and
# chain.mk as well.
TB_KNOWN_FAIL := slips_10 phasenoise_1 phasenoise_16

# slips_10 misses 2 of its 3 slips and counts 4 that did not happen
TB_KNOWN_LINE_slips_10 := FAIL slips: 1 failed checks, 0 output errors; BLT 0.001 at -10.0 dB \
  over 1047553 symbols, SLIP_SH 3: carrier slips 2 positive and 1 negative, 3 pi flips in the \
  decoded bits, block counted 4 and 1 (2 slips missed, 4 extra); lock statistic 0.0741 \
  (lowest 0.0319), lock lost 0 times, 34234 cycles equal to the model
# phasenoise_1 misses one isolated slip with lock held
TB_KNOWN_LINE_phasenoise_1 := FAIL phasenoise: 1 failed checks, 0 output errors; BLT 0.001 at \
  -5.0 dB over 16776193 symbols, linewidth 129.0 kHz, SLIP_SH 3: carrier slips 6 positive and \
  10 negative (0 within 32 blocks of another), 16 pi flips in the decoded bits (0 without a \
  slip), block counted 6 and 9: 15 matched, 1 missed (1 with lock held), 0 merged, 0 extra; \
  lock statistic 0.1817 (lowest 0.0815), lock lost 0 times, 525688 cycles equal to the model
# phasenoise_16 counts all of its slips but loses lock 5 times
TB_KNOWN_LINE_phasenoise_16 := FAIL phasenoise: 1 failed checks, 0 output errors; BLT 0.0005 \
  at -5.0 dB over 33553409 symbols, linewidth 78.0 kHz, SLIP_SH 3: carrier slips 8 positive \
  and 11 negative (0 within 32 blocks of another), 28 pi flips in the decoded bits (9 without \
  a slip), block counted 8 and 11: 19 matched, 0 missed (0 with lock held), 0 merged, 0 \
  extra; lock statistic 0.1906 (lowest 0.0151), lock lost 5 times, 1050914 cycles equal to \
  the model

# $(call known_failure,log,first_fail_line), true when the log ends on exactly that FAIL
# line with none of the faults above, and otherwise printing why not
known_failure = python3 scripts/known_failure.py $(1) '$(2)' --sim-error '$(SIM_ERROR_LINE)' \
  --sim-fatal '$(SIM_FATAL_LINE)'

# $(call run_result,run,known_list,log,first_fail_line,out), shell that sets result to
# pass, known or fail from a run's exit status in status, for test-top and lfe-test-top
run_result = if [ $$status -eq 0 ]; then result=pass; \
  elif [ -z "$(filter $(1),$(2))" ]; then result=fail; \
  elif $(call known_failure,$(3),$(4)) >> $(5); then result=known; \
  else result=fail; fi

# Runs of the 8-lane build, which is the size that goes through layout and netlist
# simulation, with the bounds above. Offsets are in Hz at 768 MBaud: the pull-in from
# 2.5 MHz takes as many symbols by (8) as 10 MHz does at 32 lanes, and 75 MHz is the
# same share of fs/4 as 300 MHz at 32 lanes. At -5 dB 2^20 symbols keep lock over as
# many clocks as 2^22 do at 32 lanes, and the reset SLIP_SH of 5 averages over the same
# 256 symbols as 3 does at 32 lanes.
TB_TESTS_LANES8 := lanes8_smoke_1 lanes8_xinit_2 lanes8_latency_1 lanes8_errors_1 \
  lanes8_reset_1 lanes8_pullin_5 lanes8_variance_1 lanes8_variance_5 lanes8_acquire_3 \
  lanes8_acquire_4 lanes8_doppler_1 lanes8_handoff_1 lanes8_clamp_1 lanes8_fade_11 \
  lanes8_fade_13 lanes8_pijump_1 lanes8_misc_1 lanes8_modes_1 lanes8_nco_1 lanes8_settle_1
TB_RUN_lanes8_smoke_1 := TEST=smoke SEED=1 NSYM=131072 LANES=8
TB_RUN_lanes8_xinit_2 := TEST=smoke SEED=2 NSYM=65536 XINIT=1 LANES=8
TB_RUN_lanes8_latency_1 := TEST=latency SEED=1 NSYM=160000 LANES=8
TB_RUN_lanes8_errors_1 := TEST=errors SEED=1 LANES=8
TB_RUN_lanes8_reset_1 := TEST=reset SEED=1 LANES=8
TB_RUN_lanes8_pullin_5 := TEST=pullin SEED=5 DF_MHZ=2.5 BLT=0.001 ESN0_DB=10 LANES=8
TB_RUN_lanes8_variance_1 := TEST=variance SEED=1 BLT=0.001 ESN0_DB=10 NSYM=1048576 LANES=8
TB_RUN_lanes8_variance_5 := TEST=variance SEED=5 BLT=0.0005 ESN0_DB=-5 NSYM=1048576 LANES=8
TB_RUN_lanes8_acquire_3 := TEST=acquire SEED=3 DF_MHZ=75 ESN0_DB=10 LANES=8
TB_RUN_lanes8_acquire_4 := TEST=acquire SEED=4 DF_MHZ=-75 ESN0_DB=10 LANES=8
TB_RUN_lanes8_doppler_1 := TEST=doppler SEED=1 LANES=8
TB_RUN_lanes8_handoff_1 := TEST=handoff SEED=1 LANES=8
TB_RUN_lanes8_clamp_1 := TEST=clamp SEED=1 LANES=8
TB_RUN_lanes8_fade_11 := TEST=fade SEED=11 ESN0_DB=6 LANES=8
# Seed 13 gains lock 3 blocks into PLL_ACQ after the lasting drop, and loses it again, when
# the lock flag may rise before the lock averages hold 2^LOCK_SH blocks.
TB_RUN_lanes8_fade_13 := TEST=fade SEED=13 ESN0_DB=6 LANES=8
TB_RUN_lanes8_pijump_1 := TEST=pijump SEED=1 LANES=8
TB_RUN_lanes8_misc_1 := TEST=misc SEED=1 LANES=8
TB_RUN_lanes8_modes_1 := TEST=modes SEED=1 LANES=8
TB_RUN_lanes8_nco_1 := TEST=nco SEED=1 LANES=8
TB_RUN_lanes8_settle_1 := TEST=settle SEED=1 LANES=8

# Acquisition sweep of Target 2: 20 seeds with offsets spread evenly over -300 to +300 MHz
# at 10 dB. It runs without the model, which the acquire runs above compare.
SWEEP_SEEDS := $(shell seq 1 20)
sweep_offset = $(shell awk 'BEGIN { printf "%.2f", -300 + 600 * ($(1) - 1) / 19 }')

# make test-top runs the CI runs and the sweep's seeds side by side, TB_JOBS at a time,
# longest first. Each run leaves its log, named after the run, a .out file with what make
# sim printed and a .status file holding pass, fail or known.
TB_JOBS ?= $(shell nproc)
TB_CI_DIR := $(TB_BUILD)/ci
TB_CI_RUNS := $(TB_TESTS) $(TB_TESTS_LANES8)
TB_CI_LONG := $(filter phasenoise_16,$(TB_CI_RUNS)) $(filter phasenoise_1,$(TB_CI_RUNS)) \
  $(filter variance_5 acquire_3 acquire_4 latency_1,$(TB_CI_RUNS))
TB_CI_SHORT := $(filter-out $(TB_CI_LONG),$(TB_CI_RUNS))

.PHONY: sim test-top acquire-sweep sweep-runs sweep-summary

# A run passes only with a zero exit and a PASS line in its log.
sim:
	@mkdir -p $(TB_BUILD)
	@$(TB_COMMAND) > $(TB_LOG) 2>&1; status=$$?; \
	grep -E '^(PASS|FAIL|MISMATCH)' $(TB_LOG) | head -n 20; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS' $(TB_LOG); then \
	  echo "$(TEST) seed $(SEED) failed, log in $(TB_LOG)"; exit 1; fi

test-top:
	@rm -rf $(TB_CI_DIR) $(TB_BUILD)/sweep_*.status; mkdir -p $(TB_CI_DIR)
	@$(MAKE) --no-print-directory -k -j $(TB_JOBS) -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix ci-run-,$(TB_CI_LONG)) $(addprefix sweep-seed-,$(SWEEP_SEEDS)) \
	  $(addprefix ci-run-,$(TB_CI_SHORT)) || true
	@pass=0; fail=0; known=0; \
	$(foreach run,$(filter-out $(TB_KNOWN_FAIL),$(TB_CI_RUNS)),\
	  if [ "$$(cat $(TB_CI_DIR)/$(run).status 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "FAILED $(run): $(TB_RUN_$(run))"; \
	    sed 's/^/  /' $(TB_CI_DIR)/$(run).out 2>/dev/null || echo "  no result"; fi;) \
	$(foreach run,$(filter $(TB_KNOWN_FAIL),$(TB_CI_RUNS)),\
	  result=$$(cat $(TB_CI_DIR)/$(run).status 2>/dev/null); \
	  if [ "$$result" = pass ]; then fail=$$((fail + 1)); \
	    echo "PASSED $(run), listed as a known failure: take it off TB_KNOWN_FAIL"; \
	  else \
	    if [ "$$result" = known ]; then known=$$((known + 1)); echo "known failure $(run): $(TB_RUN_$(run))"; \
	    else fail=$$((fail + 1)); echo "FAILED $(run), not as listed in TB_KNOWN_FAIL: $(TB_RUN_$(run))"; fi; \
	    sed 's/^/  /' $(TB_CI_DIR)/$(run).out 2>/dev/null || echo "  no result"; fi;) \
	if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) sweep-summary; then \
	  pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	echo "$$known known failures, each in the README's known issues"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

define ci_run_rule
ci-run-$(1):
	@mkdir -p $$(TB_CI_DIR)
	@log=$$(TB_BUILD)/$(1).log; out=$$(TB_CI_DIR)/$(1).out; \
	$$(MAKE) --no-print-directory -f $$(firstword $$(MAKEFILE_LIST)) sim $$(TB_RUN_$(1)) \
	  TB_LOG=$$$$log > $$$$out 2>&1; status=$$$$?; \
	$$(call run_result,$(1),$$(TB_KNOWN_FAIL),$$$$log,$$(TB_KNOWN_LINE_$(1)),$$$$out); \
	echo $$$$result > $$(TB_CI_DIR)/$(1).status; \
	case $$$$result in pass) echo "pass $(1)" ;; known) echo "known failure $(1)" ;; *) echo "FAIL $(1)" ;; esac
endef
$(foreach run,$(TB_CI_RUNS),$(eval $(call ci_run_rule,$(run))))

# One seed of the sweep. A run that lacks its ACQUIRE line, fails a check or exits with
# an error counts against the sweep.
sweep-seed-%:
	@mkdir -p $(TB_BUILD)
	@log=$(TB_BUILD)/sweep_$*.log; \
	$(call sim_run,$(TB_FILELIST),$(TB_C_SOURCES),$(TB_TOP),$*,+TEST=acquire +SEED=$* +DF_MHZ=$(call sweep_offset,$*) +ESN0_DB=10 +NOMODEL) > $$log 2>&1; \
	status=$$?; line=$$(grep -m1 '^ACQUIRE' $$log); \
	if [ $$status -ne 0 ] || ! grep -q '^PASS' $$log || [ -z "$$line" ]; then \
	  echo "failed: seed $*, $(call sweep_offset,$*) MHz, exit status $$status: $${line:-no result}, log in $$log" \
	    > $(TB_BUILD)/sweep_$*.status; \
	else echo "$$line" > $(TB_BUILD)/sweep_$*.status; fi

sweep-runs: $(addprefix sweep-seed-,$(SWEEP_SEEDS))

sweep-summary:
	@misses=0; rm -f $(TB_BUILD)/sweep.txt; \
	for s in $(SWEEP_SEEDS); do \
	  line=$$(cat $(TB_BUILD)/sweep_$$s.status 2>/dev/null); \
	  case "$$line" in \
	    ACQUIRE*) echo "$$line" >> $(TB_BUILD)/sweep.txt ;; \
	    "") misses=$$((misses + 1)); echo "failed: seed $$s, no result" ;; \
	    *) misses=$$((misses + 1)); echo "$$line" ;; \
	  esac; \
	done; \
	worst=$$(sort -t' ' -k8,8n $(TB_BUILD)/sweep.txt 2>/dev/null | tail -n 1); \
	echo "acquisition sweep, model compare off (+NOMODEL): $$(($(words $(SWEEP_SEEDS)) - misses)) of $(words $(SWEEP_SEEDS)) seeds passed, each locking within 2^18 symbols"; \
	echo "worst case: $${worst:-none}"; \
	[ $$misses -eq 0 ]

acquire-sweep:
	@rm -f $(TB_BUILD)/sweep_*.status
	@$(MAKE) --no-print-directory -k -j $(TB_JOBS) -f $(firstword $(MAKEFILE_LIST)) sweep-runs || true
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) sweep-summary
