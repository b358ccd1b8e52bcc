# looper-FE double-precision models, channel model and coefficient tool

LFE_REF_DIR := dv/model
LFE_REF_OBJ_DIR := build/lfe_double
LFE_REF_CC ?= gcc
LFE_REF_CFLAGS := -O2 -std=c11 -Wall -Wextra -ffp-contract=off

# the CMA model is linked when present, and lfe_ref_main.o is rebuilt when it appears
LFE_REF_CMA_SRC := $(wildcard $(LFE_REF_DIR)/lfe_double_cma.c)
LFE_REF_CMA_DEF := $(if $(LFE_REF_CMA_SRC),-DLFE_HAVE_CMA=1)

LFE_REF_SRCS := $(addprefix $(LFE_REF_DIR)/,lcr_rng.c lfe_channel.c lfe_coeffs.c lfe_double.c \
                  lfe_ref_main.c) $(LFE_REF_CMA_SRC)
LFE_REF_OBJS := $(patsubst $(LFE_REF_DIR)/%.c,$(LFE_REF_OBJ_DIR)/%.o,$(LFE_REF_SRCS))
LFE_REF_HDRS := $(addprefix $(LFE_REF_DIR)/,lcr_rng.h lfe_channel.h lfe_coeffs.h lfe_double.h) \
                $(wildcard $(LFE_REF_DIR)/lfe_double_cma.h)

.PHONY: lfe-model-check

$(LFE_REF_OBJ_DIR)/%.o: $(LFE_REF_DIR)/%.c $(LFE_REF_HDRS)
	@mkdir -p $(LFE_REF_OBJ_DIR)
	$(LFE_REF_CC) $(LFE_REF_CFLAGS) -c $< -o $@

$(LFE_REF_OBJ_DIR)/lfe_ref_main.o: $(LFE_REF_DIR)/lfe_ref_main.c $(LFE_REF_HDRS) $(LFE_REF_CMA_SRC)
	@mkdir -p $(LFE_REF_OBJ_DIR)
	$(LFE_REF_CC) $(LFE_REF_CFLAGS) $(LFE_REF_CMA_DEF) -c $< -o $@

build/lfe_ref: $(LFE_REF_OBJS)
	$(LFE_REF_CC) $(LFE_REF_CFLAGS) $^ -lm -o $@

lfe-model-check: build/lfe_ref
	build/lfe_ref --self-check
