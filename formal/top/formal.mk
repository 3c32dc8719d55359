# ============================================================================
# formal.mk : block-level proofs at 2 lines and 4 tones
# ============================================================================
# Runs from the repository root, alone (make -f formal/top/formal.mk -j N
# formal-top formal-units) or included by the Makefile. Every task is a
# target of its own. A task that fails, errors or ends undecided fails its
# target.

FORMAL_BUILD_DIR ?= build/formal
FORMAL_TOP_DIR   := formal/top
FORMAL_TOP_SBY   := cwk_vce_formal.sby
FORMAL_TOP_TASKS ?= $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' $(FORMAL_TOP_DIR)/$(FORMAL_TOP_SBY) | cut -d' ' -f1)
FORMAL_UNIT_SBY  := $(wildcard formal/coef_store/*.sby)
FORMAL_UNITS     := $(foreach sby,$(FORMAL_UNIT_SBY),$(notdir $(patsubst %/,%,$(dir $(sby)))))

FORMAL_TOP_RUNS  := $(FORMAL_TOP_TASKS:%=formal-top-%)
FORMAL_UNIT_RUNS := $(FORMAL_UNITS:%=formal-unit-%)

FORMAL_TARGETS := $(FORMAL_TOP_RUNS) $(FORMAL_UNIT_RUNS)

.PHONY: formal-top formal-units $(FORMAL_TOP_RUNS) $(FORMAL_UNIT_RUNS)

# The tasks run side by side in the job slots of the make that includes this
# file, or of make -j when it runs alone.
formal-top: $(FORMAL_TOP_RUNS)

formal-units: $(FORMAL_UNIT_RUNS)

$(FORMAL_TOP_RUNS): formal-top-%:
	@mkdir -p $(FORMAL_BUILD_DIR)/top_$*
	@rc=0; \
	(cd $(FORMAL_TOP_DIR) && sby -f --prefix $(abspath $(FORMAL_BUILD_DIR))/top_$*/top \
	  $(FORMAL_TOP_SBY) $* > $(abspath $(FORMAL_BUILD_DIR))/top_$*.out 2>&1) || rc=1; \
	echo "formal: top $*: $$(grep -h "DONE" $(FORMAL_BUILD_DIR)/top_$*.out | sed 's/^SBY *[0-9:]* //')"; \
	grep -h "summary: *failed\|summary: *counterexample" $(FORMAL_BUILD_DIR)/top_$*.out || true; \
	exit $$rc

# unit proofs that bring their own .sby
$(FORMAL_UNIT_RUNS): formal-unit-%:
	@mkdir -p $(FORMAL_BUILD_DIR)/top_$*
	@rc=0; \
	(cd formal/$* && sby -f --prefix $(abspath $(FORMAL_BUILD_DIR))/$* \
	  $(notdir $(wildcard formal/$*/*.sby)) > $(abspath $(FORMAL_BUILD_DIR))/$*.out 2>&1) || rc=1; \
	echo "formal: unit $*: $$(grep -h "DONE" $(FORMAL_BUILD_DIR)/$*.out | sed 's/^SBY *[0-9:]* //' | tr '\n' ' ')"; \
	exit $$rc
