# ============================================================================
# mutants.mk : precoder tests run against a mutant row
# ============================================================================
# Run from the root of a mutated copy, as a unit's command in
# dv/mutants/unit_tests.tsv. The event simulator compiles each test in a
# second or two, where a testbench build takes many minutes, so a row runs
# there.

SHELL := /bin/bash

PCD_MUT_CFG    ?= t64
PCD_MUT_SIM    ?= simulator
PCD_MUT_SEED   ?= 1
PCD_MUT_LIST   := dv/pcd/tests/tests.txt
PCD_MUT_LOGS   := build/pcd-dv/logs
PCD_MUT_ERRORS := %Error|^ERROR|Assertion failed|TEST FAILED

# unit tests first, then every other test of the list on that build
PCD_MUT_FIRST  ?=
PCD_MUT_LISTED := $(shell awk '!/^\#/ && NF >= 4 && $$2 == "$(PCD_MUT_CFG)" && !seen[$$1]++ {print $$1}' $(PCD_MUT_LIST))
PCD_MUT_TESTS  ?= $(PCD_MUT_FIRST) $(filter-out $(PCD_MUT_FIRST),$(PCD_MUT_LISTED))

.PHONY: pcd-mut-top pcd-mut-fb

# ----------------------------------------------------------------------------
# Top-level tests, stopping at the first that fails
# ----------------------------------------------------------------------------
pcd-mut-top:
	@[ -n "$(strip $(PCD_MUT_TESTS))" ] || { echo "no test for build $(PCD_MUT_CFG)"; exit 1; }
	@for test in $(PCD_MUT_TESTS); do \
	  log=$(PCD_MUT_LOGS)/pcd.$$test.$(PCD_MUT_CFG).$(PCD_MUT_SIM).$(PCD_MUT_SEED).log; \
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
# Feedback unit testbench
# ----------------------------------------------------------------------------
pcd-mut-fb:
	@$(MAKE) --no-print-directory -f dv/pcd/unit/feedback/feedback.mk fb-sim-test
