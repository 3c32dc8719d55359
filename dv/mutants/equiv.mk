# ============================================================================
# equiv.mk : rerun the equivalence proofs of surviving mutants
# ============================================================================
# Runs from the repository root, alone (make -f dv/mutants/equiv.mk) or
# included by the Makefile. Every command in dv/mutants/equivalent.tsv must
# prove its row again, or the target fails.

.PHONY: mutant-equiv

mutant-equiv:
	@python3 scripts/mutant_equiv.py --recheck
