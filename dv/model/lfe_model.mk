# looper-FE fixed-point model, its DPI layer and self-test

LFE_FX_DIR := dv/model
LFE_FX_BUILD := build/lfe_model
LFE_FX_CC ?= gcc
LFE_FX_CXX ?= g++
LFE_FX_CFLAGS := -O2 -std=c11 -Wall -Wextra -Werror
LFE_FX_CXXFLAGS := -O2 -Wall -Wextra -Werror -x c++
LFE_FX_HDRS := $(LFE_FX_DIR)/lfe_fx.h $(LFE_FX_DIR)/lfe_fx_int.h
LFE_FX_SRCS := $(addprefix $(LFE_FX_DIR)/lfe_fx_,ingress.c level.c pol.c timing.c cma.c egress.c csr.c top.c)
LFE_FX_OBJS := $(patsubst $(LFE_FX_DIR)/%.c,$(LFE_FX_BUILD)/%.o,$(LFE_FX_SRCS))

# C sources the testbench hands to the simulator, and the DPI header it includes
LFE_FX_DPI_SRCS := $(LFE_FX_SRCS) $(LFE_FX_DIR)/lfe_fx_dpi.c
LFE_FX_DPI_SVH := $(LFE_FX_DIR)/lfe_fx_dpi.svh

VERILATOR ?= verilator
LFE_FX_SVDPI_INC = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: lfe-model-fx-check lfe-model-fx-cxx

$(LFE_FX_BUILD)/%.o: $(LFE_FX_DIR)/%.c $(LFE_FX_HDRS)
	@mkdir -p $(LFE_FX_BUILD)
	$(LFE_FX_CC) $(LFE_FX_CFLAGS) -c $< -o $@

$(LFE_FX_BUILD)/lfe_fx_selftest: $(LFE_FX_BUILD)/lfe_fx_selftest.o $(LFE_FX_OBJS)
	$(LFE_FX_CC) $(LFE_FX_CFLAGS) $^ -lm -o $@

# Verilator builds DPI C as C++, so every source and the DPI layer are also built that way
lfe-model-fx-cxx: $(LFE_FX_DPI_SRCS) $(LFE_FX_DIR)/lfe_fx_selftest.c $(LFE_FX_HDRS)
	@mkdir -p $(LFE_FX_BUILD)/cxx
	@test -f "$(LFE_FX_SVDPI_INC)/svdpi.h" || { echo "svdpi.h not found under $(VERILATOR)"; exit 1; }
	$(LFE_FX_CC) $(LFE_FX_CFLAGS) -I$(LFE_FX_SVDPI_INC) -c $(LFE_FX_DIR)/lfe_fx_dpi.c -o $(LFE_FX_BUILD)/lfe_fx_dpi.o
	for src in $(LFE_FX_DPI_SRCS) $(LFE_FX_DIR)/lfe_fx_selftest.c; do \
	  $(LFE_FX_CXX) $(LFE_FX_CXXFLAGS) -I$(LFE_FX_SVDPI_INC) -c $$src -o $(LFE_FX_BUILD)/cxx/$$(basename $$src .c).o || exit 1; \
	done

# the self-test reads the reset values and addresses of the register header
lfe-model-fx-check: $(LFE_FX_BUILD)/lfe_fx_selftest lfe-model-fx-cxx
	$< rtl/include/lfe_regs.vh
