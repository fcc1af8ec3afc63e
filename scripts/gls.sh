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
block_jobs=${GLS_BLOCK_JOBS:-2}
compile_jobs=${GLS_JOBS:-2}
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
split=$work/split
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

# ============================================================================
# Blocks
# ============================================================================

# Verilator in one piece needs over 9 GB for the tracking-only build and keeps
# it while the C++ is compiled. The netlist is therefore split into blocks of
# at most GLS_BLOCK_LIMIT statements (assigns and flops). Each block is
# verilated on its own into a library with a wrapper module of the same name,
# and only glj_top and the units above the blocks are verilated with the
# testbench. The libraries take the runtime options of the testbench, so
# +verilator+rand+reset+2 reaches their flops too.
block_limit=${GLS_BLOCK_LIMIT:-250000}
block_flags=(--cc --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique)
mapfile -t macro_models < <(scripts/flist.sh rtl/macros/macros.f)

# Straight-line gate code is compiled at -O1 to keep the C++ build short. The
# slow path only runs at start-up.
block_make=(OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1)

# The machine is shared, so every heavy step first waits until
# GLS_MEMORY_FLOOR_GB of memory is available (0 waits for nothing).
memory_floor_kb=$((${GLS_MEMORY_FLOOR_GB:-0} * 1048576))
wait_for_memory() {
  while (($(awk '/^MemAvailable/ { print $2 }' /proc/meminfo) < memory_floor_kb)); do
    sleep 30
  done
}

build_block() {
  local block=$1
  local dir=$split/blocks/$block
  rm -rf "$dir" && mkdir -p "$dir"
  wait_for_memory
  /usr/bin/time -f "%M kB %e s verilator" -a -o "$split/logs/$block.time" \
    verilator "${block_flags[@]}" --lib-create "$block" --top-module "$block" --prefix "V$block" \
    --Mdir "$dir" -y "$split/modules" "${macro_models[@]}" "$split/modules/$block.v" \
    >"$split/logs/$block.log" 2>&1 || return 1
  wait_for_memory
  /usr/bin/time -f "%M kB %e s make" -a -o "$split/logs/$block.time" \
    make -C "$dir" -f "V$block.mk" -j "$compile_jobs" "${block_make[@]}" "lib$block.a" \
    >>"$split/logs/$block.log" 2>&1 || return 1
  find "$dir" -type f ! -name "lib$block.a" ! -name "$block.sv" ! -name '*.d' -delete
}

# The blocks are rebuilt when the netlist, the split or the block options change
stamp=$split/blocks.ok
block_key=$(printf '%s\n' "$block_limit" "${block_flags[@]}" "${block_make[@]}" "$(verilator --version)")
if [[ ! -f $stamp || $netlist -nt $stamp || scripts/gls_split.py -nt $stamp ||
  $(cat "$stamp" 2>/dev/null) != "$block_key" ]]; then
  rm -rf "$split" && mkdir -p "$split/logs"
  start=$(date +%s)

  # Cell functions
  if [[ ! -s $flat || $netlist -nt $flat ]]; then
    wait_for_memory
    if ! /usr/bin/time -v -o "$work/yosys_time.txt" \
      yosys -q -l "$work/yosys.log" -p "$script" >/dev/null 2>&1; then
      rm -f "$flat"
      echo "FAIL $name: Yosys could not map the netlist to the Liberty functions (log: $work/yosys.log)"
      exit 1
    fi
  fi

  # Split and block libraries
  if ! scripts/gls_split.py "$flat" "$split" "$block_limit" >"$split/split.log" 2>&1; then
    echo "FAIL $name: netlist split failed (log: $split/split.log)"
    exit 1
  fi
  mapfile -t blocks < <(awk '{ print $1 }' "$split/blocks.txt")
  for block in "${blocks[@]}"; do
    while [[ $(jobs -rp | wc -l) -ge $block_jobs ]]; do
      wait -n
    done
    { build_block "$block" || echo "$block" >>"$split/failed.txt"; } &
  done
  wait
  if [[ -s $split/failed.txt ]]; then
    echo "FAIL $name: block build failed: $(head -n 1 "$split/failed.txt") (logs: $split/logs)"
    exit 1
  fi
  echo "$block_key" >"$stamp"
  peak_kb=$(cat "$split"/logs/*.time | awk '$1 > peak { peak = $1 } END { print peak }')
  echo "$name: ${#blocks[@]} blocks built in $(($(date +%s) - start)) s, peak ${peak_kb} kB per step" \
    "(logs: $split/logs)"
fi

# Verilator links the libraries from its own object directory
mapfile -t blocks < <(awk '{ print $1 }' "$split/blocks.txt")
block_files=()
for block in "${blocks[@]}"; do
  block_files+=("$split/blocks/$block/$block.sv" "$PWD/$split/blocks/$block/lib$block.a")
done

# ============================================================================
# Build and run
# ============================================================================

verilator_flags=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Werror-USERERROR
  --x-assign unique --x-initial unique --timescale 1ns/1ps -j "$compile_jobs")

dir=$work/$test
mkdir -p "$dir"
start=$(date +%s)
wait_for_memory
# shellcheck disable=SC2086
/usr/bin/time -v -o "$dir/time.txt" scripts/run_test.sh "$name" tb_top "$seed" "$timeout_s" "$dir" \
  -- "${verilator_flags[@]}" -f dv/gls/files.f "${block_files[@]}" "$split/modules/glj_top.v" \
  -y "$split/modules" \
  ${build_flags[$build]} -- +test="$test" >/dev/null
elapsed=$(($(date +%s) - start))
peak_kb=$(awk -F': ' '/Maximum resident/ { print $2 }' "$dir/time.txt")
build_s=$(grep -o -m1 'Walltime [0-9.]*' "$dir/build.log" 2>/dev/null | cut -d' ' -f2)
run_s=$(grep -o -m1 'walltime [0-9.]*' "$dir/run.log" 2>/dev/null | cut -d' ' -f2)
echo "$name: testbench build ${build_s:-?} s, run ${run_s:-?} s, ${elapsed} s in all," \
  "peak ${peak_kb:-?} kB (log: $dir)"

result=$(cat "$dir/result" 2>/dev/null)
echo "${result:-FAIL $name: no result}"
[[ $result == "PASS $name" ]]
