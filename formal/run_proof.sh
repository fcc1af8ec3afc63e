#!/usr/bin/env bash
# ============================================================================
# run_proof.sh
# Run one SymbiYosys proof and report each task
# ============================================================================
#
# Usage: run_proof.sh NAME BUILD_DIR RESULT_FILE [TASK...]
# Runs formal/NAME/NAME.sby with the given tasks, or every task, into
# BUILD_DIR/NAME_<task> and
# writes one PASS or FAIL line per task to RESULT_FILE. Always exits 0, so
# one failing proof never stops the others.

set -uo pipefail

name=$1
build_dir=$2
result_file=$3
shift 3

root=$(cd "$(dirname "$0")/.." && pwd)
proof_dir=$root/formal/$name
log=$build_dir/$name.log

mkdir -p "$build_dir"
rm -f "$result_file"

if [[ $# -gt 0 ]]; then
  tasks="$*"
else
  tasks=$(sby --dumptasks "$proof_dir/$name.sby" 2>/dev/null)
fi
if [[ -z $tasks ]]; then
  echo "FAIL formal_$name: no tasks in $name.sby" | tee "$result_file"
  exit 0
fi

# sby takes [files] relative to the current directory, so it runs from the
# proof's own folder. Yosys needs a short TMPDIR.
start=$(date +%s)
(cd "$proof_dir" && TMPDIR=/tmp sby -f --prefix "$build_dir/$name" "$name.sby" $tasks) >"$log" 2>&1
seconds=$(($(date +%s) - start))

# An undecided proof (UNKNOWN) or a tool error counts as a failure.
for task in $tasks; do
  status_file=$build_dir/${name}_$task/status
  status=$(awk 'NR == 1 { print $1 }' "$status_file" 2>/dev/null)
  if [[ $status == PASS ]]; then
    echo "PASS formal_${name}_$task"
  else
    echo "FAIL formal_${name}_$task: ${status:-no status} (log: ${build_dir}/${name}_$task/logfile.txt)"
  fi
done | tee "$result_file"

echo "      formal_$name took $seconds s" >&2
