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

# The copy's unit test joins this make's job slots.
$(MUTANT_DIR)/%.verdict: FORCE
	@mkdir -p $(@D)
	+@rc=0; python3 scripts/mutants.py run --ids $* --jobs 1 > $@.tmp 2>&1 || rc=$$?; \
	echo "EXIT $$rc" >> $@.tmp; mv $@.tmp $@; \
	grep -h "^mutant " $@ || echo "mutant $* ended without a verdict"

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
