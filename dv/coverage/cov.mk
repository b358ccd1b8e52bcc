# Line, branch and functional coverage of the top-level testbenches under Verilator,
# included by the Makefile after dv/tb/tb.mk and dv/tb/lfe_tb.mk

COV_DIR := dv/coverage
COV_BLOCKS := lcr lfe
COV_JOBS ?= $(shell nproc)
COV_VERILATOR_ROOT = $(shell verilator --getenv VERILATOR_ROOT)

# Each block runs its CI runs less its known failures, because those stop short.

# looper-CR
COV_BUILD_lcr := build/coverage
COV_FILELIST_lcr := $(TB_FILELIST)
COV_TOP_lcr := $(TB_TOP)
COV_RTL_F_lcr := $(RTL_F)
COV_C_SOURCES_lcr := $(TB_C_SOURCES)
COV_PLUSARGS_lcr = $(TB_PLUSARGS)
COV_SETTINGS_lcr = $(TB_RUN_$(1))
COV_TESTS_lcr := $(filter-out $(TB_KNOWN_FAIL),$(TB_TESTS))
COV_LONG_lcr := $(TB_CI_LONG)

# looper-FE, at full size like looper-CR
COV_BUILD_lfe := build/coverage/lfe
COV_FILELIST_lfe := $(LFE_TB_FILELIST)
COV_TOP_lfe := $(LFE_TB_TOP)
COV_RTL_F_lfe := $(LFE_RTL_F)
COV_C_SOURCES_lfe = $(LFE_TB_C_SOURCES)
COV_PLUSARGS_lfe = $(LFE_TB_PLUSARGS)
COV_SETTINGS_lfe = $(LFE_TB_RUN_$(1))
COV_TESTS_lfe := $(filter-out $(LFE_TB_KNOWN_FAIL),$(LFE_TB_TESTS))
COV_LONG_lfe := $(LFE_TB_CI_LONG)

# per-block paths, $(call NAME,block)
COV_OBJ = $(COV_BUILD_$(1))/obj
COV_BIN = $(COV_BUILD_$(1))/obj/$(COV_TOP_$(1))
COV_RUN_DIR = $(COV_BUILD_$(1))/runs
COV_SOURCES = $(COV_DIR)/$(1)_cover.sv $(COV_DIR)/$(1)_cover_bind.sv
COV_RUN_LOGS = $(addprefix $(call COV_RUN_DIR,$(1))/,$(addsuffix .log,$(COV_TESTS_$(1))))
COV_LONG_LOGS = $(addprefix $(call COV_RUN_DIR,$(1))/,$(addsuffix .log,$(filter $(COV_LONG_$(1)),$(COV_TESTS_$(1)))))
COV_SHORT_LOGS = $(filter-out $(call COV_LONG_LOGS,$(1)),$(call COV_RUN_LOGS,$(1)))

# The testbench C sources are plain C, so they are compiled here rather than by the
# generated C++ makefile.
COV_C_FILES = $(filter %.c,$(COV_C_SOURCES_$(1)))
COV_C_INCLUDES = $(patsubst -I%,%,$(filter-out -I %.c,$(COV_C_SOURCES_$(1))))
COV_C_LIB = $(COV_BUILD_$(1))/c/libtb.a

# Line coverage counts every arm of if/else and case, and --coverage-line also marks both
# arms of ?: and the empty else of an if, which cov_report.py counts as branches.
COV_VFLAGS := --binary --timing --assert --coverage-line --coverage-user --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Irtl/include

# The generated code is compiled without optimization. The test program becomes one
# coroutine of about 150,000 lines that takes about 10 minutes at -O2 and half a minute
# at -O0, and the runs are short next to that.
COV_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2

.PHONY: coverage coverage-builds coverage-runs cov-run cov-clean \
  $(addprefix coverage-build-,$(COV_BLOCKS)) $(addprefix coverage-report-,$(COV_BLOCKS))

# Both testbenches build side by side, then the runs of both share the job slots. Each
# block has its own merge and report, and the target fails if either report does.
coverage:
	@$(foreach block,$(COV_BLOCKS),rm -rf $(call COV_RUN_DIR,$(block)) $(COV_BUILD_$(block))/merged.dat;)
	@$(MAKE) --no-print-directory -k -j 2 -f $(firstword $(MAKEFILE_LIST)) coverage-builds || true
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-runs || true
	@failed=; \
	$(foreach block,$(COV_BLOCKS),\
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-report-$(block) || failed="$$failed $(block)";) \
	if [ -n "$$failed" ]; then echo "coverage failed for:$$failed"; exit 1; fi

coverage-builds: $(addprefix coverage-build-,$(COV_BLOCKS))

# Only the runs of a block whose testbench was built, so a failed build costs no runs. The
# long runs of both blocks start first.
coverage-runs:
	@logs="$(foreach block,$(COV_BLOCKS),$$(test -x $(call COV_BIN,$(block)) && echo $(call COV_LONG_LOGS,$(block)))) \
	  $(foreach block,$(COV_BLOCKS),$$(test -x $(call COV_BIN,$(block)) && echo $(call COV_SHORT_LOGS,$(block))))"; \
	if [ -n "$${logs// /}" ]; then \
	  $(MAKE) --no-print-directory -k -j $(COV_JOBS) -f $(firstword $(MAKEFILE_LIST)) $$logs; fi

