# ============================================================================
# pcd.mk : lint, model self-test and top-level tests of the precoder
# ============================================================================

SHELL := /bin/bash

ifndef SIMULATOR_RUN
include tools/tools.mk
endif

PCD_BUILD_DIR ?= build/pcd
PCD_LOG_DIR   := $(PCD_BUILD_DIR)/logs
PCD_RESULTS   ?= $(PCD_BUILD_DIR)/results.txt
PCD_NPROC     ?= 2

# ============================================================================
# Sources and builds
# ============================================================================
PCD_RTL_LIST     := rtl/cwk_pcd.f
PCD_CHK_LIST     := $(wildcard rtl/cwk_pcd_chk.f)
PCD_TB_LIST      := dv/pcd/tb/cwk_pcd_tb.f
PCD_RTL_WAIVERS  := rtl/cwk_pcd_lint.vlt
PCD_TB_WAIVERS   := dv/common/cwk_tb.vlt dv/pcd/tb/cwk_pcd_tb.vlt dv/pcd/tb/cwk_pcd_tb_tasks.vlt
PCD_TEST_LIST    := dv/pcd/tests/tests.txt
PCD_KNOWN_ISSUES ?= dv/tests/known_issues.txt

PCD_RTL_SOURCES   := $(wildcard rtl/cwk_pcd*.sv rtl/cwk_pcd*.f rtl/chk/cwk_pcd*.sv) \
                     rtl/cwk_fifo_sync.sv rtl/cwk_ram_1r1w.sv \
                     rtl/cwk_reset_sync.sv rtl/cwk_round_sat.sv $(PCD_RTL_WAIVERS)
