#!/usr/bin/env bash
# ============================================================================
# mutants_draw.sh
# Draws the mutant lines once and writes the table
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/mutants.tsv
count=${1:-30}
seed=${MUTANT_SEED:-gilleleje}

if [[ -s $table ]]; then
  echo "mutants_draw: $table exists; rows are only added, never redrawn" >&2
  exit 1
fi

# candidate lines: RTL statements that hold an operator from the fixed list
candidates=$(mktemp)
python3 scripts/mutants_lines.py $(find rtl -name '*.sv' ! -path 'rtl/pkg/*' ! -path 'rtl/macros/*' \
  ! -name '*_table.sv' ! -name '*_pkg.sv' | sort) > "$candidates"

# control lines: control-path files and state, valid, count and handshake statements
grep -E '^rtl/(ctrl|head)/' "$candidates" > "$candidates.control" || true
while IFS=$'\t' read -r file line; do
  sed -n "${line}p" "$file" | grep -qE 'valid|ready|start|stop|active|state|gen|count|last|first|armed|pending|busy|full|empty|mode|unit' \
    && printf '%s\t%s\n' "$file" "$line"
done < <(grep -vE '^rtl/(ctrl|head)/' "$candidates") >> "$candidates.control"
grep -vxF -f "$candidates.control" "$candidates" > "$candidates.data"

half=$((count / 2))
{
  shuf -n "$half" --random-source=<(yes "$seed") "$candidates.control" | sed 's/$/\tcontrol/'
  shuf -n "$((count - half))" --random-source=<(yes "$seed") "$candidates.data" | sed 's/$/\tdata/'
} > "$candidates.drawn"

python3 scripts/mutants_pick.py "$candidates.drawn" > "$table"
rm -f "$candidates" "$candidates".*
echo "mutants_draw: wrote $(($(wc -l < "$table") - 2)) rows to $table"