define cov_block_rules
# build, with its log standing in for a run so that a failed build is counted
coverage-build-$(1): $(call COV_C_LIB,$(1))
	@mkdir -p $(call COV_RUN_DIR,$(1))
	@echo "building the $(1) testbench with coverage, log in $(COV_BUILD_$(1))/build.log"
	@verilator $(COV_VFLAGS) --top-module $(COV_TOP_$(1)) -f $(COV_FILELIST_$(1)) $(call COV_SOURCES,$(1)) \
	  $(CURDIR)/$(call COV_C_LIB,$(1)) -LDFLAGS -lm -MAKEFLAGS "$(COV_OPT)" -j $(COV_JOBS) \
	  --Mdir $(call COV_OBJ,$(1)) -o $(COV_TOP_$(1)) > $(COV_BUILD_$(1))/build.log 2>&1; status=$$$$?; \
	if [ $$$$status -eq 0 ]; then echo "PASS $(1) testbench built" > $(COV_BUILD_$(1))/build_status; \
	else grep -m 5 -E '%Error|error:' $(COV_BUILD_$(1))/build.log > $(COV_BUILD_$(1))/build_status; fi; \
	{ cat $(COV_BUILD_$(1))/build_status; echo "exit $$$$status"; } > $(call COV_RUN_DIR,$(1))/build.log; \
	cat $(COV_BUILD_$(1))/build_status; exit $$$$status

# Each object also depends on the headers it read, because an object left from an older
# struct layout corrupts memory at run time.
$(COV_BUILD_$(1))/c/%.o: %.c
	@mkdir -p $$(dir $$@)
	$$(CC) $$(CFLAGS) -fPIC -MMD -MP $$(addprefix -I,$$(call COV_C_INCLUDES,$(1))) -I$$(COV_VERILATOR_ROOT)/include/vltstd -c $$< -o $$@

$(call COV_C_LIB,$(1)): $(patsubst %.c,$(COV_BUILD_$(1))/c/%.o,$(call COV_C_FILES,$(1)))
	rm -f $$@
	ar rcs $$@ $$^

-include $(patsubst %.c,$(COV_BUILD_$(1))/c/%.d,$(call COV_C_FILES,$(1)))

coverage-report-$(1):
	@build=$(COV_BUILD_$(1)); dats=$$$$(ls $(call COV_RUN_DIR,$(1))/*.dat 2>/dev/null); \
	if [ -n "$$$$dats" ]; then \
	  verilator_coverage --write $$$$build/merged.dat $$$$dats > $$$$build/merge.log 2>&1; \
	  verilator_coverage --write-info $$$$build/merged.info $$$$build/merged.dat >> $$$$build/merge.log 2>&1; \
	  rm -rf $$$$build/annotated; \
	  verilator_coverage --annotate $$$$build/annotated $$$$build/merged.dat >> $$$$build/merge.log 2>&1; \
	else rm -f $$$$build/merged.dat; fi; \
	python3 $(COV_DIR)/cov_report.py $$$$build/merged.dat --block $(1) --exclusions $(COV_DIR)/exclusions.txt \
	  --filelist $(COV_RTL_F_$(1)) --log-dir $(call COV_RUN_DIR,$(1)) --runs build $(COV_TESTS_$(1)) \
	  | tee $$$$build/report.txt
endef
$(foreach block,$(COV_BLOCKS),$(eval $(call cov_block_rules,$(block))))

# Every CI run with its own settings. A run always completes here, and cov_report.py
# judges it from its log. XINIT starts every register from random values.
define cov_run_rule
$(call COV_RUN_DIR,$(1))/$(2).log:
	@echo "run $(1) $(2): $(call COV_SETTINGS_$(1),$(2))"
	@$$(MAKE) --no-print-directory -f $$(firstword $$(MAKEFILE_LIST)) cov-run COV_BLOCK=$(1) COV_RUN=$(2) \
	  $(call COV_SETTINGS_$(1),$(2))
endef
$(foreach block,$(COV_BLOCKS),$(foreach run,$(COV_TESTS_$(block)),\
  $(eval $(call cov_run_rule,$(block),$(run)))))

# The error limit lets a run with failing assertions finish and write its coverage, and
# only the first 200 error lines are kept in its log.
cov-run:
	@dir=$(call COV_RUN_DIR,$(COV_BLOCK)); \
	timeout 540 $(call COV_BIN,$(COV_BLOCK)) $(COV_PLUSARGS_$(COV_BLOCK)) +verilator+seed+$(SEED) \
	  $(if $(XINIT),+verilator+rand+reset+2) +verilator+error+limit+1000000000 \
	  +verilator+coverage+file+$$dir/$(COV_RUN).dat 2>&1 \
	  | awk '/%Error/ && ++errors > 200 { next } { print } \
	    END { if (errors > 200) print "%Error: " errors - 200 " more error lines" }' \
	  > $$dir/$(COV_RUN).out; \
	echo "exit $${PIPESTATUS[0]}" >> $$dir/$(COV_RUN).out; \
	mv $$dir/$(COV_RUN).out $$dir/$(COV_RUN).log

cov-clean:
	rm -rf $(COV_BUILD_lcr)
