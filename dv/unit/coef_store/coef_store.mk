# ============================================================================
# coef_store.mk : coefficient store unit test, lint and proof
# ============================================================================
# Run from the repository root: make -f dv/unit/coef_store/coef_store.mk

SHELL := /bin/bash

COEF_STORE_DIR   := dv/unit/coef_store
COEF_STORE_BUILD := build/store
COEF_STORE_RTL   := rtl/cwk_vce_pkg.sv rtl/cwk_vce_store_flight.sv rtl/cwk_vce_store_host.sv \
                    rtl/cwk_vce_coef_store.sv
COEF_STORE_CHK   := rtl/chk/cwk_vce_coef_store_chk.sv
COEF_STORE_TB    := dv/common/cwk_tb_pkg.sv dv/common/cwk_tb_ram.sv $(COEF_STORE_DIR)/cwk_vce_coef_store_tb.sv
COEF_STORE_VLT   := dv/common/cwk_tb.vlt $(COEF_STORE_DIR)/coef_store_tb.vlt
COEF_STORE_ALL   := $(COEF_STORE_RTL) $(COEF_STORE_CHK) $(COEF_STORE_TB) $(COEF_STORE_VLT)

# Sizes are LINESxTONES. Each run names its size, seed and plusargs. A pass
# over 2,048 tones takes about a million cycles here, so the full-size run
# leaves two million cycles between its two resets.
COEF_STORE_RUNS  := 16x2048:1:+cycles=6000000+count_odds=400000+min_passes=1 \
                    16x64:1:+cycles=400000 16x64:2:+cycles=400000 \
                    8x128:1:+cycles=400000 8x128:2:+cycles=400000 \
                    4x16:1:+cycles=400000 4x16:2:+cycles=400000 \
                    2x4:1:+cycles=400000 2x4:2:+cycles=400000 2x4:3:+cycles=400000
COEF_STORE_SIZES := $(sort $(foreach run,$(COEF_STORE_RUNS),$(word 1,$(subst :, ,$(run)))))
COEF_STORE_LINT_SIZES := 16x2048 12x64 8x256 5x32 4x16 3x8 2x4

size_lines   = $(word 1,$(subst x, ,$(1)))
size_tones   = $(word 2,$(subst x, ,$(1)))
size_defines = +define+CWK_VCE_NUM_LINES=$(call size_lines,$(1)) \
               +define+CWK_VCE_MAX_TONES=$(call size_tones,$(1))

VERILATOR_TB := verilator --binary --timing --assert --timescale 1ns/1ps -Wall \
                --x-initial unique --x-assign unique --top-module cwk_vce_coef_store_tb

.PHONY: coef_store_test coef_store_lint coef_store_sim coef_store_formal

coef_store_test: coef_store_lint coef_store_sim

# ============================================================================
# Lint at every size, with and without the checker
# ============================================================================
coef_store_lint:
	@for size in $(COEF_STORE_LINT_SIZES); do \
	  lines=$${size%x*}; tones=$${size#*x}; \
	  defs="+define+CWK_VCE_NUM_LINES=$$lines +define+CWK_VCE_MAX_TONES=$$tones"; \
	  echo "lint: coefficient store at $$size"; \
	  verilator --lint-only -Wall --timescale 1ns/1ps $$defs $(COEF_STORE_VLT) \
	    $(COEF_STORE_RTL) $(COEF_STORE_CHK) --top-module cwk_vce_coef_store || exit 1; \
	  slang -q --timescale 1ns/1ps -DCWK_VCE_NUM_LINES=$$lines -DCWK_VCE_MAX_TONES=$$tones \
	    $(COEF_STORE_RTL) $(COEF_STORE_CHK) --top cwk_vce_coef_store || exit 1; \
	done
	@echo "lint: coefficient store testbench"
	@verilator --lint-only -Wall --timing --timescale 1ns/1ps $(COEF_STORE_VLT) \
	  $(COEF_STORE_RTL) $(COEF_STORE_CHK) $(COEF_STORE_TB) --top-module cwk_vce_coef_store_tb
	@slang -q --timescale 1ns/1ps $(COEF_STORE_RTL) $(COEF_STORE_CHK) $(COEF_STORE_TB) \
	  --top cwk_vce_coef_store_tb

# ============================================================================
# Simulation
# ============================================================================
# A fresh folder each time, because stale precompiled headers break the build.
$(COEF_STORE_BUILD)/%/tb: $(COEF_STORE_ALL)
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "build: coefficient store testbench at $*"
	@$(VERILATOR_TB) $(call size_defines,$*) $(COEF_STORE_VLT) $(COEF_STORE_RTL) \
	  $(COEF_STORE_CHK) $(COEF_STORE_TB) -Mdir $(@D) -o tb -j 2 \
	  > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

coef_store_sim: $(foreach size,$(COEF_STORE_SIZES),$(COEF_STORE_BUILD)/$(size)/tb)
	@failed=0; \
	for run in $(COEF_STORE_RUNS); do \
	  size=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; args=$${rest#*:}; \
	  log=$(COEF_STORE_BUILD)/$$size/seed$$seed.log; \
	  timeout 300 $(COEF_STORE_BUILD)/$$size/tb +seed=$$seed $${args//+/ +} \
	    +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "coef_store tb PASSED" $$log \
	     && ! grep -qE "^ERROR|%Error|Assertion failed" $$log; then \
	    echo "PASS  coef_store $$size seed $$seed"; \
	  else \
	    echo "FAIL  coef_store $$size seed $$seed (exit $$rc, $$log)"; \
	    grep -m5 -E "^ERROR|%Error|Assertion failed" $$log; failed=1; \
	  fi; \
	done; \
	exit $$failed

# ============================================================================
# Proof at 2 lines and 4 tones
# ============================================================================
coef_store_formal:
	@mkdir -p $(COEF_STORE_BUILD)
	@for task in prove cover; do \
	  log=$(COEF_STORE_BUILD)/formal_$$task.log; \
	  (cd formal/coef_store && timeout 600 sby -f -d ../../$(COEF_STORE_BUILD)/formal_$$task \
	    coef_store.sby $$task) > $$log 2>&1; rc=$$?; \
	  grep -E "DONE|summary: (successful|failed|reached|unreached)" $$log; \
	  if [ $$rc -ne 0 ] || ! grep -q "DONE (PASS" $$log; then \
	    echo "FAIL  coef_store formal $$task"; exit 1; fi; \
	  echo "PASS  coef_store formal $$task"; \
	done
