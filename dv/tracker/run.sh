#!/usr/bin/env bash
# Threshold tracker tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/tracker}
shift $(($# > 0 ? 1 : 0))
jobs=${JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

tests=(basic lru same_set pipeline split enable clear backpressure reset init random credit_grant
  erase_basic erase_during_walk erase_multi erase_full erase_split erase_clear erase_reset
  erase_random erase_hazard)
known_list=dv/tracker/known_failing.txt
all_tests=("${tests[@]}")
if [[ $# -gt 0 ]]; then
  tests=("$@")
fi
flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal -Irtl/lib
  --coverage-line --coverage-user dv/coverage/rtl_only.vlt
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
rtl=(rtl/ks_pkg.sv rtl/lib/ks_ram_1r1w.sv rtl/lib/ks_ram_banked.sv rtl/lib/ks_fifo.sv
  rtl/tracker/ks_tracker.sv)
passed=0
failed=0
known=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

source dv/lib/record.sh

echo "== build tb_tracker"
if ! verilator "${flags[@]}" --build-jobs "$jobs" --Mdir "$build/obj" -o tb_tracker \
  "${rtl[@]}" dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/tracker/tb_tracker.sv \
  --top-module tb_tracker > "$build/build.log" 2>&1; then
  echo "FAIL build, log $build/build.log"
  grep -m 10 -E "%Error" "$build/build.log" | sed 's/^/  /'
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# Run every test on the seed of its place in the full list
for test in "${tests[@]}"; do
  seed=1
  for i in "${!all_tests[@]}"; do
    if [[ ${all_tests[$i]} == "$test" ]]; then
      seed=$((7 + 6 * i))
    fi
  done
  log=$build/$test.log
  echo "== $test (seed $seed)"
  timeout 300 "$build/obj/tb_tracker" +verilator+rand+reset+2 +verilator+seed+$seed \
    +test="$test" +seed=$seed +verilator+coverage+file+"$build/cov/$test.dat" > "$log" 2>&1
  record "$test" $? "$log"
done

echo "$known known failing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
