# Double-precision model, channel model and coefficient tool

DOUBLE_DIR := dv/model
DOUBLE_OBJ_DIR := build/double
DOUBLE_CC ?= gcc
DOUBLE_CFLAGS := -O2 -std=c11 -Wall -Wextra -ffp-contract=off
DOUBLE_SRCS := $(addprefix $(DOUBLE_DIR)/,lcr_rng.c lcr_channel.c lcr_coeffs.c lcr_double.c lcr_ref_main.c)
DOUBLE_OBJS := $(patsubst $(DOUBLE_DIR)/%.c,$(DOUBLE_OBJ_DIR)/%.o,$(DOUBLE_SRCS))
DOUBLE_HDRS := $(wildcard $(DOUBLE_DIR)/lcr_rng.h $(DOUBLE_DIR)/lcr_channel.h \
                          $(DOUBLE_DIR)/lcr_coeffs.h $(DOUBLE_DIR)/lcr_double.h)

.PHONY: model-check

$(DOUBLE_OBJ_DIR)/%.o: $(DOUBLE_DIR)/%.c $(DOUBLE_HDRS)
	@mkdir -p $(DOUBLE_OBJ_DIR)
	$(DOUBLE_CC) $(DOUBLE_CFLAGS) -c $< -o $@

build/lcr_ref: $(DOUBLE_OBJS)
	$(DOUBLE_CC) $(DOUBLE_CFLAGS) $^ -lm -o $@

model-check: build/lcr_ref
	build/lcr_ref --self-check
