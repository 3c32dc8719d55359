# ============================================================================
# mutants.mk : mutant runs and equivalence proofs of survivors
# ============================================================================
# Included by the Makefile. Each row of dv/mutants/mutants.tsv is applied to a
# copy of the tree and run against its unit's test, as a target of its own.
# A survivor fails the target unless its equivalence proof passes again, or
# it is waived with a reason in dv/mutants/waivers.tsv.

MUTANT_DIR      := $(BUILD_DIR)/mutants
MUTANT_TABLE    := dv/mutants/mutants.tsv
MUTANT_IDS      := $(shell awk -F'\t' '!/^\#/ && NF >= 7 {print $$1}' $(MUTANT_TABLE))
MUTANT_VERDICTS := $(MUTANT_IDS:%=$(MUTANT_DIR)/%.verdict)

.PHONY: mutant-equiv

# Each row's test command first runs once in an unmutated copy. It must pass
# there, and its time sets the wall-clock limit of every row it serves.
MUTANT_KEYS := $(shell python3 scripts/mutants.py keys)
mutant_key   = $(patsubst $(1)=%,%,$(filter $(1)=%,$(MUTANT_KEYS)))
MUTANT_REFERENCES := $(sort $(foreach entry,$(MUTANT_KEYS),$(MUTANT_DIR)/reference_$(lastword $(subst =, ,$(entry))).time))

# The copy's test joins this make's job slots. The recipes are marked to run
# under make -n for that, so a dry run only prints what it would run.
MUTANT_DRY_RUN = $(findstring n,$(firstword -$(MAKEFLAGS)))

$(MUTANT_DIR)/reference_%.time: FORCE
	@mkdir -p $(@D) && rm -f $@
	+@if [ -n "$(MUTANT_DRY_RUN)" ]; then \
	  echo "python3 scripts/mutants.py reference --key $* --out $@"; \
	elif python3 scripts/mutants.py reference --key $* --out $@ > $(@D)/reference_$*.log 2>&1; then \
	  echo "mutant reference $*: $$(tail -n 1 $(@D)/reference_$*.log)"; \
	else \
	  echo "mutant reference $* FAILED"; tail -n 5 $(@D)/reference_$*.log; exit 1; \
	fi

$(MUTANT_DIR)/%.verdict: $$(MUTANT_DIR)/reference_$$(call mutant_key,$$*).time FORCE
	@mkdir -p $(@D)
	+@if [ -n "$(MUTANT_DRY_RUN)" ]; then \
	  echo "python3 scripts/mutants.py run --ids $* --jobs 1"; \
	else \
	  rc=0; python3 scripts/mutants.py run --ids $* --jobs 1 > $@.tmp 2>&1 || rc=$$?; \
	  echo "EXIT $$rc" >> $@.tmp; mv $@.tmp $@; \
	  grep -h "^mutant " $@ || echo "mutant $* ended without a verdict"; \
	fi

# Every line of dv/mutants/equivalent.tsv is a proof of its own, named by its
# line number, and must prove its row again.
MUTANT_EQUIV_FILE    := dv/mutants/equivalent.tsv
MUTANT_EQUIV_LINES   := $(shell awk -F'\t' '!/^\#/ && NF >= 3 {print NR}' $(MUTANT_EQUIV_FILE))
MUTANT_EQUIV_TARGETS := $(MUTANT_EQUIV_LINES:%=mutant-equiv-%)

.PHONY: $(MUTANT_EQUIV_TARGETS)

mutant-equiv: $(MUTANT_EQUIV_TARGETS)

$(MUTANT_EQUIV_TARGETS): mutant-equiv-%:
	@mkdir -p $(MUTANT_DIR)
	@command=$$(awk -F'\t' 'NR == $* {print $$2}' $(MUTANT_EQUIV_FILE)); \
	row=$$(awk -F'\t' 'NR == $* {print $$1}' $(MUTANT_EQUIV_FILE)); \
	if bash -c "$$command" > $(MUTANT_DIR)/equiv_$*.log 2>&1; then \
	  echo "mutant $$row equivalence proved ($(MUTANT_EQUIV_FILE) line $*)"; \
	else \
	  echo "mutant $$row equivalence NOT PROVED ($(MUTANT_EQUIV_FILE) line $*)"; \
	  tail -5 $(MUTANT_DIR)/equiv_$*.log; exit 1; \
	fi
