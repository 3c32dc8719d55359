# ============================================================================
# feedback.mk : precoder feedback unit tests
# ============================================================================
# Run from the repository root:
#   make -f dv/pcd/unit/feedback/feedback.mk fb-test      every build and test
#   make -f dv/pcd/unit/feedback/feedback.mk fb-sim-test  event simulator, 16 and 2 lines
#   make -f dv/pcd/unit/feedback/feedback.mk fb-lint      testbench lint
#   make -f dv/pcd/unit/feedback/feedback.mk chan-selftest channel library alone

SHELL := /bin/bash

include tools/tools.mk

FB_DIR   ?= dv/pcd/unit/feedback
FB_BUILD ?= build/pcd/unit/feedback
FB_SEED  ?= 1
FB_SEEDS ?= 1 2
FB_TESTS ?= identity reverse random_order worst_order contexts paced late codes linear \
            effective fullscale zero scales abort reuse timing reset random
FB_SIM_TESTS ?= $(FB_TESTS)
FB_SIM_BUILDS ?= l16 l2

FB_RTL ?= rtl/cwk_pcd_pkg.sv rtl/cwk_pcd_cmul.sv rtl/cwk_round_sat.sv rtl/cwk_fifo_sync.sv \
          rtl/cwk_ram_1r1w.sv $(sort $(wildcard rtl/cwk_pcd_feedback*.sv)) \
          $(wildcard rtl/chk/cwk_fifo_sync_chk.sv rtl/chk/cwk_pcd_feedback_chk.sv)
FB_TB  := $(FB_DIR)/fb_ref_pkg.sv dv/coverage/cwk_pcd_fb_cover.sv $(FB_DIR)/cwk_pcd_feedback_tb.sv

# Line coverage and cover points of every Verilator run, merged into
# FB_COV_FILE when it is set
FB_COV_FILE ?=
FB_COV_DIR  := $(FB_BUILD)/cov
FB_COV_EXCLUSIONS := $(wildcard dv/coverage/cwk_pcd_exclusions.vlt)

# builds: lines and largest tone count
FB_BUILDS     ?= l16 l8 l2
FB_LINES_l16  := 16
FB_TONES_l16  := 2048
FB_LINES_l8   := 8
FB_TONES_l8   := 2048
FB_LINES_l2   := 2
FB_TONES_l2   := 4

FB_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/1ps \
             --x-initial unique --x-assign unique -O1 -j 2 -CFLAGS -O0 \
             --coverage-line --coverage-user

fb_defines = +define+CWK_PCD_NUM_LINES=$(FB_LINES_$(1)) +define+CWK_PCD_MAX_TONES=$(FB_TONES_$(1))

.PHONY: fb-test fb-sim-test fb-lint chan-selftest $(FB_BUILDS:%=fb-build-%)

