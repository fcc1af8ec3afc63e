#!/usr/bin/env bash
# ============================================================================
# test_summary.sh
# Collect test results against the known failures
# ============================================================================
#
# Usage: test_summary.sh RESULT_ROOT KNOWN_FAILURES SUMMARY TEST...
# Exits 1 when a test that is not listed as a known failure did not pass.

set -euo pipefail

root=$1
known_file=$2
summary=$3
shift 3

declare -A known=()
if [[ -f $known_file ]]; then
  while read -r test reason; do
    [[ -z $test || $test == \#* ]] && continue
    known[$test]=${reason:-no reason given}
  done <"$known_file"
fi

passed=0
failed=0
known_count=0
lines=()

for test in "$@"; do
  line=$(head -n1 "$root/$test/result" 2>/dev/null || true)
  if [[ -z $line ]]; then
    line="FAIL $test: no result"
  fi

  if [[ $line == "PASS $test" ]]; then
    passed=$((passed + 1))
    if [[ -n ${known[$test]+set} ]]; then
      line="$line (listed as a known failure, remove it from $known_file)"
    fi
  elif [[ -n ${known[$test]+set} ]]; then
    known_count=$((known_count + 1))
    line="$line [known issue: ${known[$test]}]"
  else
    failed=$((failed + 1))
  fi
  lines+=("$line")
done

{
  printf '%s\n' "${lines[@]}"
  if [[ $known_count -gt 0 ]]; then
    echo "$known_count known issue(s) not counted as failed"
  fi
  echo "$passed passed, $failed failed"
} | tee "$summary"

[[ $failed -eq 0 ]]
