# ============================================================================
# canceller.mk : canceller unit test and lint
# ============================================================================
# Run from the repository root, alone or from the top Makefile:
#   make -f dv/unit/canceller/canceller.mk canc-test canc-lint

CANC_DIR   ?= dv/unit/canceller
CANC_BUILD ?= build/canc
CANC_SEEDS ?= 1 2
CANC_FILES := $(shell cat $(CANC_DIR)/canceller.f)
CANC_RTL   := $(filter-out rtl/chk/%,$(filter rtl/%,$(CANC_FILES)))

# builds: lines and largest tone count
CANC_BUILDS     := l16 l8 l2 l2t4
CANC_LINES_l16  := 16
CANC_TONES_l16  := 2048
CANC_LINES_l8   := 8
CANC_TONES_l8   := 2048
CANC_LINES_l2   := 2
CANC_TONES_l2   := 2048
CANC_LINES_l2t4 := 2
CANC_TONES_l2t4 := 4

CANC_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/1ps \
               --x-initial unique --x-assign unique -O1 -j 2 -CFLAGS -O0

.PHONY: canc-test canc-lint $(CANC_BUILDS:%=canc-test-%)

canc-test: $(CANC_BUILDS:%=canc-test-%)

$(CANC_BUILDS:%=canc-test-%): canc-test-%:
	@rm -rf $(CANC_BUILD)/$* && mkdir -p $(CANC_BUILD)
	verilator $(CANC_VFLAGS) --top-module tb_canceller \
	  +define+CWK_VCE_NUM_LINES=$(CANC_LINES_$*) +define+CWK_VCE_MAX_TONES=$(CANC_TONES_$*) \
	  --Mdir $(CANC_BUILD)/$* -o tb_canceller $(CANC_DIR)/lint.vlt $(CANC_FILES) \
	  > $(CANC_BUILD)/$*.build.log 2>&1 || (cat $(CANC_BUILD)/$*.build.log; exit 1)
	@for seed in $(CANC_SEEDS); do \
	  $(CANC_BUILD)/$*/tb_canceller +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed > $(CANC_BUILD)/$*.seed$$seed.log 2>&1; rc=$$?; \
	  tail -4 $(CANC_BUILD)/$*.seed$$seed.log | head -3; \
	  grep -q "^PASS$$" $(CANC_BUILD)/$*.seed$$seed.log && [ $$rc -eq 0 ] \
	    || { echo "canceller $* seed $$seed FAILED"; tail -20 $(CANC_BUILD)/$*.seed$$seed.log; exit 1; }; \
	  echo "canceller $* seed $$seed passed"; \
	done

canc-lint:
	@for lines in 16 8 4 2; do \
	  echo "lint: canceller, $$lines lines"; \
	  verilator --lint-only -Wall $(CANC_DIR)/lint.vlt --top-module cwk_vce_canceller \
	    +define+CWK_VCE_NUM_LINES=$$lines $(CANC_RTL) || exit 1; \
	  slang -q --top cwk_vce_canceller -DCWK_VCE_NUM_LINES=$$lines $(CANC_RTL) || exit 1; \
	done
	@echo "lint: canceller testbench"
	@verilator --lint-only -Wall --timing --timescale 1ns/1ps $(CANC_DIR)/lint.vlt \
	  --top-module tb_canceller $(CANC_FILES)
	@slang -q --timescale 1ns/1ps --top tb_canceller $(CANC_FILES)
