# Line, branch and functional coverage of the top-level testbench under Verilator,
# included by the Makefile after dv/tb/tb.mk

COV_DIR := dv/coverage
COV_BUILD := build/coverage
COV_OBJ := $(COV_BUILD)/obj
COV_BIN := $(COV_OBJ)/$(TB_TOP)
COV_RUN_DIR := $(COV_BUILD)/runs
COV_SOURCES := $(COV_DIR)/lcr_cover.sv $(COV_DIR)/lcr_cover_bind.sv
COV_JOBS ?= $(shell nproc)

# The testbench C sources are plain C, so they are compiled here rather than by the
# generated C++ makefile.
COV_C_FILES := $(filter %.c,$(TB_C_SOURCES))
COV_C_INCLUDES := $(patsubst -I%,%,$(filter-out -I %.c,$(TB_C_SOURCES)))
COV_C_OBJS := $(patsubst %.c,$(COV_BUILD)/c/%.o,$(COV_C_FILES))
COV_C_LIB := $(COV_BUILD)/c/libtb.a
COV_VERILATOR_ROOT = $(shell verilator --getenv VERILATOR_ROOT)

# Line coverage counts every arm of if/else and case, and --coverage-line also marks both
# arms of ?: and the empty else of an if, which cov_report.py counts as branches.
COV_VFLAGS := --binary --timing --assert --coverage-line --coverage-user --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Irtl/include --top-module $(TB_TOP)

# The generated code is compiled without optimization. The test program becomes one
# coroutine of about 150,000 lines that takes about 10 minutes at -O2 and half a minute
# at -O0, and the runs are short next to that.
COV_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2

# Known failures are left out, because their runs stop short.
COV_TESTS := $(filter-out $(TB_KNOWN_FAIL),$(TB_TESTS))
COV_RUN_LOGS := $(addprefix $(COV_RUN_DIR)/,$(addsuffix .log,$(COV_TESTS)))

.PHONY: coverage coverage-build coverage-runs cov-clean

coverage:
	@rm -rf $(COV_RUN_DIR) $(COV_BUILD)/merged.dat
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-build || true
	@if [ -x $(COV_BIN) ]; then \
	  $(MAKE) --no-print-directory -k -j $(COV_JOBS) -f $(firstword $(MAKEFILE_LIST)) coverage-runs; fi
	@dats=$$(ls $(COV_RUN_DIR)/*.dat 2>/dev/null); \
	if [ -n "$$dats" ]; then \
	  verilator_coverage --write $(COV_BUILD)/merged.dat $$dats > $(COV_BUILD)/merge.log 2>&1; \
	  verilator_coverage --write-info $(COV_BUILD)/merged.info $(COV_BUILD)/merged.dat >> $(COV_BUILD)/merge.log 2>&1; \
	  rm -rf $(COV_BUILD)/annotated; \
	  verilator_coverage --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat >> $(COV_BUILD)/merge.log 2>&1; \
	else rm -f $(COV_BUILD)/merged.dat; fi; \
	python3 $(COV_DIR)/cov_report.py $(COV_BUILD)/merged.dat --exclusions $(COV_DIR)/exclusions.txt \
	  --filelist $(RTL_F) --log-dir $(COV_RUN_DIR) --runs build $(COV_TESTS) | tee $(COV_BUILD)/report.txt

# build, with its log standing in for a run so that a failed build is counted
coverage-build: $(COV_C_LIB)
	@mkdir -p $(COV_RUN_DIR)
	@echo "building the testbench with coverage, log in $(COV_BUILD)/build.log"
	@verilator $(COV_VFLAGS) -f $(TB_FILELIST) $(COV_SOURCES) $(CURDIR)/$(COV_C_LIB) \
	  -LDFLAGS -lm -MAKEFLAGS "$(COV_OPT)" -j $(COV_JOBS) --Mdir $(COV_OBJ) -o $(TB_TOP) \
	  > $(COV_BUILD)/build.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then echo "PASS testbench built" > $(COV_BUILD)/build_status; \
	else grep -m 5 -E '%Error|error:' $(COV_BUILD)/build.log > $(COV_BUILD)/build_status; fi; \
	{ cat $(COV_BUILD)/build_status; echo "exit $$status"; } > $(COV_RUN_DIR)/build.log; \
	cat $(COV_BUILD)/build_status; exit $$status

$(COV_BUILD)/c/%.o: %.c
	@mkdir -p $(dir $@)
	$(CC) $(CFLAGS) -fPIC $(addprefix -I,$(COV_C_INCLUDES)) -I$(COV_VERILATOR_ROOT)/include/vltstd -c $< -o $@

$(COV_C_LIB): $(COV_C_OBJS)
	rm -f $@
	ar rcs $@ $^

coverage-runs: $(COV_RUN_LOGS)

# Every CI run with its own settings. A run always completes here, and cov_report.py
# judges it from its log. XINIT starts every register from random values.
define cov_run_rule
$(COV_RUN_DIR)/$(1).log:
	@echo "run $(1): $(TB_RUN_$(1))"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) cov-run COV_RUN=$(1) $(TB_RUN_$(1))
endef
$(foreach run,$(COV_TESTS),$(eval $(call cov_run_rule,$(run))))

# The error limit lets a run with failing assertions finish and write its coverage, and
# only the first 200 error lines are kept in its log.
cov-run:
	@timeout 540 $(COV_BIN) $(TB_PLUSARGS) +verilator+seed+$(SEED) \
	  $(if $(XINIT),+verilator+rand+reset+2) +verilator+error+limit+1000000000 \
	  +verilator+coverage+file+$(COV_RUN_DIR)/$(COV_RUN).dat 2>&1 \
	  | awk '/%Error/ && ++errors > 200 { next } { print } \
	    END { if (errors > 200) print "%Error: " errors - 200 " more error lines" }' \
	  > $(COV_RUN_DIR)/$(COV_RUN).out; \
	echo "exit $${PIPESTATUS[0]}" >> $(COV_RUN_DIR)/$(COV_RUN).out; \
	mv $(COV_RUN_DIR)/$(COV_RUN).out $(COV_RUN_DIR)/$(COV_RUN).log

cov-clean:
	rm -rf $(COV_BUILD)
