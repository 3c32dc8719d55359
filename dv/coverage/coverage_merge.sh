#!/usr/bin/env bash
# ============================================================================
# coverage_merge.sh : merge the counted runs with verilator_coverage
# ============================================================================
# Usage: coverage_merge.sh REPORT_DIR DATA_DIR RUNS
# RUNS is the test summary of the Verilator rows. A run marked PASS or KNOWN
# is merged and must have left its coverage file. A run marked FAIL is left
# out, but must still have ended with its own verdict.
set -uo pipefail

report=$1
data=$2
runs=$3
status=0

# counted runs
: > "$report/merged_inputs.txt"
while read -r verdict id rest; do
  case $verdict in
    PASS | KNOWN)
      if [[ -s "$data/$id.dat" ]]; then
        echo "$data/$id.dat" >> "$report/merged_inputs.txt"
      else
        echo "coverage: FAIL run $id left no coverage file"
        status=1
      fi
      ;;
    FAIL)
      log=${rest#(}
      log=${log%)}
      echo "coverage: not merged, unexpected failure: $id"
      if ! grep -qE "^TEST (PASSED|FAILED)" "$log" 2>/dev/null; then
        echo "coverage: FAIL run $id ended without a verdict"
        status=1
      fi
      ;;
  esac
done < "$runs"

if [[ ! -s "$report/merged_inputs.txt" ]]; then
  echo "coverage: FAIL no run to merge"
  exit 1
fi
echo "coverage: merging $(wc -l < "$report/merged_inputs.txt") runs"

# merge, one lcov file per point type, and annotated sources
rm -rf "$report/annotated" "$report"/*.info
{
  xargs verilator_coverage --write "$report/merged.dat" < "$report/merged_inputs.txt" \
    && verilator_coverage --filter-type line --write-info "$report/lines.info" "$report/merged.dat" \
    && verilator_coverage --filter-type branch --write-info "$report/branches.info" \
      "$report/merged.dat" \
    && verilator_coverage --filter-type user --write-info "$report/cover.info" "$report/merged.dat" \
    && verilator_coverage --annotate "$report/annotated" --annotate-min 1 "$report/merged.dat"
} > "$report/merge.log" 2>&1 || {
  echo "coverage: FAIL verilator_coverage"
  cat "$report/merge.log"
  exit 1
}
exit $status
