#!/usr/bin/env bash
# Threshold tracker tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/tracker}
shift $(($# > 0 ? 1 : 0))
jobs=${JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

tests=(basic lru same_set pipeline split enable clear backpressure reset init random credit_grant)
known_list=dv/tracker/known_failing.txt
if [[ $# -gt 0 ]]; then
  tests=("$@")
fi
flags=(--binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal -Irtl/lib
  --coverage-line --coverage-user dv/coverage/rtl_only.vlt
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")
rtl=(rtl/ks_pkg.sv rtl/lib/ks_ram_1r1w.sv rtl/lib/ks_fifo.sv rtl/tracker/ks_tracker.sv)
passed=0
failed=0
known=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

# Record one test result from its log, keeping known failures apart
record() {
  local name=$1 rc=$2 log=$3
  local line listed=0
  line=$(grep -E "^$name: [0-9]+ passed, [0-9]+ failed" "$log" | tail -n 1)
  grep -qE "^$name([[:space:]]|$)" "$known_list" 2> /dev/null && listed=1
  if [[ $rc -eq 0 && -n $line && $line == *" 0 failed" ]]; then
    passed=$((passed + 1))
    echo "PASS $name (${line#*: })"
    [[ $listed -eq 1 ]] && echo "note: $name passes but is listed as known failing"
  elif [[ $listed -eq 1 ]]; then
    known=$((known + 1))
    echo "known failing: $name (exit $rc, ${line:-no result line}), log $log"
  else
    failed=$((failed + 1))
    echo "FAIL $name (exit $rc, ${line:-no result line}), log $log"
    grep -m 5 -E "FAIL|Error|error" "$log" | sed 's/^/  /'
  fi
}

echo "== build tb_tracker"
if ! verilator "${flags[@]}" --build-jobs "$jobs" --Mdir "$build/obj" -o tb_tracker \
  "${rtl[@]}" dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/tracker/tb_tracker.sv \
  --top-module tb_tracker > "$build/build.log" 2>&1; then
  echo "FAIL build, log $build/build.log"
  grep -m 10 -E "%Error" "$build/build.log" | sed 's/^/  /'
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# Run every test on its own seed
seed=1
for test in "${tests[@]}"; do
  seed=$((seed + 6))
  log=$build/$test.log
  echo "== $test (seed $seed)"
  timeout 300 "$build/obj/tb_tracker" +verilator+rand+reset+2 +verilator+seed+$seed \
    +test="$test" +seed=$seed +verilator+coverage+file+"$build/cov/$test.dat" > "$log" 2>&1
  record "$test" $? "$log"
done

echo "$known known failing"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
