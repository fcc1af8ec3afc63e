#!/usr/bin/env bash
# ============================================================================
# gls.sh
# Verilator run of the synthesized glj_top netlist
# ============================================================================
#
# Usage: gls.sh BUILD
# Runs the top-level test GLS_TEST (full_load unless set) on the netlist of
# make synth-BUILD, with the ASAP7 cell models and the macro models of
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

# Verilator has no UDPs. The combinational cells come from copies of the
# platform's models with their unused UDP definitions cut out, and the flops
# from the functions of the sequential Liberty file, written out by Yosys. A
# cell of the netlist without a model then stops the build.
stdcell=$flow_home/platforms/asap7/verilog/stdcell
seq_lib=$flow_home/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
cells=build/gls/$build/cells
mkdir -p "$cells"
cell_files=()
for file in "$stdcell"/asap7sc7p5t_{AO,OA,SIMPLE,INVBUF}_RVT_*.v; do
  if [[ ! -f $file ]]; then
    echo "FAIL $name: no cell models in $stdcell"
    exit 1
  fi
  copy=$cells/$(basename "$file")
  awk '/^primitive/ { skip = 1 } !skip { print } /^endprimitive/ { skip = 0 }' "$file" >"$copy"
  cell_files+=("$copy")
done
if ! yosys -q -l "$cells/seq.log" -p "read_liberty -ignore_miss_func $seq_lib;
  write_verilog -noattr $cells/seq_cells.v" >/dev/null 2>&1; then
  echo "FAIL $name: Yosys could not write the flops of $seq_lib (log: $cells/seq.log)"
  exit 1
fi
cell_files+=("$cells/seq_cells.v" "$stdcell/empty.v")

# ============================================================================
# Build and run
# ============================================================================

verilator_flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN
  -Werror-USERERROR --x-assign unique --x-initial unique --timescale 1ns/1ps -j "$jobs")

dir=build/gls/$build/$test
mkdir -p "$dir"
start=$(date +%s)
# shellcheck disable=SC2086
/usr/bin/time -v -o "$dir/time.txt" scripts/run_test.sh "$name" tb_top "$seed" "$timeout_s" "$dir" \
  -- "${verilator_flags[@]}" -f dv/gls/files.f "${cell_files[@]}" "$netlist" \
  ${build_flags[$build]} -- +test="$test" >/dev/null
elapsed=$(($(date +%s) - start))
peak_kb=$(awk -F': ' '/Maximum resident/ { print $2 }' "$dir/time.txt")
echo "$name: ${elapsed} s, peak ${peak_kb:-?} kB (build and run, log: $dir)"

result=$(cat "$dir/result" 2>/dev/null)
echo "${result:-FAIL $name: no result}"
[[ $result == "PASS $name" ]]
