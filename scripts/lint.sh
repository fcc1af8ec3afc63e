#!/usr/bin/env bash
# ============================================================================
# lint.sh
# Verilator and slang lint of the shipped builds
# ============================================================================

set -uo pipefail

cd "$(dirname "$0")/.."

log_dir=build/lint
waivers=rtl/lint_waivers.vlt
top=${TOP:-glj_top}
top_flist=${TOP_FLIST:-rtl/glj_top.f}
common_flist=rtl/common.f
macro_flist=rtl/macros/macros.f
failures=0

mkdir -p "$log_dir"

# Runs one check quietly and keeps its log.
check() {
  local label=$1
  shift
  local log="$log_dir/${label}.log"
  if "$@" >"$log" 2>&1; then
    echo "ok    $label"
  else
    echo "FAIL  $label (log: $log)"
    grep -E '%(Error|Warning)|error:|warning:' "$log" | head -n 20 | sed 's/^/      /'
    failures=$((failures + 1))
  fi
}

# One design in both frontends, with and without macro mapping
lint_design() {
  local label=$1
  local flist=$2
  local top=$3
  shift 3
  local params=("$@")
  local verilator_params=()
  local slang_params=()
  for param in "${params[@]}"; do
    verilator_params+=("-G$param")
    slang_params+=(-G "$param")
  done

  check "verilator_${label}" verilator --lint-only -Wall --assert "$waivers" \
    -f "$flist" --top-module "$top" "${verilator_params[@]}"
  check "verilator_${label}_macros" verilator --lint-only -Wall --assert "$waivers" \
    -DGLJ_MACROS -f "$flist" -f "$macro_flist" --top-module "$top" "${verilator_params[@]}"
  check "slang_${label}" slang -Werror --top "$top" -f "$flist" "${slang_params[@]}"
  check "slang_${label}_macros" slang -Werror -DGLJ_MACROS --top "$top" \
    -f "$flist" -f "$macro_flist" "${slang_params[@]}"
}

# ============================================================================
# Common cells
# ============================================================================

# Shapes cover flops and every macro tiling.
lint_design ram_1r1w "$common_flist" glj_ram_1r1w
lint_design ram_1r1w_rf32 "$common_flist" glj_ram_1r1w DEPTH=32 WIDTH=200
lint_design ram_1r1w_rf128 "$common_flist" glj_ram_1r1w DEPTH=128 WIDTH=70
lint_design ram_1p "$common_flist" glj_ram_1p DEPTH=64 WIDTH=20
lint_design ram_1p_2k "$common_flist" glj_ram_1p DEPTH=2048 WIDTH=32
lint_design fifo "$common_flist" glj_fifo
lint_design fifo_ram "$common_flist" glj_fifo WIDTH=200 DEPTH=32
lint_design mult "$common_flist" glj_mult
lint_design mult_unsigned "$common_flist" glj_mult A_W=18 B_W=12 SIGNED=0

# ============================================================================
# Top level, each shipped build
# ============================================================================

lint_design top_default "$top_flist" "$top"
lint_design top_acq0_fll0 "$top_flist" "$top" ACQ_EN=0 FLL_EN=0

if [[ $failures -ne 0 ]]; then
  echo "lint: $failures check(s) failed"
  exit 1
fi
echo "lint: all checks passed"
