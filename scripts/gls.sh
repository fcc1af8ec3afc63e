#!/usr/bin/env bash
# ============================================================================
# gls.sh
# Verilator run of the synthesized glj_top netlist
# ============================================================================
#
# Usage: gls.sh BUILD
# Runs the top-level test GLS_TEST (full_load unless set) on the netlist of
# make synth-BUILD, with the ASAP7 cell functions and the macro models of
# rtl/macros, against the reference model. Prints one PASS or FAIL line and
# exits 1 on a failure, a missing netlist included.

set -uo pipefail

cd "$(dirname "$0")/.."

build=${1:?usage: gls.sh BUILD}
test=${GLS_TEST:-full_load}
seed=${GLS_SEED:-1}
timeout_s=${GLS_TIMEOUT:-14400}
jobs=${GLS_JOBS:-4}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
name=gls_${build}_$test

declare -A build_flags=([default]="" [acq0_fll0]="-GACQ_EN=0 -GFLL_EN=0")
if [[ ! -v build_flags[$build] ]]; then
  echo "FAIL $name: no build named $build"
  exit 1
fi

netlist=build/synth/$build/results/asap7/glj_top/base/1_2_yosys.v
if [[ ! -s $netlist ]]; then
  echo "FAIL $name: no netlist $netlist, run make synth-$build first"
  exit 1
fi

# ============================================================================
# Cell models
# ============================================================================

# Verilator has no UDPs, and with the cells as separate modules it spent over
# half an hour in one pass without finishing. Yosys therefore takes the cell
# functions from the platform's RVT Liberty files and flattens the cells into
# the units of the netlist, which keep their hierarchy. The macros stay black
# boxes there and are simulated with the models of rtl/macros. A cell without
# a Liberty entry stops the hierarchy check.
lib_dir=$flow_home/platforms/asap7/lib/NLDM
cell_libs=(asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
  asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib)
macro_libs=(fakeregfile_32x46.lib fakeregfile_128x64.lib fakeram7_2048x39.lib)

work=build/gls/$build
flat=$work/glj_top_cells.v
mkdir -p "$work"
script=""
for lib in "${cell_libs[@]}"; do
  script+="read_liberty -ignore_miss_func $lib_dir/$lib; "
done
for lib in "${macro_libs[@]}"; do
  script+="read_liberty -lib $lib_dir/$lib; "
done
script+="read_verilog $netlist; hierarchy -check -top glj_top; flatten; opt_clean;"
script+=" write_verilog -noattr $flat"
if ! /usr/bin/time -v -o "$work/yosys_time.txt" yosys -q -l "$work/yosys.log" -p "$script" \
  >/dev/null 2>&1; then
  echo "FAIL $name: Yosys could not map the netlist to the Liberty functions (log: $work/yosys.log)"
  exit 1
fi

# ============================================================================
# Build and run
# ============================================================================

verilator_flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Werror-USERERROR
  --x-assign unique --x-initial unique --timescale 1ns/1ps -j "$jobs")

dir=$work/$test
mkdir -p "$dir"
start=$(date +%s)
# shellcheck disable=SC2086
/usr/bin/time -v -o "$dir/time.txt" scripts/run_test.sh "$name" tb_top "$seed" "$timeout_s" "$dir" \
  -- "${verilator_flags[@]}" -f dv/gls/files.f "$flat" \
  ${build_flags[$build]} -- +test="$test" >/dev/null
elapsed=$(($(date +%s) - start))
peak_kb=$(awk -F': ' '/Maximum resident/ { print $2 }' "$dir/time.txt")
echo "$name: ${elapsed} s, peak ${peak_kb:-?} kB (build and run, log: $dir)"

result=$(cat "$dir/result" 2>/dev/null)
echo "${result:-FAIL $name: no result}"
[[ $result == "PASS $name" ]]
