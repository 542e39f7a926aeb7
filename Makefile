# ============================================================================
# Makefile : Bisoke-ATTN build, lint, test and implementation targets
# ============================================================================

include tools/tools.mk

BUILD_DIR   ?= build
SEEDS       ?= 1 2 3
UNIT_TESTS  := $(sort $(notdir $(wildcard dv/unit/*)))

.PHONY: all lint test elab synth model unit $(addprefix unit-,$(UNIT_TESTS))

all: lint test elab

# ----------------------------------------------------------------------------
# Unit testbenches: dv/unit/NAME/tb.f with top module tb_NAME
# ----------------------------------------------------------------------------

unit: $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	@mkdir -p $(BUILD_DIR)/unit/$*
	@for seed in $(SEEDS); do \
	  echo "unit $* seed $$seed"; \
	  $(call sim_run,dv/unit/$*/tb.f,tb_$*,$$seed,$(call sim_random_state,$$seed,tb_$*)) \
	    > $(BUILD_DIR)/unit/$*/seed$$seed.log 2>&1 || { tail -30 $(BUILD_DIR)/unit/$*/seed$$seed.log; exit 1; }; \
	done
