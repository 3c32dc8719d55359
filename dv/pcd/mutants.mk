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
PCD_MUT_LOGS   := build/pcd/logs
PCD_MUT_ERRORS := %Error|^ERROR|Assertion failed|TEST FAILED

# unit tests first, then every other test of the list on that build
PCD_MUT_FIRST  ?=
PCD_MUT_LISTED := $(shell awk '!/^\#/ && NF >= 4 && $$2 == "$(PCD_MUT_CFG)" && !seen[$$1]++ {print $$1}' $(PCD_MUT_LIST))
PCD_MUT_TESTS  ?= $(PCD_MUT_FIRST) $(filter-out $(PCD_MUT_FIRST),$(PCD_MUT_LISTED))
PCD_MUT_OTHER  := $(filter-out $(PCD_MUT_LISTED),$(PCD_MUT_TESTS))

.PHONY: pcd-mut-top pcd-mut-fb

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
# Each target writes its verdict to PCD_MUT_STATUS: 0 when every test passed,
# 1 when a test failed (a kill), 125 when a test ended without a verdict or
# left no log (no kill). make itself exits 2 on any failure, so the row's
# command exits with the status read back from the file.
PCD_MUT_STATUS     := build/pcd/mutant_status
PCD_MUT_NO_VERDICT := 125

# ----------------------------------------------------------------------------
# Top-level tests, stopping at the first that fails
# ----------------------------------------------------------------------------
pcd-mut-top:
	@mkdir -p $(dir $(PCD_MUT_STATUS)); echo $(PCD_MUT_NO_VERDICT) > $(PCD_MUT_STATUS)
	@[ -n "$(strip $(PCD_MUT_TESTS))" ] || { echo "no test for build $(PCD_MUT_CFG)"; exit 1; }
	@[ -z "$(strip $(PCD_MUT_OTHER))" ] || { echo "not listed for build $(PCD_MUT_CFG): $(PCD_MUT_OTHER)"; exit 1; }
	@for test in $(PCD_MUT_TESTS); do \
	  log=$(PCD_MUT_LOGS)/pcd.$$test.$(PCD_MUT_CFG).$(PCD_MUT_SIM).$(PCD_MUT_SEED).log; \
	  rm -f $$log; \
	  $(MAKE) --no-print-directory -f dv/pcd/pcd.mk $$log > /dev/null; \
	  if [ ! -f $$log ]; then \
	    echo "NO VERDICT $$test (no log)"; exit 1; \
	  elif grep -q "^EXIT 0$$" $$log && grep -q "^TEST PASSED" $$log \
	     && ! grep -qE "$(PCD_MUT_ERRORS)" $$log; then \
	    echo "passed $$test"; \
	  elif grep -qE "$(PCD_MUT_ERRORS)" $$log; then \
	    echo "FAILED $$test ($$log)"; \
	    grep -m 3 -E "$(PCD_MUT_ERRORS)" $$log | sed "s/^/  /"; \
	    echo 1 > $(PCD_MUT_STATUS); exit 1; \
	  else \
	    echo "NO VERDICT $$test ($$log)"; tail -n 3 $$log; exit 1; \
	  fi; \
	done; \
	echo 0 > $(PCD_MUT_STATUS)

# ----------------------------------------------------------------------------
# Feedback unit testbench
# ----------------------------------------------------------------------------
# The testbench's make fails on any test without its pass line, so the logs
# are read again here for a verdict.
PCD_MUT_FB_BUILD  := build/pcd/unit/feedback_mutant
PCD_MUT_FB_ERRORS := ^FAIL|ERROR|rror

pcd-mut-fb:
	@mkdir -p $(dir $(PCD_MUT_STATUS)); echo $(PCD_MUT_NO_VERDICT) > $(PCD_MUT_STATUS)
	@rm -f $(PCD_MUT_FB_BUILD)/sim.*.log
	@$(MAKE) --no-print-directory -f dv/pcd/unit/feedback/feedback.mk fb-sim-test \
	  FB_BUILD=$(PCD_MUT_FB_BUILD) || true
	@logs=$$(ls $(PCD_MUT_FB_BUILD)/sim.*.log 2>/dev/null); \
	if [ -z "$$logs" ]; then echo "NO VERDICT (no log)"; exit 1; fi; \
	if grep -lE "$(PCD_MUT_FB_ERRORS)" $$logs; then echo 1 > $(PCD_MUT_STATUS); exit 1; fi; \
	for log in $$logs; do \
	  grep -q "^PASS " $$log || { echo "NO VERDICT ($$log)"; exit 1; }; \
	done; \
	echo 0 > $(PCD_MUT_STATUS)
