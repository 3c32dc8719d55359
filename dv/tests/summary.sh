#!/usr/bin/env bash
# ============================================================================
# summary.sh : pass, known and failed counts of a test run
# ============================================================================
# Usage: summary.sh KNOWN_ISSUES RESULTS ID:LOG...
# A unit log passes on exit status 0, a test log when it also holds its
# pass line and no error. A failing test is known when a line of the
# known-issues file matches its id and every error line of its log matches
# that line's signature, after the test ran to its own verdict. Known
# failures are counted as failed but leave the exit status at 0.
set -uo pipefail

known_file=$1
results=$2
shift 2

error_pattern='%Error|^ERROR|Assertion failed|TEST FAILED'
passed=0
failed=0
unexpected=0

# Field without its surrounding blanks, taken literally
trim() {
  local text=$1
  text=${text#"${text%%[![:space:]]*}"}
  text=${text%"${text##*[![:space:]]}"}
  printf '%s' "$text"
}

# Prints the reason when a known issue covers this failure
known_reason() {
  local id=$1 log=$2 line pattern signature reason errors
  while IFS= read -r line; do
    [[ -z "${line// /}" || "$line" == \#* || "$line" != *" :: "*" :: "* ]] && continue
    pattern=$(trim "${line%% :: *}")
    line=${line#* :: }
    signature=$(trim "${line%% :: *}")
    reason=$(trim "${line#* :: }")
    # shellcheck disable=SC2053
    [[ "$id" == $pattern ]] || continue
    if [[ "$signature" == "*" ]]; then
      echo "$reason"
      return 0
    fi
    [[ -f "$log" ]] || continue
    grep -qE "^TEST (PASSED|FAILED)" "$log" || continue
    errors=$(grep -E "$error_pattern" "$log" | grep -v "TEST FAILED" | grep -Ev -- "$signature")
    if [[ -z "$errors" ]] && grep -qE -- "$signature" "$log"; then
      echo "$reason"
      return 0
    fi
  done < "$known_file"
  return 1
}

: > "$results"
for entry in "$@"; do
  id=${entry%%:*}
  log=${entry#*:}
  ok=0
  if [[ -f "$log" ]] && grep -q "^EXIT 0$" "$log"; then
    if [[ "$id" == unit.* ]]; then
      ok=1
    elif grep -q "^TEST PASSED" "$log" && ! grep -qE "$error_pattern" "$log"; then
      ok=1
    fi
  fi
  if [[ $ok -eq 1 ]]; then
    passed=$((passed + 1))
    echo "PASS   $id"
  elif reason=$(known_reason "$id" "$log"); then
    failed=$((failed + 1))
    echo "KNOWN  $id ($reason)"
  else
    failed=$((failed + 1))
    unexpected=$((unexpected + 1))
    echo "FAIL   $id ($log)"
  fi
  if [[ -f "$log" ]]; then
    grep -h "^RESULT" "$log" | sed "s/^RESULT /$id /" >> "$results"
  fi
done

echo "results: $results"
echo "$passed passed, $failed failed"
[[ $unexpected -eq 0 ]]