# ----------------------------------------------------------------------------
# Verilator: every test on every build
# ----------------------------------------------------------------------------
# A build that fails counts every test of that build as failed.
fb-test:
	@mkdir -p $(FB_BUILD) $(FB_COV_DIR); rm -f $(FB_COV_DIR)/*.dat; passed=0; failed=0; \
	for build in $(FB_BUILDS); do \
	  if ! $(MAKE) --no-print-directory -f $(FB_DIR)/feedback.mk fb-build-$$build; then \
	    for test in $(FB_TESTS); do for seed in $(FB_SEEDS); do \
	      echo "FAILED feedback.$$build.$$test.$$seed (no build)"; failed=$$((failed + 1)); \
	    done; done; continue; \
	  fi; \
	  for test in $(FB_TESTS); do for seed in $(FB_SEEDS); do \
	    name=feedback.$$build.$$test.$$seed; log=$(FB_BUILD)/$$build.$$test.$$seed.log; rc=0; \
	    timeout 600 $(FB_BUILD)/$$build/tb +TEST=$$test +SEED=$$seed \
	      +verilator+seed+$$seed +verilator+rand+reset+2 \
	      +verilator+coverage+file+$(FB_COV_DIR)/$$build.$$test.$$seed.dat > $$log 2>&1 || rc=$$?; \
	    grep -h "^chain" $$log | sed "s/^/$$name: /"; \
	    if [ $$rc -eq 0 ] && grep -q "^PASS $$test$$" $$log && ! grep -q "%Error" $$log; then \
	      echo "passed $$name"; passed=$$((passed + 1)); \
	    else \
	      echo "FAILED $$name (exit $$rc, $$log)"; \
	      grep -m 3 "ERROR\|%Error\|^FAIL" $$log | sed "s/^/  /"; failed=$$((failed + 1)); \
	    fi; \
	  done; done; \
	done; \
	if [ -n "$(FB_COV_FILE)" ]; then \
	  verilator_coverage --write $(FB_COV_FILE) $(FB_COV_DIR)/*.dat > $(FB_COV_DIR)/merge.log 2>&1 \
	    || { echo "FAILED coverage merge ($(FB_COV_DIR)/merge.log)"; failed=$$((failed + 1)); }; \
	fi; \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

$(FB_BUILDS:%=fb-build-%): fb-build-%:
	@mkdir -p $(FB_BUILD)
	@echo "build: feedback unit, $(FB_LINES_$*) lines"
	@nice verilator $(FB_VFLAGS) --top-module tb $(call fb_defines,$*) \
	  --Mdir $(FB_BUILD)/$* -o tb $(FB_DIR)/lint.vlt $(FB_COV_EXCLUSIONS) $(FB_RTL) $(FB_TB) \
	  > $(FB_BUILD)/$*.build.log 2>&1 || { tail -30 $(FB_BUILD)/$*.build.log; exit 1; }

# ----------------------------------------------------------------------------
# Event simulator: a subset on the default build
# ----------------------------------------------------------------------------
fb-sim-test:
	@mkdir -p $(FB_BUILD); passed=0; failed=0; \
	$(foreach build,$(FB_SIM_BUILDS), \
	for test in $(FB_SIM_TESTS); do \
	  log=$(FB_BUILD)/sim.$(build).$$test.log; rc=0; \
	  timeout 900 $(call SIMULATOR_RUN,$(call fb_defines,$(build)) $(FB_RTL) $(FB_TB),,$(FB_SEED),+TEST=$$test +SEED=$(FB_SEED)) \
	    > $$log 2>&1 || rc=$$?; \
	  grep -h "^chain" $$log | sed "s/^/feedback.sim.$(build).$$test: /"; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$test$$" $$log; then \
	    echo "passed feedback.sim.$(build).$$test"; passed=$$((passed + 1)); \
	  else \
	    echo "FAILED feedback.sim.$(build).$$test (exit $$rc, $$log)"; \
	    grep -m 3 "ERROR\|rror\|^FAIL" $$log | sed "s/^/  /"; failed=$$((failed + 1)); \
	  fi; \
	done;) \
	echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# ----------------------------------------------------------------------------
# Lint of the testbench
# ----------------------------------------------------------------------------
fb-lint:
	@for build in $(FB_BUILDS); do \
	  echo "lint: feedback testbench, $$build"; \
	  verilator --lint-only -Wall --timing --timescale 1ns/1ps $(FB_DIR)/lint.vlt --top-module tb \
	    +define+CWK_PCD_NUM_LINES=$$(echo $$build | tr -dc 0-9) $(FB_RTL) $(FB_TB) || exit 1; \
	  slang -q --timescale 1ns/1ps --top tb -DCWK_PCD_NUM_LINES=$$(echo $$build | tr -dc 0-9) \
	    $(FB_RTL) $(FB_TB) || exit 1; \
	done

# ----------------------------------------------------------------------------
# Channel library of the reference model, alone
# ----------------------------------------------------------------------------
CHAN_DIR := dv/pcd/model

chan-selftest:
	@mkdir -p $(FB_BUILD)/chan
	@$(CC) -O2 -std=c99 -Wall -Wextra -Werror -I$(CHAN_DIR) $(CHAN_DIR)/chan_selftest.c -lm \
	  -o $(FB_BUILD)/chan/chan_selftest
	@$(FB_BUILD)/chan/chan_selftest
