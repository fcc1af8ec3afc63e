#!/usr/bin/env bash
# ============================================================================
# run_test.sh
# Build and run one Verilator test
# ============================================================================
#
# Usage: run_test.sh NAME TOP SEED TIMEOUT_S BUILD_DIR -- VERILATOR_ARGS -- PLUSARGS
# Writes BUILD_DIR/result with one PASS or FAIL line and always exits 0, so
# a broken test never stops the rest of the run.

set -uo pipefail

name=$1
top=$2
seed=$3
timeout_s=$4
dir=$5
shift 5

verilator_args=()
plusargs=()
if [[ ${1:-} == -- ]]; then
  shift
fi
while [[ $# -gt 0 && $1 != -- ]]; do
  verilator_args+=("$1")
  shift
done
if [[ ${1:-} == -- ]]; then
  shift
fi
plusargs=("$@")

mkdir -p "$dir"
rm -f "$dir/result"

# ============================================================================
# Build
# ============================================================================

# Tests with the same top and options share one simulator under
# .builds/. It is rebuilt when the options differ or any file named in
# Verilator's dependency list is newer than the binary. A lock makes the
# other tests of the group wait for the build in progress.
key=$({ echo "$top"; printf '%s\n' "${verilator_args[@]}"; } | sha1sum | cut -c1-16)
shared=$(dirname "$dir")/.builds/$key
mkdir -p "$shared"

build_is_current() {
  local sim=$shared/obj/sim
  local deps
  [[ -x $sim && -f $shared/build.ok ]] || return 1
  deps=$(ls "$shared"/obj/*__ver.d 2>/dev/null | head -n 1)
  [[ -n $deps ]] || return 1
  while read -r dep; do
    [[ -z $dep || $dep == *: ]] && continue
    [[ -e $dep && ! $dep -nt $sim ]] || return 1
  done < <(sed -e 's/^.*: //' -e 's/\\$//' "$deps" | tr ' ' '\n')
  return 0
}

exec 9>"$shared/lock"
flock 9
if ! build_is_current; then
  rm -rf "$shared/obj" "$shared/build.ok"
  if verilator "${verilator_args[@]}" --top-module "$top" --Mdir "$shared/obj" -o sim \
    >"$shared/build.log" 2>&1; then
    # Objects and generated C++ are dropped once the binary exists, to keep
    # a full run within a few gigabytes of disk
    find "$shared/obj" -type f ! -name sim ! -name '*__ver.d' -delete
    touch "$shared/build.ok"
  fi
fi
flock -u 9
exec 9>&-

cp -p "$shared/build.log" "$dir/build.log"
if [[ ! -f $shared/build.ok ]]; then
  reason=$(grep -m1 -E '^%Error' "$dir/build.log" || true)
  echo "FAIL $name: build failed: ${reason:-see $dir/build.log}" | tee "$dir/result"
  exit 0
fi
sim=$shared/obj/sim

# ============================================================================
# Run
# ============================================================================

timeout "$timeout_s" "$sim" +seed="$seed" +testname="$name" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" "${plusargs[@]}" \
  >"$dir/run.log" 2>&1
status=$?

lines=$(grep -E "^(PASS|FAIL) " "$dir/run.log" || true)
count=$(grep -c . <<<"$lines" || true)

if [[ $status -eq 124 ]]; then
  result="FAIL $name: killed after ${timeout_s} s"
elif [[ $count -eq 0 ]]; then
  reason=$(grep -m1 -E '%Error|Assertion failed' "$dir/run.log" || true)
  result="FAIL $name: no PASS/FAIL line, exit $status${reason:+, $reason}"
elif [[ $count -gt 1 ]]; then
  result="FAIL $name: $count PASS/FAIL lines"
elif [[ $lines == "PASS $name" && $status -eq 0 ]]; then
  result="PASS $name"
elif [[ $lines == "PASS $name" ]]; then
  result="FAIL $name: exit $status after PASS"
elif [[ $lines == "FAIL $name"* ]]; then
  result=$lines
else
  result="FAIL $name: unexpected result line '$lines'"
fi

echo "$result" | tee "$dir/result"
