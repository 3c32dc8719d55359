# ============================================================================
# mutants.mk : precoder tests run against a mutant row
# ============================================================================
# Run from the root of a mutated copy, as a unit's command in
# dv/mutants/unit_tests.tsv. Each target fails at the first test that fails.

SHELL := /bin/bash

include dv/pcd/unit/feedback/feedback.mk

PCD_MUT_CFG    ?= t64
PCD_MUT_SEED   ?= 1
PCD_MUT_TESTS  ?= smoke
PCD_MUT_LOGS   := build/pcd-dv/logs
PCD_MUT_ERRORS := %Error|^ERROR|Assertion failed|TEST FAILED

FB_MUT_BUILD ?= l16
FB_MUT_TESTS ?= $(FB_TESTS)

.PHONY: pcd-mut-top pcd-mut-fb

# ----------------------------------------------------------------------------
# Top-level tests on one build
# ----------------------------------------------------------------------------
pcd-mut-top:
	@$(MAKE) --no-print-directory -f dv/pcd/pcd.mk build/pcd-dv/vl_$(PCD_MUT_CFG)/Vtb
	@for test in $(PCD_MUT_TESTS); do \
	  log=$(PCD_MUT_LOGS)/pcd.$$test.$(PCD_MUT_CFG).verilator.$(PCD_MUT_SEED).log; \
	  rm -f $$log; \
	  $(MAKE) --no-print-directory -f dv/pcd/pcd.mk $$log > /dev/null || exit 1; \
	  if grep -q "^EXIT 0$$" $$log && grep -q "^TEST PASSED" $$log \
	     && ! grep -qE "$(PCD_MUT_ERRORS)" $$log; then \
	    echo "passed $$test"; \
	  else \
	    echo "FAILED $$test ($$log)"; \
	    grep -m 3 -E "$(PCD_MUT_ERRORS)" $$log | sed "s/^/  /"; \
	    exit 1; \
	  fi; \
	done

# ----------------------------------------------------------------------------
# Feedback unit testbench on one build and seed
# ----------------------------------------------------------------------------
# Warnings stay warnings here, because an operator change can leave a
# signal unused without breaking the build.
pcd-mut-fb:
	@$(MAKE) --no-print-directory -f $(FB_DIR)/feedback.mk fb-test \
	  FB_BUILDS=$(FB_MUT_BUILD) FB_SEEDS=1 FB_TESTS="$(FB_MUT_TESTS)" \
	  FB_VFLAGS="$(FB_VFLAGS) -Wno-fatal"
