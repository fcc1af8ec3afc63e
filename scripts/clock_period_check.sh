#!/usr/bin/env bash
# ============================================================================
# clock_period_check.sh
# Fails when ABC got no clock period
# ============================================================================

set -eu

file=$1
if [[ ! -f $file ]]; then
  echo "clock_period_check: no $file" >&2
  exit 1
fi
period=$(tr -d '[:space:]' < "$file")
if [[ ! $period =~ ^[0-9]+(\.[0-9]+)?$ ]]; then
  echo "clock_period_check: $file holds '$period', not a clock period in ps" >&2
  exit 1
fi
