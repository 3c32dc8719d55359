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

# ----------------------------------------------------------------------------
# Equivalence proofs of surviving rows
# ----------------------------------------------------------------------------
# Every line of dv/mutants/equivalent.tsv names a proof target of its own,
# mutant-equiv-ROW-TASK, which runs task TASK of dv/mutants/equiv/rowROW.sby
# on the row applied to a copy of its file. The target fails unless the
# task passes, so a counterexample, an error or a time-out all fail it.
MUTANT_EQUIV_FILE     := dv/mutants/equivalent.tsv
MUTANT_EQUIV_DIR      := $(MUTANT_DIR)/equiv
MUTANT_EQUIV_SOURCES  := dv/mutants/equiv
MUTANT_EQUIV_PROOFS   := $(shell awk -F'\t' '!/^\#/ && NF >= 3 {print $$2}' $(MUTANT_EQUIV_FILE))
MUTANT_EQUIV_CONTROLS := $(addprefix mutant-equiv-control-,16 24 58)
MUTANT_EQUIV_TARGETS  := $(MUTANT_EQUIV_PROOFS) $(MUTANT_EQUIV_CONTROLS)

.PHONY: $(MUTANT_EQUIV_TARGETS)

mutant-equiv: $(MUTANT_EQUIV_TARGETS)

# The row's file is written beside the task's own name and then moved into
# place, so tasks of one row that run at once never read a part-written copy.
mutant_equiv_copy = tmp=$(MUTANT_EQUIV_DIR)/src/$(1).$(2); rm -rf $$tmp; \
	python3 scripts/mutant_apply.py $(1) $$tmp && file=$$(cd $$tmp && find . -type f) \
	&& mkdir -p $(MUTANT_EQUIV_DIR)/src/$(1)/$$(dirname $$file) \
	&& mv $$tmp/$$file $(MUTANT_EQUIV_DIR)/src/$(1)/$$file && rm -rf $$tmp

# The sby files name their sources relative to their own folder.
$(MUTANT_EQUIV_PROOFS): mutant-equiv-%:
	@row=$(word 1,$(subst -, ,$*)); task=$(patsubst $(word 1,$(subst -, ,$*))-%,%,$*); \
	work=$(abspath $(MUTANT_EQUIV_DIR))/row$${row}_$$task; \
	mkdir -p $(MUTANT_EQUIV_DIR); \
	$(call mutant_equiv_copy,$$row,$$task) || exit 1; \
	if (cd $(MUTANT_EQUIV_SOURCES) && sby -f -d $$work row$$row.sby $$task) \
	     > $(MUTANT_EQUIV_DIR)/row$${row}_$$task.log 2>&1 \
	   && grep -q "^PASS" $$work/status; then \
	  echo "mutant $$row equivalence proved ($$task)"; \
	else \
	  echo "mutant $$row equivalence NOT PROVED ($$task)"; \
	  tail -5 $(MUTANT_EQUIV_DIR)/row$${row}_$$task.log; exit 1; \
	fi

# The same flow must find the difference of a row that its test kills, and
# passes only on a counterexample.
$(MUTANT_EQUIV_CONTROLS): mutant-equiv-control-%:
	@work=$(abspath $(MUTANT_EQUIV_DIR))/control_$*; \
	mkdir -p $(MUTANT_EQUIV_DIR); \
	$(call mutant_equiv_copy,$*,control) || exit 1; \
	if (cd $(MUTANT_EQUIV_SOURCES) && sby -f -d $$work control.sby row$*) \
	     > $(MUTANT_EQUIV_DIR)/control_$*.log 2>&1 \
	   && grep -q "^FAIL" $$work/status; then \
	  echo "mutant $* difference found by the equivalence flow"; \
	else \
	  echo "mutant $* difference MISSED by the equivalence flow"; \
	  tail -5 $(MUTANT_EQUIV_DIR)/control_$*.log; exit 1; \
	fi
