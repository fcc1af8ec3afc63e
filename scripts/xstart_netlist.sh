#!/usr/bin/env bash
# ============================================================================
# xstart_netlist.sh
# Icarus run of the synthesized glj_top from unknown state
# ============================================================================
#
# Usage: xstart_netlist.sh BUILD...
# Runs dv/xstart/tb_xstart.sv on the netlist of make synth-BUILD with the
# ASAP7 cell models, whose flops start unknown, and the macro models of
# rtl/macros. Prints one PASS or FAIL line per build and exits 1 on a
# failure, a missing netlist or a time-out included.

set -uo pipefail

cd "$(dirname "$0")/.."

compile_limit=${XSTART_COMPILE_TIMEOUT:-3600}
run_limit=${XSTART_RUN_TIMEOUT:-7200}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
stdcell=$flow_home/platforms/asap7/verilog/stdcell
tb=dv/xstart/tb_xstart.sv
packages=(rtl/pkg/glj_pkg.sv rtl/pkg/glj_reg_pkg.sv)
mapfile -t macros < <(scripts/flist.sh rtl/macros/macros.f)
declare -A build_plusargs=([default]="+acq_en=1 +fll_en=1" [acq0_fll0]="+acq_en=0 +fll_en=0")

cells=("$stdcell"/asap7sc7p5t_*RVT*.v "$stdcell/empty.v")
failures=0

for build in "$@"; do
  name=xstart_netlist_$build
  dir=build/gls/$build/xstart
  netlist=build/synth/$build/results/asap7/glj_top/base/1_2_yosys.v
  mkdir -p "$dir"

  if [[ ! -v build_plusargs[$build] ]]; then
    echo "FAIL $name: no build named $build"
    failures=$((failures + 1))
    continue
  fi
  if [[ ! -s $netlist ]]; then
    echo "FAIL $name: no netlist $netlist, run make synth-$build first"
    failures=$((failures + 1))
    continue
  fi
  if [[ ! -f ${cells[0]} ]]; then
    echo "FAIL $name: no cell models in $stdcell"
    failures=$((failures + 1))
    continue
  fi

  # Icarus only says sorry to the edge-sensitive ifnone paths of the
  # sequential cells, whose timing is not simulated.
  start=$(date +%s)
  /usr/bin/time -v -o "$dir/compile_time.txt" timeout "$compile_limit" \
    iverilog -g2012 -o "$dir/sim.vvp" -s tb_xstart "${packages[@]}" "$tb" "$netlist" \
    "${macros[@]}" "${cells[@]}" >"$dir/iverilog.log" 2>&1
  status=$?
  compile_s=$(($(date +%s) - start))
  if [[ $status -eq 124 ]]; then
    echo "FAIL $name: Icarus compile killed after $compile_limit s (log: $dir/iverilog.log)"
    failures=$((failures + 1))
    continue
  fi
  if [[ $status -ne 0 ]] || grep -v 'sorry: ifnone with an edge-sensitive path' "$dir/iverilog.log" \
    | grep -qiE 'error|sorry'; then
    echo "FAIL $name: Icarus compile failed (log: $dir/iverilog.log)"
    failures=$((failures + 1))
    continue
  fi

  start=$(date +%s)
  # shellcheck disable=SC2086
  /usr/bin/time -v -o "$dir/run_time.txt" timeout "$run_limit" \
    vvp -n "$dir/sim.vvp" +testname="$name" ${build_plusargs[$build]} >"$dir/run.log" 2>&1
  status=$?
  run_s=$(($(date +%s) - start))
  compile_kb=$(awk -F': ' '/Maximum resident/ { print $2 }' "$dir/compile_time.txt")
  run_kb=$(awk -F': ' '/Maximum resident/ { print $2 }' "$dir/run_time.txt")
  echo "$name: compile $compile_s s, peak ${compile_kb:-?} kB; run $run_s s, peak ${run_kb:-?} kB"

  result=$(grep -E "^(PASS|FAIL) " "$dir/run.log" | tail -n 1)
  if [[ $status -eq 124 ]]; then
    result="FAIL $name: run killed after $run_limit s (log: $dir/run.log)"
  elif [[ -z $result ]]; then
    result="FAIL $name: no PASS/FAIL line, exit $status (log: $dir/run.log)"
  fi
  echo "$result"
  if [[ $result != "PASS $name" ]]; then
    failures=$((failures + 1))
  fi
done

[[ $# -gt 0 && $failures -eq 0 ]]
