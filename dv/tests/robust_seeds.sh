#!/usr/bin/env bash
# ============================================================================
# robust_seeds.sh : impulse figures of the robustness runs over seeds
# ============================================================================
# Usage: robust_seeds.sh KNOWN_ISSUES TABLE ID:LOG...
# The runs are judged as make test judges them, so only a failure that the
# known-issues list names is accepted. Every run must also print its impulse
# figure, the difference of the final residuals with and without impulses.
set -uo pipefail

known_file=$1
table=$2
shift 2

limit_db=1.0
columns=(robust.default track_perturbed.default track_perturbed.min track_near.default
         track_near.min)
results=${table%.txt}.results.txt
runs=${table%.txt}.runs.txt
status=0

# verdicts
if ! bash "$(dirname "$0")/summary.sh" "$known_file" "$results" "$@" > "$runs"; then
  status=1
fi
grep -E "^FAIL |passed, " "$runs"

# Prints the impulse figure of one run, or nothing
figure() {
  local id=$1 kind=track_impulse
  [[ $id == robust.* ]] && kind=robust_impulse
  [[ $id == track_near.* ]] && kind=track_near_impulse
  awk -v id="$id" -v kind="$kind" '$1 == id && $2 == kind {
      for (i = 3; i <= NF; i++) if ($i ~ /^difference_db=-?[0-9]+\.[0-9]+$/) {
        sub(/^difference_db=/, "", $i); print $i; exit } }' "$results"
}

# seeds in the order given
seeds=()
for entry in "$@"; do
  id=${entry%%:*}
  seed=${id##*.}
  [[ " ${seeds[*]} " == *" $seed "* ]] || seeds+=("$seed")
done

# per-seed table
{
  printf '%-6s' seed
  printf '  %24s' "${columns[@]}"
  printf '\n'
  for seed in "${seeds[@]}"; do
    printf '%-6s' "$seed"
    for column in "${columns[@]}"; do
      value=$(figure "$column.verilator.$seed")
      if grep -q "^FAIL   $column.verilator.$seed " "$runs"; then
        value="${value:-missing} (failed)"
      fi
      printf '  %24s' "${value:-missing}"
    done
    printf '\n'
  done
} > "$table.tmp"

# worst, range and misses of each figure
missing=()
{
  echo
  echo "figure: final residual with 20 dB impulses against the clean run, in dB (limit $limit_db)"
  for column in "${columns[@]}"; do
    values=()
    for seed in "${seeds[@]}"; do
      value=$(figure "$column.verilator.$seed")
      if [[ -z "$value" ]]; then
        missing+=("$column.verilator.$seed")
        status=1
        continue
      fi
      values+=("$value")
    done
    printf '%s\n' "${values[@]}" | awk -v name="$column" -v limit="$limit_db" '
      NF { n++; if (n == 1 || $1 > worst) worst = $1; if (n == 1 || $1 < best) best = $1
           if ($1 > limit) over++ }
      END { if (n == 0) { printf "%-24s  no figures\n", name; exit }
            printf "%-24s  worst %6.2f  best %6.2f  over the limit on %d of %d seeds\n",
                   name, worst, best, over, n }'
  done
} >> "$table.tmp"
mv "$table.tmp" "$table"

cat "$table"
for id in "${missing[@]}"; do
  echo "FAIL   $id printed no impulse figure"
done
echo "table: $table, verdicts: $runs"
[[ $status -eq 0 ]] || echo "robust seeds: FAIL, a run failed or printed no figure"
exit $status
