# looper-FE Targets 2 to 5 at the top level, outside CI, included after dv/tb/lfe_tb.mk

LFE_TGT_BUILD := build/lfe_targets
LFE_TGT_FILELIST ?= $(LFE_TB_FILELIST)
LFE_TGT_C_SOURCES = $(LFE_TB_C_SOURCES) \
  $(if $(filter %lfe_tb_targets_dpi.c,$(LFE_TB_C_SOURCES)),,$(LFE_TB_DIR)/lfe_tb_targets_dpi.c)
LFE_TGT_JOBS ?= $(shell nproc)
LFE_TGT_REF := build/lfe_ref
LFE_TGT_XI := 0.7071

# The tables print the command that repeats a run. Until the Makefile includes this file,
# both are named on the command line.
LFE_TGT_FILES := $(if $(shell grep -s lfe_targets.mk Makefile),, -f Makefile -f dv/tb/lfe_targets.mk)
LFE_TGT_CALL := make$(LFE_TGT_FILES)
LFE_TGT_MAKE = $(MAKE) --no-print-directory $(or $(LFE_TGT_FILES),-f Makefile)

# $(call lfe_tgt_sim,seed,plusargs), every run at 32 lanes with the model compare off
lfe_tgt_sim = $(call sim_run,$(LFE_TGT_FILELIST),$(LFE_TGT_C_SOURCES),$(LFE_TB_TOP),$(1),\
  $(call sim_define,LFE_TB_LANES,32) +SEED=$(1) +NOMODEL $(2))

# Target 2: 20 seeds in SINGLE and 20 in DUAL, the last with the SOP [[1, j], [j, 1]] / sqrt(2).
# Each seed draws its rate offset, carrier offset and sampling phase, every fourth one at
# the ends of the ranges.
LFE_TGT_ACQUIRE := $(foreach s,$(shell seq 1 20),acquire_single_$(s)) \
  $(foreach s,$(shell seq 21 39),acquire_dual_$(s)) acquire_quadrature_40

# Target 3 runs in SINGLE, the reset mode. The theory and the tracking gains of each BL
# come from the double model for SINGLE at the run's Es/N0, and the acquisition gear keeps
# its reset gains.
LFE_TGT_ESN0 := m5 0 5 10
LFE_TGT_BL_KHZ := 50 200
LFE_TGT_PPM := 0 100
LFE_TGT_JITTER := $(foreach e,$(LFE_TGT_ESN0),$(foreach b,$(LFE_TGT_BL_KHZ),\
  $(foreach p,$(LFE_TGT_PPM),jitter_$(e)_$(b)_$(p))))
LFE_TGT_JITTER_BLOCKS_50 := 524288
LFE_TGT_JITTER_BLOCKS_200 := 262144

# Target 4: the MER loss to a turning SOP at 0 dB in both modes, the crosstalk in DUAL at
# 10 dB over three random SOPs and the quadrature one, each static and turning
LFE_TGT_SOP := sop_single_0db_1 sop_dual_0db_2 sop_dual_10db_3 sop_dual_10db_4 sop_dual_10db_5 \
  sop_quadrature_10db_6
LFE_TGT_SOP_BLOCKS := 32768

# Target 5
LFE_TGT_MER := mer_single_0db_1 mer_single_10db_2 mer_dual_0db_3 mer_dual_10db_4
LFE_TGT_MER_BLOCKS := 32768

LFE_TGT_RUNS := $(LFE_TGT_ACQUIRE) $(LFE_TGT_JITTER) $(LFE_TGT_SOP) $(LFE_TGT_MER)

.PHONY: lfe-acquire-sweep lfe-jitter lfe-sop-turn lfe-mer lfe-targets lfe-target lfe-tgt-force

lfe-tgt-force:

# one run: the log is written whole, and a run that fails leaves make going
lfe_tgt_run = @mkdir -p $(LFE_TGT_BUILD); $(call lfe_tgt_sim,$(1),$(2)) > $@.part 2>&1; mv $@.part $@

$(LFE_TGT_BUILD)/acquire_single_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_acquire +MODE=single)

$(LFE_TGT_BUILD)/acquire_dual_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_acquire +MODE=dual)

$(LFE_TGT_BUILD)/acquire_quadrature_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_acquire +MODE=dual +SOP=quadrature)

$(LFE_TGT_BUILD)/sop_single_0db_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_sop +MODE=single +ESN0_DB=0 +NBLK=$(LFE_TGT_SOP_BLOCKS))

$(LFE_TGT_BUILD)/sop_dual_0db_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_sop +MODE=dual +ESN0_DB=0 +NBLK=$(LFE_TGT_SOP_BLOCKS))

$(LFE_TGT_BUILD)/sop_dual_10db_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_sop +MODE=dual +ESN0_DB=10 +NBLK=$(LFE_TGT_SOP_BLOCKS))

