# ============================================================================
# Makefile : lint, elaboration and tests of the block
# ============================================================================

SHELL := /bin/bash

BUILD_DIR := build
TB_DIR    := $(BUILD_DIR)/tb
LOG_DIR   := $(TB_DIR)/logs
UNIT_DIR  := $(BUILD_DIR)/unit
RESULTS   := $(BUILD_DIR)/results.txt
NPROC     := $(shell nproc 2>/dev/null || echo 2)

# A make started without -j takes one job slot for each core this process may
# run on. Under another make, the slots of that make's job server are shared.
ifeq ($(filter -j% --jobserver-auth=%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(NPROC) --output-sync=target
endif

# Verilator's makefiles put OBJCACHE before every compile. The cache lies in
# the build folder, so that it works with an empty HOME, and mutant copies and
# further builds recompile only the files that changed.
ifneq ($(shell command -v ccache),)
export OBJCACHE   ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
endif

# SIM selects the simulator of test-one: verilator, or the event simulator
# named in the tools include.
SIM  ?= verilator
TEST ?= smoke
CFG  ?= default
SEED ?= 1

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include formal/top/formal.mk

# ============================================================================
# Sources and builds
# ============================================================================
RTL_LIST     := rtl/cwk_vce.f
RTL_MIN_LIST := rtl/cwk_vce_min.f
CHK_LIST     := rtl/cwk_vce_chk.f
TB_LIST      := dv/tb/cwk_vce_tb.f
RTL_WAIVERS  := rtl/cwk_vce_lint.vlt
TB_WAIVERS   := dv/common/cwk_tb.vlt dv/tb/cwk_vce_tb.vlt dv/tb/cwk_vce_tb_tasks.vlt
TEST_LIST    := dv/tests/tests.txt
KNOWN_ISSUES := dv/tests/known_issues.txt

RTL_SOURCES   := $(wildcard rtl/*.sv rtl/*.f rtl/chk/*.sv formal/top/*_sva.sv) $(RTL_WAIVERS)
TB_SOURCES    := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f dv/common/*.sv) $(TB_WAIVERS)
MODEL_C       := $(wildcard dv/model/cwk_vce_model*.c)
MODEL_SOURCES := $(MODEL_C) $(wildcard dv/model/*.h)

# Shipped builds and the reduced sizes of the test runs
CONFIGS         := default min l2t4 l8
LIST_default    := $(RTL_LIST)
LIST_min        := $(RTL_MIN_LIST)
LIST_l2t4       := $(RTL_LIST)
LIST_l8         := $(RTL_LIST)
DEFINES_default :=
DEFINES_min     :=
DEFINES_l2t4    := +define+CWK_VCE_NUM_LINES=2 +define+CWK_VCE_MAX_TONES=4
DEFINES_l8      := +define+CWK_VCE_NUM_LINES=8

# ============================================================================
# Lint
# ============================================================================
VERILATOR_LINT := verilator --lint-only -Wall --timescale 1ns/1ps
SLANG_LINT     := slang -q --timescale 1ns/1ps

.PHONY: lint-rtl-default lint-rtl-min lint-tb
LINT_TARGETS := lint-rtl-default lint-rtl-min lint-tb

lint-rtl-default lint-rtl-min: lint-rtl-%:
	@echo "lint: $* build"
	@$(VERILATOR_LINT) $(RTL_WAIVERS) -f $(LIST_$*) --top-module cwk_vce
	@$(SLANG_LINT) -f $(LIST_$*) --top cwk_vce

# The testbench with the design and the bound checkers
lint-tb:
	@echo "lint: testbench"
	@$(VERILATOR_LINT) --timing $(RTL_WAIVERS) $(TB_WAIVERS) -f $(RTL_LIST) -f $(CHK_LIST) \
	  -f $(TB_LIST) --top-module tb
	@$(SLANG_LINT) -f $(RTL_LIST) -f $(CHK_LIST) -f $(TB_LIST) --top tb

# ============================================================================
# Elaboration by synthesis lint
# ============================================================================
.PHONY: elab-default elab-min
ELAB_TARGETS := elab-default elab-min

elab-default elab-min: elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: $* build"
	@if ! $(call SYNTH_LINT,$(LIST_$*)) > $(BUILD_DIR)/elab/$*.log 2>&1; then \
	  cat $(BUILD_DIR)/elab/$*.log; exit 1; fi
	@grep -E "^(Warning|Error)" $(BUILD_DIR)/elab/$*.log || true

# ============================================================================
# Reference model
# ============================================================================
VERILATOR_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
MODEL_BUILD_DIR      := $(TB_DIR)/model
MODEL_LIB      := $(MODEL_BUILD_DIR)/libcwk_vce_model.a
MODEL_OBJECTS  := $(patsubst dv/model/%.c,$(MODEL_BUILD_DIR)/%.o,$(MODEL_C))

$(MODEL_BUILD_DIR)/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(CC) -O2 -fPIC -std=c99 -Wall -Werror -I$(VERILATOR_ROOT)/include/vltstd -Idv/model -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJECTS)
	rm -f $@
	ar rcs $@ $^

# ============================================================================
# Testbench builds
# ============================================================================
# One build of each configuration, with line coverage and the cover points,
# serves both the tests and the coverage report. Verilator splits its C++
# into many files, and the make that compiles them shares this make's job
# slots.
COV_LIST       := dv/coverage/cwk_vce_cover.f
COV_EXCLUSIONS := dv/coverage/exclusions.vlt
COV_SOURCES    := dv/coverage/cwk_vce_cover.sv $(COV_LIST) $(COV_EXCLUSIONS)
COV_DATA_DIR   := $(BUILD_DIR)/cov/data

# Verilator's fast C++ is compiled at -O1, which builds faster
# than Verilator's default of -Os and runs the long tests no slower.
SIM_OPT := -O1

VERILATOR_SIM := verilator --cc --exe --main --timing --assert --timescale 1ns/1ps -Wno-fatal \
                 --x-initial unique --x-assign unique --top-module tb -O3 \
                 --coverage-line --coverage-user \
                 --output-split 20000 --output-split-cfuncs 2000

# Where a run makes these builds, every other part waits for them, because
# most top-level runs need one and their compiles fill every job slot.
TEST_BUILDS := $(CONFIGS:%=$(TB_DIR)/vl_%/Vtb)
ifneq ($(filter test coverage,$(MAKECMDGOALS)),)
BUILDS_FIRST := $(TEST_BUILDS)
endif

$(TB_DIR)/vl_%/Vtb: $(RTL_SOURCES) $(TB_SOURCES) $(COV_SOURCES) $(MODEL_LIB)
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "build: testbench for $* in verilator"
	@$(VERILATOR_SIM) $(DEFINES_$*) $(RTL_WAIVERS) $(TB_WAIVERS) $(COV_EXCLUSIONS) \
	  -f $(LIST_$*) -f $(CHK_LIST) -f $(COV_LIST) -f $(TB_LIST) $(abspath $(MODEL_LIB)) \
	  -Mdir $(@D) -o Vtb > $(TB_DIR)/vl_$*.build.log 2>&1 \
	  || (tail -40 $(TB_DIR)/vl_$*.build.log; exit 1)
	+@$(MAKE) --no-print-directory -C $(@D) -f Vtb.mk Vtb OPT_FAST=$(SIM_OPT) >> $(TB_DIR)/vl_$*.build.log 2>&1 \
	  || (tail -40 $(TB_DIR)/vl_$*.build.log; exit 1)

# ============================================================================
# Top-level tests
# ============================================================================
# Each line of the test list names a test, a build, a simulator and a seed,
# followed by optional plusargs. A run at a seed that the list does not name
# takes the plusargs of the test's first line for that build and simulator.
# A log ends with the exit status. A Verilator run also writes its coverage
# file.
TEST_IDS := $(shell awk '!/^\#/ && NF >= 4 {print $$1 "." $$2 "." $$3 "." $$4}' $(TEST_LIST))
TEST_LOGS := $(TEST_IDS:%=$(LOG_DIR)/%.log)
TEST_TIMEOUT := 600

field = $(word $(2),$(subst ., ,$(1)))
test_prereq = $(if $(filter verilator,$(call field,$(1),3)),$(TB_DIR)/vl_$(call field,$(1),2)/Vtb,$(RTL_SOURCES) $(TB_SOURCES) $(MODEL_SOURCES))
test_plusargs = $(shell awk '!/^\#/ && NF >= 4 && $$1 "." $$2 "." $$3 == "$(basename $(1))" { \
  args = ""; for (i = 5; i <= NF; i++) args = args $$i " "; \
  if ($$4 == "$(call field,$(1),4)") { exact = args; found = 1 } else if (!other_set) { other = args; other_set = 1 } } \
  END { printf "%s", found ? exact : other }' $(TEST_LIST))
sim_files = $(DEFINES_$(1)) -f $(LIST_$(1)) -f $(CHK_LIST) -f $(TB_LIST)

.SECONDEXPANSION:
$(LOG_DIR)/%.log: $$(call test_prereq,$$*) $(TEST_LIST) | $(BUILDS_FIRST)
	@mkdir -p $(@D) $(COV_DATA_DIR)
	@rm -f $(COV_DATA_DIR)/$*.dat
	@rc=0; \
	if [ "$(call field,$*,3)" = verilator ]; then \
	  timeout $(TEST_TIMEOUT) $(TB_DIR)/vl_$(call field,$*,2)/Vtb +TEST=$(call field,$*,1) \
	    +SEED=$(call field,$*,4) +verilator+seed+$(call field,$*,4) +verilator+rand+reset+2 +verilator+error+limit+50 \
	    +verilator+coverage+file+$(COV_DATA_DIR)/$*.dat \
	    $(call test_plusargs,$*) > $@.tmp 2>&1 || rc=$$?; \
	else \
	  timeout $(TEST_TIMEOUT) $(call SIMULATOR_RUN,$(call sim_files,$(call field,$*,2)),$(MODEL_C) -I dv/model,$(call field,$*,4),+TEST=$(call field,$*,1) +SEED=$(call field,$*,4) $(call test_plusargs,$*)) \
	    > $@.tmp 2>&1 || rc=$$?; \
	fi; \
	echo "EXIT $$rc" >> $@.tmp; mv $@.tmp $@; \
	grep -h "^RESULT" $@ | sed "s/^/$*: /" || true; \
	echo "ran: $* (exit $$rc)"

.PHONY: top-tests
top-tests: $(TEST_LOGS)

# One test alone: make test-one TEST=name CFG=build SIM=simulator SEED=n
.PHONY: test-one
test-one:
	@rm -f $(LOG_DIR)/$(TEST).$(CFG).$(SIM).$(SEED).log
	@$(MAKE) --no-print-directory $(LOG_DIR)/$(TEST).$(CFG).$(SIM).$(SEED).log
	@tail -5 $(LOG_DIR)/$(TEST).$(CFG).$(SIM).$(SEED).log

# ============================================================================
# Robustness over seeds
# ============================================================================
# The impulse figures of robust, track_perturbed and track_near over seeds 1
# to ROBUST_SEEDS, outside the per-landing checks. Each run must pass or fail
# only as the known-issues list says, and must print its figure.
ROBUST_SEEDS ?= 64
ROBUST_IDS   := $(foreach seed,$(shell seq 1 $(ROBUST_SEEDS)), \
                  robust.default.verilator.$(seed) track_perturbed.default.verilator.$(seed) \
                  track_perturbed.min.verilator.$(seed) track_near.default.verilator.$(seed) \
                  track_near.min.verilator.$(seed))

.PHONY: robust-seeds
robust-seeds: $(ROBUST_IDS:%=$(LOG_DIR)/%.log)
	@bash dv/tests/robust_seeds.sh $(KNOWN_ISSUES) $(BUILD_DIR)/robust_seeds.txt \
	  $(foreach id,$(ROBUST_IDS),$(id):$(LOG_DIR)/$(id).log)

# ============================================================================
# Unit tests
# ============================================================================
# A unit folder under dv/unit, and the model folder, bring a make fragment
# (*.mk or Makefile.frag) whose first target ending in test runs from the
# repository root.
UNIT_FOLDERS := $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/))) model

UNIT_LOGS := $(UNIT_FOLDERS:%=$(UNIT_DIR)/%.log)

$(UNIT_DIR)/%.log: FORCE | $(BUILDS_FIRST)
	@mkdir -p $(@D)
	@folder=dv/unit/$*; [ $* = model ] && folder=dv/model; \
	fragment=$$(ls $$folder/*.mk $$folder/Makefile.frag 2>/dev/null | head -1); \
	target=""; \
	if [ -n "$$fragment" ]; then \
	  target=$$(grep -oE '^[A-Za-z0-9_.-]+test:' $$fragment | head -1 | tr -d ':'); \
	fi; \
	if [ -z "$$target" ]; then \
	  echo "no make fragment with a test target in $$folder" > $@; echo "EXIT 2" >> $@; \
	else \
	  rc=0; $(MAKE) --no-print-directory -f $$fragment $$target > $@.tmp 2>&1 || rc=$$?; \
	  echo "EXIT $$rc" >> $@.tmp; mv $@.tmp $@; \
	fi; \
	echo "ran: unit.$* ($$(tail -n 1 $@))"

.PHONY: unit-tests FORCE
unit-tests: $(UNIT_LOGS)

# Entries of the test summary, as id:log
TEST_ENTRIES := $(foreach unit,$(UNIT_FOLDERS),unit.$(unit):$(UNIT_DIR)/$(unit).log) \
                $(foreach id,$(TEST_IDS),$(id):$(LOG_DIR)/$(id).log)

include dv/coverage/coverage.mk
include dv/mutants/mutants.mk

# ============================================================================
# Further blocks
# ============================================================================
# A further block's make fragment is included here. It appends its own
# targets to LINT_TARGETS, ELAB_TARGETS, MUTANT_VERDICTS and FORMAL_TARGETS,
# its test logs to TEST_ENTRIES (id:log), and its Verilator runs to
# COV_ENTRIES (id:log, with the coverage file in COV_DATA_DIR as id.dat).
BLOCK_FRAGMENTS ?= dv/pcd/pcd.mk
include $(BLOCK_FRAGMENTS)

# ============================================================================
# Per-landing targets
# ============================================================================
# Every target below runs its parts side by side in this make's job slots.
# Known test failures are counted as failed and reported, but do not fail
# the test target.
entry_logs = $(foreach entry,$(1),$(lastword $(subst :, ,$(entry))))

.PHONY: lint elab test mutants formal coverage
lint: $(LINT_TARGETS)

elab: $(ELAB_TARGETS)

test: $(TEST_BUILDS) $(call entry_logs,$(TEST_ENTRIES))
	@bash dv/tests/summary.sh $(KNOWN_ISSUES) $(RESULTS) $(TEST_ENTRIES)

$(MUTANT_VERDICTS) $(MUTANT_REFERENCES) $(MUTANT_EQUIV_TARGETS) $(FORMAL_TARGETS): | $(BUILDS_FIRST)

mutants: $(MUTANT_EQUIV_TARGETS) $(MUTANT_VERDICTS)
	@bash dv/mutants/summary.sh $(MUTANT_VERDICTS)

formal: $(FORMAL_TARGETS)

coverage: $(call entry_logs,$(COV_ENTRIES))
	$(coverage_report)

# ============================================================================
# Housekeeping
# ============================================================================
# A missing tool fails here rather than as a skipped step.
.PHONY: tool-versions
tool-versions:
	@verilator --version
	@slang --version
	@$(SIMULATOR_VERSION)
	@$(SYNTH_LINT_VERSION)

.PHONY: clean
clean:
	rm -rf $(BUILD_DIR)
