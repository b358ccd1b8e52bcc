# Fixed-point reference model, its DPI layer and self-test

FX_DIR := dv/model
FX_BUILD := build/model
FX_CC ?= gcc
FX_CFLAGS := -O2 -std=c11 -Wall -Wextra -Werror
FX_HDRS := $(FX_DIR)/lcr_fx.h $(FX_DIR)/lcr_fx_int.h
FX_SRCS := $(addprefix $(FX_DIR)/lcr_fx_,ingress.c agc.c doppler.c nco_rot.c fll.c pll.c decide.c csr.c top.c)
FX_OBJS := $(patsubst $(FX_DIR)/%.c,$(FX_BUILD)/%.o,$(FX_SRCS))

# C sources the testbench hands to the simulator, and the DPI header it includes
FX_DPI_SRCS := $(FX_SRCS) $(FX_DIR)/lcr_fx_dpi.c
FX_DPI_SVH := $(FX_DIR)/lcr_fx_dpi.svh

FX_CXX ?= g++
FX_CXXFLAGS := -O2 -Wall -Wextra -Werror -x c++
VERILATOR ?= verilator
FX_SVDPI_INC = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

.PHONY: model-fx-check model-fx-dpi

$(FX_BUILD)/%.o: $(FX_DIR)/%.c $(FX_HDRS)
	@mkdir -p $(FX_BUILD)
	$(FX_CC) $(FX_CFLAGS) -c $< -o $@

$(FX_BUILD)/lcr_fx_selftest: $(FX_BUILD)/lcr_fx_selftest.o $(FX_OBJS)
	$(FX_CC) $(FX_CFLAGS) $^ -lm -o $@

model-fx-check: $(FX_BUILD)/lcr_fx_selftest
	$<

# Verilator builds C sources as C++, so the DPI layer is checked both ways
model-fx-dpi: $(FX_DPI_SRCS) $(FX_HDRS)
	@mkdir -p $(FX_BUILD)/cxx
	@test -f "$(FX_SVDPI_INC)/svdpi.h" || { echo "svdpi.h not found under $(VERILATOR)"; exit 1; }
	$(FX_CC) $(FX_CFLAGS) -I$(FX_SVDPI_INC) -c $(FX_DIR)/lcr_fx_dpi.c -o $(FX_BUILD)/lcr_fx_dpi.o
	for src in $(FX_DPI_SRCS); do \
	  $(FX_CXX) $(FX_CXXFLAGS) -I$(FX_SVDPI_INC) -c $$src -o $(FX_BUILD)/cxx/$$(basename $$src .c).o || exit 1; \
	done
