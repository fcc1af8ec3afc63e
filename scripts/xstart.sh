#!/usr/bin/env bash
# ============================================================================
# xstart.sh
# Icarus run of glj_top with every flop starting unknown
# ============================================================================
#
# Usage: xstart.sh
# Icarus Verilog 13 cannot parse the RTL of glj_top, so each shipped build
# is elaborated by Yosys (read_slang, proc only) and the netlist is simulated
# instead. Flops without a reset keep their unknown start value there as in
# the RTL. Prints one PASS or FAIL line per build and exits 1 on a failure.

set -uo pipefail

cd "$(dirname "$0")/.."

out_dir=build/formal/xstart
top=glj_top
flist=rtl/glj_top.f
tb=dv/xstart/tb_xstart.sv
packages=(rtl/pkg/glj_pkg.sv rtl/pkg/glj_reg_pkg.sv)
builds=(default acq0_fll0)
declare -A build_params=([default]="" [acq0_fll0]="ACQ_EN=0 FLL_EN=0")
declare -A build_plusargs=([default]="+acq_en=1 +fll_en=1" [acq0_fll0]="+acq_en=0 +fll_en=0")

mkdir -p "$out_dir"
failures=0

# ============================================================================
# Direct parse of the RTL
# ============================================================================

# Kept as a record of what Icarus cannot parse. The run below does not
# depend on it.
mapfile -t rtl_files < <(scripts/flist.sh "$flist")
if iverilog -g2012 -DSYNTHESIS -o /dev/null -s "$top" "${rtl_files[@]}" \
  >"$out_dir/rtl_parse.log" 2>&1; then
  echo "note  Icarus parses the RTL of $top, the builds still run from the Yosys netlist"
else
  echo "note  Icarus cannot parse the RTL of $top (log: $out_dir/rtl_parse.log), running the Yosys netlist"
fi

# ============================================================================
# Builds
# ============================================================================

for build in "${builds[@]}"; do
  name=xstart_$build
  dir=$out_dir/$build
  mkdir -p "$dir"

  slang_args=(-D SYNTHESIS --top "$top" -f "$flist")
  for param in ${build_params[$build]}; do
    slang_args+=(-G "$param")
  done

  # Processes only: no optimisation, so no flop is merged or tied off.
  script="read_slang ${slang_args[*]}; hierarchy -top $top; proc; bwmuxmap; demuxmap;"
  script+=" write_verilog -noattr $dir/$top.v"
  if ! TMPDIR=/tmp yosys -q -l "$dir/yosys.log" -p "$script" >/dev/null 2>&1; then
    echo "FAIL $name: Yosys elaboration failed (log: $dir/yosys.log)"
    failures=$((failures + 1))
    continue
  fi

  if ! iverilog -g2012 -o "$dir/sim.vvp" -s tb_xstart "${packages[@]}" "$tb" "$dir/$top.v" \
    >"$dir/iverilog.log" 2>&1; then
    echo "FAIL $name: Icarus compile failed (log: $dir/iverilog.log)"
    failures=$((failures + 1))
    continue
  fi

  # shellcheck disable=SC2086
  timeout 600 vvp -n "$dir/sim.vvp" +testname="$name" ${build_plusargs[$build]} \
    >"$dir/run.log" 2>&1
  result=$(grep -E "^(PASS|FAIL) " "$dir/run.log" | tail -n 1)
  if [[ -z $result ]]; then
    result="FAIL $name: no PASS/FAIL line (log: $dir/run.log)"
  fi
  echo "$result"
  if [[ $result != "PASS $name" ]]; then
    failures=$((failures + 1))
  fi
done

[[ $failures -eq 0 ]]