PCD_TB_SOURCES    := $(wildcard dv/pcd/tb/*.sv dv/pcd/tb/*.svh dv/pcd/tb/*.f dv/common/*.sv) $(PCD_TB_WAIVERS)
PCD_MODEL_DIR     := dv/pcd/model
PCD_MODEL_CORE    := $(PCD_MODEL_DIR)/cwk_pcd_model.c $(PCD_MODEL_DIR)/cwk_pcd_model_regs.c
PCD_CHAN_C        ?= $(PCD_MODEL_DIR)/cwk_pcd_chan.c
PCD_MODEL_C       := $(PCD_MODEL_CORE) $(PCD_MODEL_DIR)/cwk_pcd_model_chan.c $(PCD_CHAN_C)
PCD_MODEL_SOURCES := $(PCD_MODEL_C) $(wildcard $(PCD_MODEL_DIR)/*.h)

# Shipped builds, and a 64-tone build for the tests that need no full size
PCD_CONFIGS         := default l2t4 l8
PCD_TEST_CONFIGS    := default t64 l8 l2t4
PCD_DEFINES_default :=
PCD_DEFINES_t64     := +define+CWK_PCD_MAX_TONES=64
PCD_DEFINES_l8      := +define+CWK_PCD_NUM_LINES=8
PCD_DEFINES_l2t4    := +define+CWK_PCD_NUM_LINES=2 +define+CWK_PCD_MAX_TONES=4

PCD_CHK_FILES = $(if $(PCD_CHK_LIST),-f $(PCD_CHK_LIST))

# ============================================================================
# Lint
# ============================================================================
PCD_VERILATOR_LINT := verilator --lint-only -Wall --timescale 1ns/1ps
PCD_SLANG_LINT     := slang -q --timescale 1ns/1ps

.PHONY: pcd-lint pcd-lint-rtl pcd-lint-tb
pcd-lint: pcd-lint-rtl pcd-lint-tb

pcd-lint-rtl:
	@for config in $(PCD_CONFIGS); do \
	  case $$config in \
	    default) defines="$(PCD_DEFINES_default)";; \
	    l2t4)    defines="$(PCD_DEFINES_l2t4)";; \
	    l8)      defines="$(PCD_DEFINES_l8)";; \
	  esac; \
	  echo "pcd-lint: $$config build"; \
	  $(PCD_VERILATOR_LINT) $$defines $(PCD_RTL_WAIVERS) -f $(PCD_RTL_LIST) \
	    --top-module cwk_pcd || exit 1; \
	  $(PCD_SLANG_LINT) $$defines -f $(PCD_RTL_LIST) --top cwk_pcd || exit 1; \
	done

# The testbench with the design and the bound checkers, in every test build
pcd-lint-tb:
	@for config in $(PCD_TEST_CONFIGS); do \
	  case $$config in \
	    default) defines="$(PCD_DEFINES_default)";; \
	    t64)     defines="$(PCD_DEFINES_t64)";; \
	    l2t4)    defines="$(PCD_DEFINES_l2t4)";; \
	    l8)      defines="$(PCD_DEFINES_l8)";; \
	  esac; \
	  echo "pcd-lint: testbench, $$config build"; \
	  $(PCD_VERILATOR_LINT) --timing $$defines $(PCD_RTL_WAIVERS) $(PCD_TB_WAIVERS) \
	    -f $(PCD_RTL_LIST) $(PCD_CHK_FILES) -f $(PCD_TB_LIST) --top-module tb || exit 1; \
	  $(PCD_SLANG_LINT) $$defines -f $(PCD_RTL_LIST) $(PCD_CHK_FILES) -f $(PCD_TB_LIST) \
	    --top tb || exit 1; \
	done

# ============================================================================
# Elaboration by synthesis lint
# ============================================================================
.PHONY: pcd-elab-default pcd-elab-l2t4

pcd-elab-default pcd-elab-l2t4: pcd-elab-%:
	@mkdir -p $(PCD_BUILD_DIR)/elab
	@echo "elab: precoder $* build"
	@if ! $(call SYNTH_LINT,$(PCD_RTL_LIST),cwk_pcd,$(subst +define+,-D ,$(PCD_DEFINES_$*))) \
	  > $(PCD_BUILD_DIR)/elab/$*.log 2>&1; then cat $(PCD_BUILD_DIR)/elab/$*.log; exit 1; fi
	@grep -E "^(Warning|Error)" $(PCD_BUILD_DIR)/elab/$*.log || true

# ============================================================================
# Reference model
# ============================================================================
PCD_VERILATOR_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
PCD_MODEL_BUILD    := $(PCD_BUILD_DIR)/model
PCD_MODEL_LIB      := $(PCD_MODEL_BUILD)/libcwk_pcd_model.a
PCD_MODEL_OBJECTS  := $(foreach source,$(PCD_MODEL_C),$(PCD_MODEL_BUILD)/$(notdir $(source:.c=.o)))
PCD_MODEL_CFLAGS   := -O2 -fPIC -std=c99 -Wall -Wextra -Werror \
                      -I$(PCD_VERILATOR_ROOT)/include/vltstd -I$(PCD_MODEL_DIR) -I$(dir $(PCD_CHAN_C))

$(PCD_MODEL_BUILD)/%.o: $(PCD_MODEL_DIR)/%.c $(wildcard $(PCD_MODEL_DIR)/*.h)
	@mkdir -p $(@D)
	$(CC) $(PCD_MODEL_CFLAGS) -c $< -o $@

# The channel library, written apart from the model, may come from elsewhere
# in a trial run.
$(PCD_MODEL_BUILD)/$(notdir $(PCD_CHAN_C:.c=.o)): $(PCD_CHAN_C) $(wildcard $(PCD_MODEL_DIR)/*.h)
	@mkdir -p $(@D)
	$(CC) $(PCD_MODEL_CFLAGS) -c $< -o $@

$(PCD_MODEL_LIB): $(PCD_MODEL_OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(PCD_MODEL_BUILD)/model_selftest: $(PCD_MODEL_CORE) $(PCD_MODEL_DIR)/model_selftest.c \
                                   $(wildcard $(PCD_MODEL_DIR)/*.h)
	@mkdir -p $(@D)
	$(CC) $(PCD_MODEL_CFLAGS) -o $@ $(PCD_MODEL_CORE) $(PCD_MODEL_DIR)/model_selftest.c -lm

.PHONY: pcd-model-test
pcd-model-test: $(PCD_MODEL_BUILD)/model_selftest
	$(PCD_MODEL_BUILD)/model_selftest

# Accuracy of the bit-accurate model on 2,048 tones, the model alone
$(PCD_MODEL_BUILD)/model_accuracy: $(PCD_MODEL_CORE) $(PCD_CHAN_C) $(PCD_MODEL_DIR)/model_accuracy.c \
                                   $(wildcard $(PCD_MODEL_DIR)/*.h)
	@mkdir -p $(@D)
	$(CC) $(PCD_MODEL_CFLAGS) -o $@ $(PCD_MODEL_CORE) $(PCD_CHAN_C) $(PCD_MODEL_DIR)/model_accuracy.c -lm

.PHONY: pcd-model-accuracy
pcd-model-accuracy: $(PCD_MODEL_BUILD)/model_accuracy
	$(PCD_MODEL_BUILD)/model_accuracy

# ============================================================================
# Testbench builds
# ============================================================================
# Verilator splits the C++ into many files, and the make that compiles them
# shares the job slots of the make that runs this one.
PCD_SIM_OPT       ?= -O1
PCD_VERILATOR_SIM := verilator --cc --exe --main --timing --assert --timescale 1ns/1ps -Wno-fatal \
                     --x-initial unique --x-assign unique --top-module tb -O3 \
                     --output-split 20000 --output-split-cfuncs 2000

# One build of each configuration, with line coverage and the cover points,
# serves both the tests and the coverage report.
PCD_COV_FLAGS      := --coverage-line --coverage-user
PCD_COV_LIST       := dv/coverage/cwk_pcd_cover.f
PCD_COV_EXCLUSIONS := dv/coverage/cwk_pcd_exclusions.vlt
PCD_COV_SOURCES    := dv/coverage/cwk_pcd_cover.sv \
                      $(PCD_COV_LIST) $(PCD_COV_EXCLUSIONS)
PCD_COV_DATA_DIR   ?= $(if $(COV_DATA_DIR),$(COV_DATA_DIR),$(PCD_BUILD_DIR)/cov/data)

$(PCD_BUILD_DIR)/vl_%/Vtb: $(PCD_RTL_SOURCES) $(PCD_TB_SOURCES) $(PCD_COV_SOURCES) $(PCD_MODEL_LIB)
	@mkdir -p $(@D)
	@echo "build: precoder testbench for $* in verilator"
	@$(PCD_VERILATOR_SIM) $(PCD_COV_FLAGS) $(PCD_DEFINES_$*) $(PCD_RTL_WAIVERS) $(PCD_TB_WAIVERS) \
	  $(PCD_COV_EXCLUSIONS) -f $(PCD_RTL_LIST) $(PCD_CHK_FILES) -f $(PCD_COV_LIST) -f $(PCD_TB_LIST) \
	  $(abspath $(PCD_MODEL_LIB)) -LDFLAGS -lm \
	  -Mdir $(@D) -o Vtb > $(PCD_BUILD_DIR)/vl_$*.build.log 2>&1 \
	  || (tail -40 $(PCD_BUILD_DIR)/vl_$*.build.log; exit 1)
	+@$(MAKE) --no-print-directory -C $(@D) -f Vtb.mk Vtb OPT_FAST=$(PCD_SIM_OPT) \
	  >> $(PCD_BUILD_DIR)/vl_$*.build.log 2>&1 \
	  || (tail -40 $(PCD_BUILD_DIR)/vl_$*.build.log; exit 1)

.PHONY: pcd-build
pcd-build: $(foreach config,$(PCD_TEST_CONFIGS),$(PCD_BUILD_DIR)/vl_$(config)/Vtb)

# ============================================================================
# Top-level tests
# ============================================================================
# A line of the test list names a test, a build, a simulator and a seed,
# followed by optional plusargs. A test's id is pcd.test.build.simulator.seed,
# and its log ends with the exit status.
PCD_TEST_IDS  := $(shell awk '!/^\#/ && NF >= 4 {print "pcd." $$1 "." $$2 "." $$3 "." $$4}' $(PCD_TEST_LIST))
PCD_TEST_LOGS := $(PCD_TEST_IDS:%=$(PCD_LOG_DIR)/%.log)
PCD_TEST_TIMEOUT ?= 1800

pcd_field = $(word $(2),$(subst ., ,$(1)))
pcd_prereq = $(if $(filter verilator,$(call pcd_field,$(1),4)),$(PCD_BUILD_DIR)/vl_$(call pcd_field,$(1),3)/Vtb,$(PCD_RTL_SOURCES) $(PCD_TB_SOURCES) $(PCD_MODEL_SOURCES))
pcd_plusargs = $(shell awk '!/^\#/ && "pcd." $$1 "." $$2 "." $$3 "." $$4 == "$(1)" {for (i = 5; i <= NF; i++) printf "%s ", $$i}' $(PCD_TEST_LIST))
pcd_sim_files = $(PCD_DEFINES_$(1)) -f $(PCD_RTL_LIST) $(PCD_CHK_FILES) -f $(PCD_TB_LIST)

.SECONDEXPANSION:
$(PCD_LOG_DIR)/pcd.%.log: $$(call pcd_prereq,pcd.$$*) $(PCD_TEST_LIST)
	@mkdir -p $(@D) $(PCD_COV_DATA_DIR)
	@rm -f $(PCD_COV_DATA_DIR)/pcd.$*.dat
	@id=pcd.$*; rc=0; \
	if [ "$(call pcd_field,pcd.$*,4)" = verilator ]; then \
	  timeout $(PCD_TEST_TIMEOUT) $(PCD_BUILD_DIR)/vl_$(call pcd_field,pcd.$*,3)/Vtb \
	    +TEST=$(call pcd_field,pcd.$*,2) +SEED=$(call pcd_field,pcd.$*,5) \
	    +verilator+seed+$(call pcd_field,pcd.$*,5) +verilator+rand+reset+2 \
	    +verilator+error+limit+50 +verilator+coverage+file+$(PCD_COV_DATA_DIR)/pcd.$*.dat \
	    $(call pcd_plusargs,pcd.$*) > $@.tmp 2>&1 || rc=$$?; \
	else \
	  timeout $(PCD_TEST_TIMEOUT) $(call SIMULATOR_RUN,$(call pcd_sim_files,$(call pcd_field,pcd.$*,3)),$(PCD_MODEL_C) -I $(PCD_MODEL_DIR) -I $(dir $(PCD_CHAN_C)),$(call pcd_field,pcd.$*,5),+TEST=$(call pcd_field,pcd.$*,2) +SEED=$(call pcd_field,pcd.$*,5) $(call pcd_plusargs,pcd.$*)) \
	    > $@.tmp 2>&1 || rc=$$?; \
	fi; \
	echo "EXIT $$rc" >> $@.tmp; mv $@.tmp $@; \
	grep -h "^RESULT" $@ | sed "s/^/$$id: /" || true; \
	echo "ran: $$id (exit $$rc)"

$(PCD_BUILD_DIR)/unit.pcd_model.log: FORCE_PCD
	@mkdir -p $(@D)
	@rc=0; $(MAKE) --no-print-directory -f dv/pcd/pcd.mk pcd-model-test > $@.tmp 2>&1 || rc=$$?; \
	echo "EXIT $$rc" >> $@.tmp; mv $@.tmp $@; echo "ran: unit.pcd_model (exit $$rc)"

$(PCD_BUILD_DIR)/unit.pcd_model_accuracy.log: FORCE_PCD
	@mkdir -p $(@D)
	@rc=0; $(MAKE) --no-print-directory -f dv/pcd/pcd.mk pcd-model-accuracy > $@.tmp 2>&1 || rc=$$?; \
	echo "EXIT $$rc" >> $@.tmp; mv $@.tmp $@; echo "ran: unit.pcd_model_accuracy (exit $$rc)"

# The feedback unit's own testbench, in both simulators
$(PCD_BUILD_DIR)/unit.pcd_feedback.log: FORCE_PCD
	@mkdir -p $(@D)
	@mkdir -p $(PCD_COV_DATA_DIR)
	@rm -f $(PCD_COV_DATA_DIR)/unit.pcd_feedback.dat
	@rc=0; $(MAKE) --no-print-directory -f dv/pcd/unit/feedback/feedback.mk fb-test fb-sim-test \
	  FB_COV_FILE=$(abspath $(PCD_COV_DATA_DIR))/unit.pcd_feedback.dat > $@.tmp 2>&1 || rc=$$?; \
	echo "EXIT $$rc" >> $@.tmp; mv $@.tmp $@; echo "ran: unit.pcd_feedback (exit $$rc)"

.PHONY: FORCE_PCD pcd-top-tests
FORCE_PCD:
pcd-top-tests: $(PCD_TEST_LOGS)

# One test alone: make -f dv/pcd/pcd.mk pcd-test-one TEST=name CFG=build SIM=simulator SEED=n
TEST ?= smoke
CFG  ?= t64
SIM  ?= verilator
SEED ?= 1

.PHONY: pcd-test-one
pcd-test-one:
	@rm -f $(PCD_LOG_DIR)/pcd.$(TEST).$(CFG).$(SIM).$(SEED).log
	@$(MAKE) --no-print-directory -f dv/pcd/pcd.mk $(PCD_LOG_DIR)/pcd.$(TEST).$(CFG).$(SIM).$(SEED).log
	@tail -5 $(PCD_LOG_DIR)/pcd.$(TEST).$(CFG).$(SIM).$(SEED).log

# Builds and tests run two jobs at a time. Known failures are
# counted as failed and reported, but do not fail the target.
.PHONY: pcd-test
pcd-test:
	@mkdir -p $(dir $(PCD_RESULTS))
	@$(MAKE) --no-print-directory -f dv/pcd/pcd.mk -k -j $(PCD_NPROC) pcd-build || true
	@$(MAKE) --no-print-directory -f dv/pcd/pcd.mk -k -j $(PCD_NPROC) \
	  $(call pcd_entry_logs,$(PCD_TEST_ENTRIES)) || true
	@bash dv/tests/summary.sh $(PCD_KNOWN_ISSUES) $(PCD_RESULTS) $(PCD_TEST_ENTRIES)

# The precoder's runs alone through the coverage report of the whole block
PCD_COV_REPORT_DIR := $(PCD_BUILD_DIR)/cov/report

.PHONY: pcd-coverage
pcd-coverage:
	@$(MAKE) --no-print-directory -f dv/pcd/pcd.mk -k pcd-build || true
	@$(MAKE) --no-print-directory -f dv/pcd/pcd.mk -k -j $(PCD_NPROC) \
	  $(call pcd_entry_logs,$(PCD_COV_ENTRIES)) || true
	@mkdir -p $(PCD_COV_REPORT_DIR)
	@bash dv/tests/summary.sh $(PCD_KNOWN_ISSUES) $(PCD_COV_REPORT_DIR)/results.txt \
	  $(PCD_COV_ENTRIES) > $(PCD_COV_REPORT_DIR)/runs.txt 2> $(PCD_COV_REPORT_DIR)/runs.err || true
	@cat $(PCD_COV_REPORT_DIR)/runs.txt
	@bash dv/coverage/coverage_merge.sh $(PCD_COV_REPORT_DIR) $(PCD_COV_DATA_DIR) \
	  $(PCD_COV_REPORT_DIR)/runs.txt
	@python3 dv/coverage/coverage_check.py --report $(PCD_COV_REPORT_DIR) \
	  --known $(PCD_KNOWN_ISSUES) --min 90 $(PCD_COV_CHECK)

.PHONY: pcd-clean
pcd-clean:
	rm -rf $(PCD_BUILD_DIR) $(dir $(PCD_RESULTS))

# ============================================================================
# Per-landing checks
# ============================================================================
# Entries of the test summary as id:log. Included by the top-level Makefile,
# the precoder's parts join the lists that its per-landing targets run.
PCD_TEST_ENTRIES := unit.pcd_model:$(PCD_BUILD_DIR)/unit.pcd_model.log \
                    unit.pcd_model_accuracy:$(PCD_BUILD_DIR)/unit.pcd_model_accuracy.log \
                    unit.pcd_feedback:$(PCD_BUILD_DIR)/unit.pcd_feedback.log \
                    $(foreach id,$(PCD_TEST_IDS),$(id):$(PCD_LOG_DIR)/$(id).log)
pcd_entry_logs    = $(foreach entry,$(1),$(lastword $(subst :, ,$(entry))))

include formal/pcd/formal.mk

# Verilator runs for the coverage report, as id:log with the coverage file
# id.dat in the coverage data folder. The feedback unit's runs are merged
# into one file.
PCD_COV_IDS     := $(shell awk '!/^\#/ && NF >= 4 && $$3 == "verilator" {print "pcd." $$1 "." $$2 "." $$3 "." $$4}' $(PCD_TEST_LIST))
PCD_COV_ENTRIES := unit.pcd_feedback:$(PCD_BUILD_DIR)/unit.pcd_feedback.log \
                   $(foreach id,$(PCD_COV_IDS),$(id):$(PCD_LOG_DIR)/$(id).log)
PCD_COV_CHECK   := --exclusions $(PCD_COV_EXCLUSIONS) --cover-source dv/coverage/cwk_pcd_cover.sv \
                   --cover-source dv/coverage/cwk_pcd_fb_cover.sv --block precoder=cwk_pcd

LINT_TARGETS   += pcd-lint
ELAB_TARGETS   += pcd-elab-default pcd-elab-l2t4
TEST_ENTRIES   += $(PCD_TEST_ENTRIES)
FORMAL_TARGETS += $(FORMAL_PCD_RUNS)
COV_ENTRIES    += $(PCD_COV_ENTRIES)
COV_CHECK_ARGS += $(PCD_COV_CHECK)
