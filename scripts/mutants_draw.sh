#!/usr/bin/env bash
# ============================================================================
# mutants_draw.sh
# Draws mutant lines and writes or extends the table
# ============================================================================
#
# Usage: mutants_draw.sh [COUNT]            first draw, writes the table
#        mutants_draw.sh --add REV COUNT [CONTROL]
#                                           adds rows on lines changed since REV,
#                                           CONTROL of them control lines
set -euo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
seed=${MUTANT_SEED:-gilleleje}
since=
if [[ ${1:-} == --add ]]; then
  since=$2
  count=$3
  control=${4:-$((count / 2))}
  if [[ ! -s $table ]]; then
    echo "mutants_draw: $table does not exist; draw it first" >&2
    exit 1
  fi
else
  count=${1:-30}
  control=$((count / 2))
  if [[ -s $table ]]; then
    echo "mutants_draw: $table exists; rows are only added, never redrawn" >&2
    exit 1
  fi
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

files=$(find rtl -name '*.sv' ! -path 'rtl/pkg/*' ! -path 'rtl/macros/*' \
  ! -name '*_table.sv' ! -name '*_pkg.sv' | sort)

# candidate lines: RTL statements that hold an operator from the fixed list
python3 scripts/mutants_lines.py $files > "$work/candidates"

# on an added draw, only lines added or changed since REV
if [[ -n $since ]]; then
  for file in $files; do
    git diff -U0 "$since" -- "$file" | awk -v file="$file" '
      /^@@/ {
        split($3, added, ",")
        start = substr(added[1], 2)
        length_added = (2 in added) ? added[2] : 1
        for (line = start; line < start + length_added; line++) print file "\t" line
      }'
  done > "$work/changed"
  grep -xF -f "$work/changed" "$work/candidates" > "$work/kept" || true
  mv "$work/kept" "$work/candidates"
fi

# control lines: control-path files and state, valid, count and handshake statements
grep -E '^rtl/(ctrl|head)/' "$work/candidates" > "$work/control" || true
while IFS=$'\t' read -r file line; do
  sed -n "${line}p" "$file" | grep -qE 'valid|ready|start|stop|active|state|gen|count|last|first|armed|pending|busy|full|empty|mode|unit' \
    && printf '%s\t%s\n' "$file" "$line"
done < <(grep -vE '^rtl/(ctrl|head)/' "$work/candidates") >> "$work/control"
grep -vxF -f "$work/control" "$work/candidates" > "$work/data" || true

{
  shuf -n "$control" --random-source=<(yes "$seed") "$work/control" | sed 's/$/\tcontrol/'
  shuf -n "$((count - control))" --random-source=<(yes "$seed") "$work/data" | sed 's/$/\tdata/'
} > "$work/drawn"

if [[ -n $since ]]; then
  last=$(grep -oE '^m[0-9]+' "$table" | tr -d m | sort -n | tail -n 1)
  python3 scripts/mutants_pick.py "$work/drawn" "$((10#$last + 1))" >> "$table"
  echo "mutants_draw: added $(wc -l < "$work/drawn") rows to $table"
else
  python3 scripts/mutants_pick.py "$work/drawn" > "$table"
  echo "mutants_draw: wrote $(($(wc -l < "$table") - 2)) rows to $table"
fi
