# ============================================================================
# coverage.mk : line, branch and cover point coverage of the block
# ============================================================================
# Included by the Makefile. Every Verilator row of the test list writes its
# coverage file from the test build. Rows for the event simulator count no
# coverage.

COV_DIR        := $(BUILD_DIR)/cov
COV_REPORT_DIR := $(COV_DIR)/report
COV_MIN        := 90

COV_IDS     := $(shell awk '!/^\#/ && NF >= 4 && $$3 == "verilator" {print $$1 "." $$2 "." $$3 "." $$4}' $(TEST_LIST))
COV_ENTRIES := $(foreach id,$(COV_IDS),$(id):$(LOG_DIR)/$(id).log)

# ============================================================================
# Report
# ============================================================================
# Runs that pass, or fail only as the known-issues list says, are merged by
# verilator_coverage. The check fails under COV_MIN percent of the lines or
# branches of rtl/, on a run without a verdict or coverage file, on an
# exclusion without its reason, or on a cover point of the test plan that is
# never hit and not listed as known.
define coverage_report
@mkdir -p $(COV_REPORT_DIR)
@bash dv/tests/summary.sh $(KNOWN_ISSUES) $(COV_REPORT_DIR)/results.txt \
  $(COV_ENTRIES) > $(COV_REPORT_DIR)/runs.txt 2> $(COV_REPORT_DIR)/runs.err || true
@cat $(COV_REPORT_DIR)/runs.txt
@bash dv/coverage/coverage_merge.sh $(COV_REPORT_DIR) $(COV_DATA_DIR) $(COV_REPORT_DIR)/runs.txt
@python3 dv/coverage/coverage_check.py --report $(COV_REPORT_DIR) \
  --exclusions $(COV_EXCLUSIONS) --cover-source dv/coverage/cwk_vce_cover.sv \
  --known $(KNOWN_ISSUES) --min $(COV_MIN) $(COV_CHECK_ARGS)
endef
