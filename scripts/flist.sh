#!/usr/bin/env bash
# ============================================================================
# flist.sh
# Expand a Verilog file list into absolute paths
# ============================================================================
#
# Usage: flist.sh FILE.f
# Paths in the list are relative to the repository root, as for -f. Nested
# -f and -F lists are expanded, comments and options other than files are
# dropped, and every file is printed once.

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)

declare -A seen=()

expand() {
  local list=$1
  local list_dir
  list_dir=$(dirname "$list")
  local line word
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -r -a words <<<"$line"
    local index=0
    while [[ $index -lt ${#words[@]} ]]; do
      word=${words[$index]}
      case $word in
        -f)
          index=$((index + 1))
          expand "$root/${words[$index]}"
          ;;
        -F)
          index=$((index + 1))
          expand "$list_dir/${words[$index]}"
          ;;
        -* | +*) ;;
        *)
          local path
          if [[ $word == /* ]]; then
            path=$word
          else
            path=$root/$word
          fi
          if [[ ! -f $path ]]; then
            echo "flist.sh: $path listed in $list does not exist" >&2
            exit 1
          fi
          if [[ -z ${seen[$path]+set} ]]; then
            seen[$path]=1
            echo "$path"
          fi
          ;;
      esac
      index=$((index + 1))
    done
  done <"$list"
}

expand "$(realpath "$1")"
