# ============================================================================
# coverage.mk : line, branch and cover point coverage of the block
# ============================================================================
# Included by the top Makefile after its test rules, whose builds, file lists
# and test list it reuses.

COV_DIR        := $(BUILD_DIR)/cov
COV_LOG_DIR    := $(COV_DIR)/logs
COV_DATA_DIR   := $(COV_DIR)/data
COV_REPORT_DIR := $(COV_DIR)/report
COV_LIST       := dv/coverage/cwk_vce_cover.f
COV_EXCLUSIONS := dv/coverage/exclusions.vlt
COV_SCRIPT     := dv/coverage/coverage_report.py
COV_SOURCES    := dv/coverage/cwk_vce_cover.sv $(COV_LIST) $(COV_EXCLUSIONS)
COV_MIN        := 90
COV_JOBS       := $(shell echo $$(( $(NPROC) > 2 ? $(NPROC) / 2 : 1 )))

# Every Verilator row of the test list runs in a coverage build of its own
# configuration. Rows for the event simulator count no coverage.
COV_IDS  := $(shell awk '!/^\#/ && NF >= 4 && $$3 == "verilator" {print $$1 "." $$2 "." $$3 "." $$4}' $(TEST_LIST))
COV_LOGS := $(COV_IDS:%=$(COV_LOG_DIR)/%.log)

# ============================================================================
# Builds
# ============================================================================
COV_VERILATOR := $(VERILATOR_SIM) --coverage-line --coverage-user

$(COV_DIR)/vl_%/Vtb: $(RTL_SOURCES) $(TB_SOURCES) $(COV_SOURCES) $(MODEL_LIB)
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "build: coverage testbench for $*"
	@$(COV_VERILATOR) $(DEFINES_$*) $(RTL_WAIVERS) $(TB_WAIVERS) $(COV_EXCLUSIONS) \
	  -f $(LIST_$*) -f $(CHK_LIST) -f $(COV_LIST) -f $(TB_LIST) $(abspath $(MODEL_LIB)) \
	  -Mdir $(@D) -o Vtb -j $(COV_JOBS) \
	  > $(COV_DIR)/vl_$*.build.log 2>&1 || (tail -40 $(COV_DIR)/vl_$*.build.log; exit 1)

# ============================================================================
# Runs
# ============================================================================
# Each run writes its own coverage file. A log ends with the exit status, as
# the test target's logs do, so the same summary decides which runs count.
.SECONDEXPANSION:
$(COV_LOG_DIR)/%.log: $(COV_DIR)/vl_$$(call field,$$*,2)/Vtb $(TEST_LIST)
	@mkdir -p $(@D) $(COV_DATA_DIR)
	@rm -f $(COV_DATA_DIR)/$*.dat
	@rc=0; \
	timeout $(TEST_TIMEOUT) $(COV_DIR)/vl_$(call field,$*,2)/Vtb +TEST=$(call field,$*,1) \
	  +SEED=$(call field,$*,4) +verilator+seed+$(call field,$*,4) +verilator+rand+reset+2 \
	  +verilator+error+limit+50 +verilator+coverage+file+$(COV_DATA_DIR)/$*.dat \
	  $(call test_plusargs,$*) > $@.tmp 2>&1 || rc=$$?; \
	echo "EXIT $$rc" >> $@.tmp; mv $@.tmp $@; \
	echo "ran: coverage $* (exit $$rc)"

.PHONY: coverage coverage-runs
coverage-runs: $(COV_LOGS)

# ============================================================================
# Report
# ============================================================================
# Runs that pass, or fail only as the known-issues list says, are merged.
# The target fails under COV_MIN percent of lines or branches of rtl/, or
# when a cover point of the test plan is never hit and not listed as known.
coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j $(NPROC) coverage-runs || true
	@mkdir -p $(COV_REPORT_DIR)
	@bash dv/tests/summary.sh $(KNOWN_ISSUES) $(COV_REPORT_DIR)/results.txt \
	  $(foreach id,$(COV_IDS),$(id):$(COV_LOG_DIR)/$(id).log) > $(COV_REPORT_DIR)/runs.txt \
	  2> $(COV_REPORT_DIR)/runs.err || true
	@cat $(COV_REPORT_DIR)/runs.txt
	@rc=0; \
	python3 $(COV_SCRIPT) --runs $(COV_REPORT_DIR)/runs.txt --logs $(COV_LOG_DIR) \
	  --data $(COV_DATA_DIR) --exclusions $(COV_EXCLUSIONS) \
	  --cover-source dv/coverage/cwk_vce_cover.sv --known $(KNOWN_ISSUES) --min $(COV_MIN) \
	  --out $(COV_REPORT_DIR) \
	  || rc=$$?; \
	verilator_coverage --write $(COV_REPORT_DIR)/merged.dat \
	  $$(cat $(COV_REPORT_DIR)/merged_inputs.txt) > $(COV_REPORT_DIR)/merge.log 2>&1 \
	  && verilator_coverage --annotate $(COV_REPORT_DIR)/annotated --annotate-min 1 \
	  $(COV_REPORT_DIR)/merged.dat >> $(COV_REPORT_DIR)/merge.log 2>&1 \
	  || { echo "coverage: merge or annotation failed"; cat $(COV_REPORT_DIR)/merge.log; rc=1; }; \
	echo "coverage: annotated sources in $(COV_REPORT_DIR)/annotated"; \
	exit $$rc
