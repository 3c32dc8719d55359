# ============================================================================
# formal.mk : proofs of the precoder at small sizes
# ============================================================================
# Runs from the repository root (make -f formal/pcd/formal.mk formal-pcd).
# Every task of every .sby file here is a target of its own, and a task whose
# result is not a pass, an undecided proof included, fails its target.

FORMAL_PCD_BUILD_DIR ?= build/formal_pcd
FORMAL_PCD_DIR       := formal/pcd
FORMAL_PCD_SBYS      := $(basename $(notdir $(wildcard $(FORMAL_PCD_DIR)/*.sby)))
formal_pcd_tasks      = $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' $(FORMAL_PCD_DIR)/$(1).sby | cut -d' ' -f1)
FORMAL_PCD_RUNS      := $(foreach sby,$(FORMAL_PCD_SBYS),$(foreach task,$(call formal_pcd_tasks,$(sby)),formal-pcd-$(sby).$(task)))

.PHONY: formal-pcd $(FORMAL_PCD_RUNS)

formal-pcd:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j 2 $(FORMAL_PCD_RUNS)

# formal-pcd-<sby file>.<task>
$(FORMAL_PCD_RUNS): formal-pcd-%:
	@sby_name=$(firstword $(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	dir=$(abspath $(FORMAL_PCD_BUILD_DIR))/$*; out=$$dir.out; \
	mkdir -p $$dir; rc=0; \
	(cd $(FORMAL_PCD_DIR) && sby -f --prefix $$dir/$$sby_name $$sby_name.sby $$task > $$out 2>&1) || rc=1; \
	grep -q "DONE (PASS, rc=0)" $$out || rc=1; \
	echo "formal: pcd $$sby_name $$task: $$(grep -h "DONE" $$out | sed 's/^SBY *[0-9:]* \[[^]]*\] //')"; \
	grep -h "summary: *failed\|summary: *counterexample\|summary: *unreached" $$out || true; \
	exit $$rc
