#!/usr/bin/env bash
# Read timeout sweep tests
set -uo pipefail
cd "$(dirname "$0")/../.."
build=${1:-build/recovery}
jobs=${JOBS:-2}
mkdir -p "$build"
build=$(cd "$build" && pwd)

tests=("basic 501" "reset 502")
passed=0
failed=0
rm -rf "$build/cov"
mkdir -p "$build/cov"

source dv/lib/record.sh

# Build from random initial state with assertions on
echo "== build tb_recovery_timer"
if ! verilator --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
  --coverage-line --coverage-user dv/coverage/rtl_only.vlt --build-jobs "$jobs" -Irtl/lib -GNUM_CTX=6 -Mdir "$build/obj" -o tb_recovery_timer \
  rtl/ks_pkg.sv rtl/lib/ks_ram_1r1w.sv rtl/recovery/ks_recovery_timer.sv \
  dv/lib/ks_unit_tb_pkg.sv dv/lib/ks_tb_reset.sv dv/recovery/tb_recovery_timer.sv \
  --top-module tb_recovery_timer >"$build/build.log" 2>&1; then
  tail -n 20 "$build/build.log"
  echo "build failed, log $build/build.log"
  echo "0 passed, ${#tests[@]} failed"
  exit 1
fi

# Run each test on its fixed seed
for entry in "${tests[@]}"; do
  read -r name seed <<<"$entry"
  log=$build/$name.log
  echo "== run $name (seed $seed)"
  timeout 300 "$build/obj/tb_recovery_timer" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +test="$name" +seed="$seed" +verilator+coverage+file+"$build/cov/$name.dat" >"$log" 2>&1
  rc=$?
  grep -E "^\[[0-9]+\]" "$log" | sed 's/^/  /'
  record "$name" $rc "$log"
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
