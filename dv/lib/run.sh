#!/usr/bin/env bash
# Build and run the library testbenches
#
# Usage: dv/lib/run.sh BUILD_DIR

set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
seed=${KS_SEED:-1}
jobs=${KS_JOBS:-4}

total_passed=0
total_failed=0

if ! command -v verilator >/dev/null; then
  echo "verilator not found"
  echo "0 passed, 1 failed"
  exit 1
fi

# Builds favour compile time over simulation speed, because the tests are short
vflags=(--binary --timing --assert -j "$jobs" --timescale 1ns/1ps
  --x-initial unique --x-assign unique -Wno-fatal
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
  "+incdir+$root/rtl/lib"
  --coverage-line --coverage-user "$root/dv/coverage/rtl_only.vlt")

lib_rtl=("$root"/rtl/lib/ks_*.sv)
models=("$root"/syn/asap7/models/*.sv)
tb=$root/dv/lib

# Build one testbench: name, top, extra arguments
build_tb() {
  local name=$1 top=$2
  shift 2
  echo "== build $name"
  if ! verilator "${vflags[@]}" "$@" --top-module "$top" -Mdir "$build/$name" -o sim \
    >"$build/$name.build.log" 2>&1; then
    tail -20 "$build/$name.build.log"
    echo "build of $name failed"
    total_failed=$((total_failed + 1))
    return 1
  fi
}

# Run one testbench and add its closing line to the totals
run_tb() {
  local name=$1
  shift
  local log=$build/$name.log
  echo "== run $name"
  "$build/$name/sim" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    "+verilator+coverage+file+$build/cov/$name.dat" "$@" 2>&1 | tee "$log" |
    grep -v '^- '
  local status=${PIPESTATUS[0]}
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
  if [ -z "$line" ]; then
    echo "$name ended without a result (exit $status)"
    total_failed=$((total_failed + 1))
    return
  fi
  local passed=${line%% passed*}
  local failed=${line#*passed, }
  failed=${failed%% failed}
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
  if [ "$status" -ne 0 ] && [ "$failed" -eq 0 ]; then
    echo "$name exited with $status"
    total_failed=$((total_failed + 1))
  fi
}

rm -rf "$build/ram_array.trace" "$build/ram_macro.trace" "$build/cov"
mkdir -p "$build/cov"

# Every module, with the RAM wrappers as arrays
if build_tb lib ks_lib_tb "$tb/ks_lib_tb_pkg.sv" "$tb/ks_tb_reset.sv" "${lib_rtl[@]}" "$tb/ks_ram_check.sv" \
  "$tb"/ks_{fifo,reg_slice,rr_arb,cshift,popcount,crc32,rst_sync,ram}_test.sv "$tb/ks_lib_tb.sv"; then
  run_tb lib "+trace=$build/ram_array.trace"
fi

# RAM wrappers built from ASAP7 macro tiles
if build_tb ram_macro ks_ram_tb -DKS_ASAP7_MACROS "$tb/ks_lib_tb_pkg.sv" "$tb/ks_tb_reset.sv" \
  "${lib_rtl[@]}" \
  "${models[@]}" "$tb/ks_fifo_test.sv" "$tb/ks_ram_check.sv" "$tb/ks_ram_test.sv" \
  "$tb/ks_ram_tb.sv"; then
  run_tb ram_macro "+trace=$build/ram_macro.trace"
fi

# Compare the read data of both builds
echo "== compare RAM read data"
if [ -s "$build/ram_array.trace" ] && [ -s "$build/ram_macro.trace" ] &&
  cmp -s <(sort "$build/ram_array.trace") <(sort "$build/ram_macro.trace"); then
  echo "PASS read data equal in both builds ($(wc -l <"$build/ram_array.trace") reads)"
  total_passed=$((total_passed + 1))
else
  echo "FAIL read data differ between the builds"
  total_failed=$((total_failed + 1))
fi

echo "$total_passed passed, $total_failed failed"
[ "$total_failed" -eq 0 ]
