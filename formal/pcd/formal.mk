# ============================================================================
# formal.mk : proofs of the precoder at 2 lines and 4 tones
# ============================================================================
# Runs from the repository root (make -f formal/pcd/formal.mk formal-pcd).
# Every task is a target of its own, and a task whose result is not a pass,
# an undecided proof included, fails its target.

FORMAL_PCD_BUILD_DIR ?= build/formal_pcd
FORMAL_PCD_DIR       := formal/pcd
FORMAL_PCD_SBY       := coef_store.sby
FORMAL_PCD_TASKS     := $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' $(FORMAL_PCD_DIR)/$(FORMAL_PCD_SBY) | cut -d' ' -f1)
FORMAL_PCD_RUNS      := $(FORMAL_PCD_TASKS:%=formal-pcd-%)

.PHONY: formal-pcd $(FORMAL_PCD_RUNS)

formal-pcd:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j 2 $(FORMAL_PCD_RUNS)

$(FORMAL_PCD_RUNS): formal-pcd-%:
	@mkdir -p $(FORMAL_PCD_BUILD_DIR)
	@rc=0; \
	(cd $(FORMAL_PCD_DIR) && sby -f --prefix $(abspath $(FORMAL_PCD_BUILD_DIR))/coef_store \
	  $(FORMAL_PCD_SBY) $* > $(abspath $(FORMAL_PCD_BUILD_DIR))/$*.out 2>&1) || rc=1; \
	grep -q "DONE (PASS, rc=0)" $(FORMAL_PCD_BUILD_DIR)/$*.out || rc=1; \
	echo "formal: pcd coef_store $*: $$(grep -h "DONE" $(FORMAL_PCD_BUILD_DIR)/$*.out | sed 's/^SBY *[0-9:]* \[[^]]*\] //')"; \
	grep -h "summary: *failed\|summary: *counterexample\|summary: *unreached" $(FORMAL_PCD_BUILD_DIR)/$*.out || true; \
	exit $$rc