$(LFE_TGT_BUILD)/sop_quadrature_10db_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_sop +MODE=dual +SOP=quadrature +ESN0_DB=10 \
	  +NBLK=$(LFE_TGT_SOP_BLOCKS))

$(LFE_TGT_BUILD)/mer_single_0db_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_mer +MODE=single +ESN0_DB=0 +NBLK=$(LFE_TGT_MER_BLOCKS))

$(LFE_TGT_BUILD)/mer_single_10db_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_mer +MODE=single +ESN0_DB=10 +NBLK=$(LFE_TGT_MER_BLOCKS))

$(LFE_TGT_BUILD)/mer_dual_0db_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_mer +MODE=dual +ESN0_DB=0 +NBLK=$(LFE_TGT_MER_BLOCKS))

$(LFE_TGT_BUILD)/mer_dual_10db_%.log: lfe-tgt-force
	$(call lfe_tgt_run,$*,+TEST=target_mer +MODE=dual +ESN0_DB=10 +NBLK=$(LFE_TGT_MER_BLOCKS))

# theory of the tracking jitter for SINGLE, sigma at BL 50 and 200 kHz in columns 6 and 7
$(LFE_TGT_BUILD)/ku_single.txt: $(LFE_TGT_REF)
	@mkdir -p $(LFE_TGT_BUILD)
	$(LFE_TGT_REF) --report ku --single --from -5 --to 10 --step 5 > $@.part && mv $@.part $@

# $(1) run name jitter_ESN0_BL_PPM, $(2) seed
define lfe_tgt_jitter_rule
$(eval lfe_tgt_e := $(subst m,-,$(word 2,$(subst _, ,$(1)))))
$(eval lfe_tgt_b := $(word 3,$(subst _, ,$(1))))
$(eval lfe_tgt_p := $(word 4,$(subst _, ,$(1))))
$(LFE_TGT_BUILD)/$(1).log: $(LFE_TGT_BUILD)/ku_single.txt $(LFE_TGT_REF) lfe-tgt-force
	@mkdir -p $(LFE_TGT_BUILD); \
	gain() { $(LFE_TGT_REF) --coeffs --single --bl $(lfe_tgt_b)e3 --xi $(LFE_TGT_XI) \
	  --esn0 $(lfe_tgt_e) | awk -v key=$$$$1 '$$$$1 == key { print substr($$$$2, 3) }'; }; \
	theory=$$$$(awk -v e=$(lfe_tgt_e) '$$$$1 ~ /^-?[0-9.]+$$$$/ && $$$$1 + 0 == e \
	  { print $$$$$(if $(filter 50,$(lfe_tgt_b)),6,7) }' $(LFE_TGT_BUILD)/ku_single.txt); \
	$(call lfe_tgt_sim,$(2),+TEST=target_jitter +MODE=single +ESN0_DB=$(lfe_tgt_e) \
	  +PPM=$(lfe_tgt_p) +BL_HZ=$(lfe_tgt_b)e3 +TKP_TRK=$$$$(gain KP:) +TKI_TRK=$$$$(gain KI:) \
	  +PHI_THEORY=$$$$theory +NBLK=$(LFE_TGT_JITTER_BLOCKS_$(lfe_tgt_b))) > $$@.part 2>&1; \
	mv $$@.part $$@
endef
$(foreach n,$(shell seq 1 $(words $(LFE_TGT_JITTER))),\
  $(eval $(call lfe_tgt_jitter_rule,$(word $(n),$(LFE_TGT_JITTER)),$(n))))

# A run met its target when its log ends in PASS. Each row carries its figures and the
# command that repeats it, and the failed checks follow the row.
# $(call lfe_tgt_table,target,title,runs)
define lfe_tgt_table
	@echo "Target $(1): $(2)"; \
	missed=0; \
	for run in $(3); do \
	  log=$(LFE_TGT_BUILD)/$$run.log; \
	  row=$$(grep -m1 '^TARGET$(1) ' $$log 2>/dev/null | cut -d' ' -f2-); \
	  if grep -q '^PASS' $$log 2>/dev/null; then verdict=met; else verdict=MISSED; missed=$$((missed + 1)); fi; \
	  printf '%-7s %s\n        %s lfe-target RUN=%s\n' $$verdict "$${row:-no figures, log in $$log}" \
	    "$(LFE_TGT_CALL)" $$run; \
	  [ $$verdict = met ] || grep -E '^(ERROR|FAIL)' $$log 2>/dev/null | head -n 4 | sed 's/^/        /'; \
	done; \
	echo "$$missed of $(words $(3)) runs missed"; \
	[ $$missed -eq 0 ]
endef

