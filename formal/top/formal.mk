# ============================================================================
# formal.mk : block-level proofs at 2 lines and 4 tones
# ============================================================================
# Runs from the repository root, alone (make -f formal/top/formal.mk) or
# included by the Makefile. A task that fails, errors or ends undecided
# fails its target.

FORMAL_BUILD_DIR ?= build/formal
FORMAL_TOP_DIR   := formal/top
FORMAL_TOP_SBY   := cwk_vce_formal.sby
FORMAL_TOP_TASKS ?= $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' $(FORMAL_TOP_DIR)/$(FORMAL_TOP_SBY) | cut -d' ' -f1)
FORMAL_UNIT_SBY  := $(wildcard formal/coef_store/*.sby)

.PHONY: formal formal-top formal-units

formal: formal-top formal-units

formal-top:
	@mkdir -p $(FORMAL_BUILD_DIR)
	@rc=0; for task in $(FORMAL_TOP_TASKS); do \
	  echo "formal: top $$task"; \
	  (cd $(FORMAL_TOP_DIR) && sby -f --prefix $(abspath $(FORMAL_BUILD_DIR))/top \
	    $(FORMAL_TOP_SBY) $$task > $(abspath $(FORMAL_BUILD_DIR))/top_$$task.out 2>&1) || rc=1; \
	  grep -h "DONE\|summary: *failed\|summary: *counterexample" \
	    $(FORMAL_BUILD_DIR)/top_$$task.out | sed 's/^SBY *[0-9:]* //'; \
	done; exit $$rc

# unit proofs that bring their own .sby
formal-units:
	@mkdir -p $(FORMAL_BUILD_DIR)
	@rc=0; for sby in $(FORMAL_UNIT_SBY); do \
	  unit=$$(basename $$(dirname $$sby)); \
	  echo "formal: unit $$unit"; \
	  (cd $$(dirname $$sby) && sby -f --prefix $(abspath $(FORMAL_BUILD_DIR))/$$unit \
	    $$(basename $$sby) > $(abspath $(FORMAL_BUILD_DIR))/$$unit.out 2>&1) || rc=1; \
	  grep -h "DONE" $(FORMAL_BUILD_DIR)/$$unit.out | sed 's/^SBY *[0-9:]* //'; \
	done; exit $$rc
