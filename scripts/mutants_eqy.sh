#!/usr/bin/env bash
# ============================================================================
# mutants_eqy.sh
# Proves one mutant equivalent to the original with eqy
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/.."

id=$1
table=dv/mutants/mutants.tsv
root=${MUTANT_ROOT:-build/mutants}
work=$root/eqy_$id
jobs=${EQY_JOBS:-2}
limit=${EQY_TIMEOUT:-1800}

fail() {
  echo "FAIL eqy_$id: $1"
  exit 1
}

# One proof per file, for example one per parameter set of the mutated module
mapfile -t configs < <(ls formal/eqy/"$id".eqy formal/eqy/"$id"_*.eqy 2>/dev/null)
[[ ${#configs[@]} -gt 0 ]] || fail "no proof in formal/eqy"
row=$(grep -P "^$id\t" "$table") || fail "no row in $table"
IFS=$'\t' read -r _ _ _ file line _ old new _ <<<"$row"

# Original and mutated copies side by side
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r rtl "$work/gold/"
cp -r rtl "$work/gate/"
python3 scripts/mutants_apply.py "$work/gate/$file" "$line" "$old" "$new" ||
  fail "line no longer holds the old text"

# A copy that did not change would make the proof vacuous.
changed=$(diff "$work/gold/$file" "$work/gate/$file" | grep -c '^>')
[[ $changed -eq 1 ]] || fail "mutant changed $changed lines"

# Every proof must pass, and an undecided one is a failure.
for config in "${configs[@]}"; do
  name=$(basename "$config" .eqy)
  cp "$config" "$work/"
  (cd "$work" && timeout "$limit" eqy -f -j "$jobs" "$name.eqy") >"$work/$name.log" 2>&1
  status=$?
  if [[ $status -eq 124 ]]; then
    fail "$name undecided after $limit s"
  elif [[ $status -ne 0 || ! -f $work/$name/PASS ]]; then
    reason=$(grep -m1 -E 'Failed to prove|ERROR' "$work/$name.log" | sed 's/^EQY [0-9:]* \[[^]]*\] //')
    fail "$name: ${reason:-eqy exit $status} (log: $work/$name.log)"
  fi
done
echo "PASS eqy_$id"