lfe-target:
	@test -n "$(RUN)" || { echo "name a run: RUN=one of $(LFE_TGT_RUNS)"; exit 2; }
	@$(LFE_TGT_MAKE) $(LFE_TGT_BUILD)/$(RUN).log
	@grep -E '^(TARGET|PASS|FAIL|ERROR)' $(LFE_TGT_BUILD)/$(RUN).log; grep -q '^PASS' $(LFE_TGT_BUILD)/$(RUN).log

# $(call lfe_tgt_logs,runs)
lfe_tgt_logs = $(addprefix $(LFE_TGT_BUILD)/,$(addsuffix .log,$(1)))

lfe-acquire-sweep:
	@$(LFE_TGT_MAKE) -j $(LFE_TGT_JOBS) $(call lfe_tgt_logs,$(LFE_TGT_ACQUIRE))
	@$(LFE_TGT_MAKE) lfe-tgt-report-2

lfe-jitter:
	@$(LFE_TGT_MAKE) -j $(LFE_TGT_JOBS) $(call lfe_tgt_logs,$(LFE_TGT_JITTER))
	@$(LFE_TGT_MAKE) lfe-tgt-report-3

lfe-sop-turn:
	@$(LFE_TGT_MAKE) -j $(LFE_TGT_JOBS) $(call lfe_tgt_logs,$(LFE_TGT_SOP))
	@$(LFE_TGT_MAKE) lfe-tgt-report-4

lfe-mer:
	@$(LFE_TGT_MAKE) -j $(LFE_TGT_JOBS) $(call lfe_tgt_logs,$(LFE_TGT_MER))
	@$(LFE_TGT_MAKE) lfe-tgt-report-5

# all four from one pool of jobs, the longest runs first
lfe-targets:
	@$(LFE_TGT_MAKE) -j $(LFE_TGT_JOBS) \
	  $(call lfe_tgt_logs,$(LFE_TGT_JITTER) $(LFE_TGT_SOP) $(LFE_TGT_MER) $(LFE_TGT_ACQUIRE))
	@status=0; for target in 2 3 4 5; do \
	  $(LFE_TGT_MAKE) lfe-tgt-report-$$target || status=1; echo; done; exit $$status

.PHONY: lfe-tgt-report-2 lfe-tgt-report-3 lfe-tgt-report-4 lfe-tgt-report-5

# A seed misses when its gate opens late or never. A gate in time whose run fails a later
# check (the sampling error or the decoded bits after it) is listed apart.
lfe-tgt-report-2:
	@echo "Target 2: gate open (timing lock and convergence) within 2^14 blocks of level settling"; \
	missed=0; failed=0; worst=-1; worst_row=; worst_run=; \
	for run in $(LFE_TGT_ACQUIRE); do \
	  log=$(LFE_TGT_BUILD)/$$run.log; \
	  row=$$(grep -m1 '^TARGET2 ' $$log 2>/dev/null | cut -d' ' -f2-); \
	  gate=$$(echo "$$row" | sed -n 's/.* gate *\([0-9]*\) .*/\1/p'); \
	  case "$$gate" in ''|*[!0-9]*) gate=99999999;; esac; \
	  verdict=; \
	  if [ $$gate -gt 16384 ]; then verdict=MISSED; missed=$$((missed + 1)); \
	  elif ! grep -q '^PASS' $$log 2>/dev/null; then verdict=FAILED; failed=$$((failed + 1)); fi; \
	  if [ -n "$$verdict" ]; then \
	    printf '%-7s %s\n        %s lfe-target RUN=%s\n' $$verdict "$${row:-no figures, log in $$log}" \
	      "$(LFE_TGT_CALL)" $$run; \
	    grep -E '^(ERROR|FAIL)' $$log 2>/dev/null | head -n 4 | sed 's/^/        /'; \
	  fi; \
	  if [ $$gate -gt $$worst ]; then worst=$$gate; worst_row="$$row"; worst_run=$$run; fi; \
	done; \
	printf 'worst   %s\n        %s lfe-target RUN=%s\n' "$${worst_row:-no figures}" "$(LFE_TGT_CALL)" \
	  $$worst_run; \
	echo "$$missed of $(words $(LFE_TGT_ACQUIRE)) seeds missed the bound, $$failed more failed a check after the gate opened"; \
	[ $$missed -eq 0 ] && [ $$failed -eq 0 ]

lfe-tgt-report-3:
	$(call lfe_tgt_table,3,phi and sampling phase within 1 dB of the theory (sampling adds q^2/6 + (s q)^2/12),$(LFE_TGT_JITTER))

lfe-tgt-report-4:
	$(call lfe_tgt_table,4,MER loss to a SOP turning at 10 krad/s at most 0.5 dB at 0 dB and DUAL crosstalk below -20 dB at 10 dB,$(LFE_TGT_SOP))

lfe-tgt-report-5:
	$(call lfe_tgt_table,5,output MER within 0.5 dB of the ideal receiver,$(LFE_TGT_MER))
