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
# A failing test exits 1, a kill. A test that ends without a verdict, or a
# log that is missing, exits with PCD_MUT_NO_VERDICT, which is no kill.
PCD_MUT_NO_VERDICT := 125

pcd-mut-top:
	@[ -n "$(strip $(PCD_MUT_TESTS))" ] || { echo "no test for build $(PCD_MUT_CFG)"; exit $(PCD_MUT_NO_VERDICT); }
	@for test in $(PCD_MUT_TESTS); do \
	  log=$(PCD_MUT_LOGS)/pcd.$$test.$(PCD_MUT_CFG).$(PCD_MUT_SIM).$(PCD_MUT_SEED).log; \
	  rm -f $$log; \
	  $(MAKE) --no-print-directory -f dv/pcd/pcd.mk $$log > /dev/null; \
	  if [ ! -f $$log ]; then \
	    echo "NO VERDICT $$test (no log)"; exit $(PCD_MUT_NO_VERDICT); \
	  elif grep -q "^EXIT 0$$" $$log && grep -q "^TEST PASSED" $$log \
	     && ! grep -qE "$(PCD_MUT_ERRORS)" $$log; then \
	    echo "passed $$test"; \
	  elif grep -qE "$(PCD_MUT_ERRORS)" $$log; then \
	    echo "FAILED $$test ($$log)"; \
	    grep -m 3 -E "$(PCD_MUT_ERRORS)" $$log | sed "s/^/  /"; \
	    exit 1; \
	  else \
	    echo "NO VERDICT $$test ($$log)"; tail -n 3 $$log; exit $(PCD_MUT_NO_VERDICT); \
	  fi; \
	done

# ----------------------------------------------------------------------------
# Feedback unit testbench
# ----------------------------------------------------------------------------
# The testbench's make fails on any test without its pass line, so the logs
# are read again here for a verdict.
PCD_MUT_FB_BUILD := build/pcd-fb-dv
PCD_MUT_FB_ERRORS := ^FAIL|ERROR|rror

pcd-mut-fb:
	@rm -f $(PCD_MUT_FB_BUILD)/sim.*.log
	@$(MAKE) --no-print-directory -f dv/pcd/unit/feedback/feedback.mk fb-sim-test \
	  FB_BUILD=$(PCD_MUT_FB_BUILD) || true
	@logs=$$(ls $(PCD_MUT_FB_BUILD)/sim.*.log 2>/dev/null); \
	if [ -z "$$logs" ]; then echo "NO VERDICT (no log)"; exit $(PCD_MUT_NO_VERDICT); fi; \
	if grep -lE "$(PCD_MUT_FB_ERRORS)" $$logs; then exit 1; fi; \
	for log in $$logs; do \
	  grep -q "^PASS " $$log || { echo "NO VERDICT ($$log)"; exit $(PCD_MUT_NO_VERDICT); }; \
	done
