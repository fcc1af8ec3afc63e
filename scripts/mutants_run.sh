#!/usr/bin/env bash
# ============================================================================
# mutants_run.sh
# Each mutant on a copy against its test
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
known=dv/mutants/known.tsv
root=${MUTANT_ROOT:-build/mutants}
jobs=${JOBS:-$(nproc)}
only=${MUTANTS:-}

mkdir -p "$root"
rm -f "$root"/*.result

# One mutant: copy, patch its line, run its test
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$root/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"
  if ! python3 scripts/mutants_apply.py "$copy/$file" "$line" "$old" "$new"; then
    printf '%s\tgone\t%s\n' "$id" "line no longer holds the old text" > "$root/$id.result"
    return
  fi
  make --no-print-directory -C "$copy" "test-result-$test" TEST_ROOT=build/test COVERAGE=0 > /dev/null 2>&1
  local result
  result=$(head -n1 "$copy/build/test/$test/result" 2>/dev/null || echo "FAIL $test: no result")
  local verdict
  case $result in
    "PASS $test") verdict=survived ;;
    *"build failed"*) verdict=unbuilt ;;
    "FAIL $test: no result") verdict=unbuilt ;;
    *"killed after"*) verdict=timeout ;;
    "FAIL $test"*) verdict=killed ;;
    *) verdict=survived ;;
  esac

  # A survivor with an eqy proof in formal/eqy is handled once the proof passes
  if [[ $verdict == survived ]] && compgen -G "formal/eqy/${id}[._]*eqy" > /dev/null; then
    local proof
    proof=$(MUTANT_ROOT=$root scripts/mutants_eqy.sh "$id")
    [[ $proof == "PASS eqy_$id" ]] && verdict=proved
    result="$result; $proof"
  fi
  printf '%s\t%s\t%s\n' "$id" "$verdict" "$result" > "$root/$id.result"
  rm -rf "$copy"
}
export -f run_one
export root

grep -v '^#' "$table" | tail -n +2 | while IFS=$'\t' read -r id unit kind file line operator old new test; do
  [[ -n $only && " $only " != *" $id "* ]] && continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _

killed=0
proved=0
survived=0
waived=0
listed=0
lines=()
for result in "$root"/*.result; do
  IFS=$'\t' read -r id verdict detail < "$result"
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    proved) proved=$((proved + 1)) ;;
    *)
      if [[ -f $waivers ]] && grep -q "^$id[[:space:]]" "$waivers"; then
        waived=$((waived + 1))
        verdict="$verdict (waived: $(grep "^$id[[:space:]]" "$waivers" | cut -f2-))"
      elif [[ -f $known ]] && grep -q "^$id[[:space:]]" "$known"; then
        listed=$((listed + 1))
        verdict="$verdict (known issue: $(grep "^$id[[:space:]]" "$known" | cut -f2-))"
      else
        survived=$((survived + 1))
      fi
      ;;
  esac
  lines+=("$id $verdict: $detail")
done

printf '%s\n' "${lines[@]}" | tee "$root/summary.txt"
echo "mutants: $killed killed, $proved proved equivalent, $survived not killed, $waived waived, $listed known issues" | tee -a "$root/summary.txt"
[[ $survived -eq 0 && $waived -le 2 ]]
