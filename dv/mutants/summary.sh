#!/usr/bin/env bash
# ============================================================================
# summary.sh : passed and failed counts of the mutant rows
# ============================================================================
# Usage: summary.sh VERDICT...
# A row passes when its run ended with exit status 0 and printed its
# verdict, which mutants.py gives only to a killed, proved or waived row.
set -uo pipefail

passed=0
failed=0
for verdict in "$@"; do
  if [[ -f "$verdict" ]] && grep -q "^EXIT 0$" "$verdict" && grep -q "^mutant " "$verdict"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "FAIL   $verdict"
  fi
done

echo "mutants: $passed passed, $failed failed"
[[ $passed -gt 0 && $failed -eq 0 ]]
