# ============================================================================
# Makefile.frag : reference model self-test
# ============================================================================

MODEL_DIR      ?= dv/model
MODEL_BUILD    ?= build/model
MODEL_CC       ?= cc
MODEL_CFLAGS   ?= -O2 -std=c11 -Wall -Wextra
SVDPI_INCLUDE  ?= $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

MODEL_SOURCES  := $(wildcard $(MODEL_DIR)/cwk_vce_model*.c)
MODEL_HEADERS  := $(MODEL_DIR)/cwk_vce_model.h \
                  $(MODEL_DIR)/cwk_vce_model_int.h \
                  sw/cwk_vce_regs.h

.PHONY: model-selftest

SELFTEST_SOURCES := $(wildcard $(MODEL_DIR)/model_selftest*.c)

$(MODEL_BUILD)/model_selftest: $(MODEL_SOURCES) $(MODEL_HEADERS) \
                               $(SELFTEST_SOURCES) $(MODEL_DIR)/model_selftest.h
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(SVDPI_INCLUDE) -I$(MODEL_DIR) \
	  -o $@ $(MODEL_SOURCES) $(SELFTEST_SOURCES) -lm

model-selftest: $(MODEL_BUILD)/model_selftest
	$(MODEL_BUILD)/model_selftest
